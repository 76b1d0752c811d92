// Retry layer transmitter types

package ldg_link_tx_pkg;
  import ldg_pkg::*;

  // Words in the last row of a frame, wide enough for every build
  localparam int TX_WORD_COUNT_BITS = $clog2(MAX_LANES + 1);

  typedef enum logic [1:0] {
    SOURCE_TXB,
    SOURCE_RTB,
    SOURCE_BCAST
  } source_e;

  // One issued row on its way through the read latency
  typedef struct packed {
    logic valid;
    source_e source;
    logic send;
    vc_t vc;
    logic [5:0] row;
    logic end_row;
    logic last_ahead;
    logic epoch;
    logic [5:0] reserved;
    seq_t seq;
    logic bcast;
    logic first;
    end_kind_e end_kind;
    logic [TX_WORD_COUNT_BITS-1:0] last_words;
    logic [1:0] last_bytes_m1;
  } issue_t;

  // Broadcast message carried beside its rows
  typedef struct packed {
    logic [BCAST_DATA_BITS-1:0] data;
    logic [BCAST_CHANNEL_BITS-1:0] channel;
  } bc_msg_t;

  // Frame header and end kept per retry slot
  typedef struct packed {
    vc_t vc;
    logic bcast;
    logic first;
    logic [5:0] rows;
    logic [TX_WORD_COUNT_BITS-1:0] last_words;
    end_kind_e end_kind;
    logic [1:0] last_bytes_m1;
  } slot_info_t;

endpackage
