// Ledger-MLI shared types and codes

package ldg_pkg;

  // Widths
  localparam int WORD_BITS = 32;
  localparam int BYTES_PER_WORD = 4;
  localparam int MAX_LANES = 8;
  localparam int MAX_VCS = 8;
  localparam int LANE_BITS = 3;
  localparam int VC_BITS = 3;
  localparam int SEQ_BITS = 6;
  localparam int RECOVERY_BITS = 4;
  localparam int CREDIT_BITS = 12;
  localparam int RETRY_SLOTS = 16;
  localparam int SLOT_BITS = 4;
  localparam int BCAST_CHANNEL_BITS = 8;
  localparam int BCAST_DATA_BITS = 64;
  localparam int BCAST_FRAME_WORDS = 3;
  localparam int SLOTS_PER_SCHEDULE = 64;
  localparam int DROP_COUNT_BITS = 5;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [BYTES_PER_WORD-1:0] kflags_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [RECOVERY_BITS-1:0] recovery_t;
  typedef logic [CREDIT_BITS-1:0] credit_t;
  typedef logic [VC_BITS-1:0] vc_t;

  // K characters in byte 0 of a control word
  localparam logic [7:0] K28_5 = 8'hBC;
  localparam logic [7:0] K28_1 = 8'h3C;
  localparam logic [7:0] K27_7 = 8'hFB;
  localparam logic [7:0] K29_7 = 8'hFD;
  localparam logic [7:0] K28_0 = 8'h1C;
  localparam logic [7:0] K28_2 = 8'h5C;
  localparam logic [7:0] K28_3 = 8'h7C;
  localparam logic [7:0] K28_4 = 8'h9C;
  localparam logic [7:0] K28_6 = 8'hDC;
  localparam logic [7:0] K23_7 = 8'hF7;
  localparam logic [7:0] K30_7 = 8'hFE;

  localparam logic [7:0] CODE_IDLE_INIT = K28_5;
  localparam logic [7:0] CODE_ALIGN = K28_1;
  localparam logic [7:0] CODE_SOF = K27_7;
  localparam logic [7:0] CODE_END = K29_7;
  localparam logic [7:0] CODE_ACK = K28_0;
  localparam logic [7:0] CODE_NACK = K28_2;
  localparam logic [7:0] CODE_FCT = K28_3;
  localparam logic [7:0] CODE_LSET = K28_4;
  localparam logic [7:0] CODE_LSET_ROLES = K28_6;
  localparam logic [7:0] CODE_LSET_DIRS = K23_7;
  localparam logic [7:0] CODE_LSET_INTERVAL = K30_7;

  // LSET header, roles, directions and interval words
  localparam int LSET_WORDS = 4;

  // ALIGN interval of the reset lane-set table, in rows
  localparam logic [7:0] ALIGN_INTERVAL_RESET = 8'd64;

  localparam word_t WORD_IDLE = 32'h0000_00BC;

  // K28.5 words carry an alternation bit in byte 1, so a lane never sends one twice in a row
  localparam int ALTERNATE_BIT = 11;
  localparam word_t WORD_IDLE_ALTERNATE = 32'h0000_08BC;

  // ALIGN byte 2 flags
  localparam int ALIGN_SECOND_BIT = 23;
  localparam int ALIGN_SWITCH_BIT = 22;

  // Data word scrambler x^31 + x^28 + 1, restarted after each regular ALIGN run. The
  // lane number goes into the top bits of the seed.
  localparam int SCRAMBLE_BITS = 31;
  localparam int SCRAMBLE_TAP = 27;
  localparam logic [SCRAMBLE_BITS-1:0] SCRAMBLE_SEED = 31'h05A5_A5A5;
  localparam kflags_t K_CONTROL = 4'b0001;
  localparam kflags_t K_DATA = 4'b0000;

  // INIT steps in byte 1 bits [1:0]; zero there is IDLE
  typedef enum logic [1:0] {
    INIT_NONE = 2'd0,
    INIT_1 = 2'd1,
    INIT_2 = 2'd2,
    INIT_3 = 2'd3
  } init_step_e;

  // End word kinds in byte 1 bits [7:6]
  typedef enum logic [1:0] {
    END_BAD = 2'b00,
    END_EOF = 2'b01,
    END_EOP = 2'b10,
    END_EEP = 2'b11
  } end_kind_e;

  // LSET operations in byte 1 bits [1:0]
  typedef enum logic [1:0] {
    LSET_NONE = 2'd0,
    LSET_REQUEST = 2'd1,
    LSET_ACCEPT = 2'd2,
    LSET_REFUSE = 2'd3
  } lset_op_e;

  // Lane roles and directions
  typedef enum logic [1:0] {
    ROLE_ACTIVE = 2'd0,
    ROLE_HOT = 2'd1,
    ROLE_COLD = 2'd2,
    ROLE_OFF = 2'd3
  } lane_role_e;

  typedef enum logic [1:0] {
    DIR_BOTH = 2'd0,
    DIR_OUT = 2'd1,
    DIR_IN = 2'd2,
    DIR_RESERVED = 2'd3
  } lane_dir_e;

  // Lane states, as seen in the status registers
  typedef enum logic [2:0] {
    LANE_OFF = 3'd0,
    LANE_STANDBY = 3'd1,
    LANE_INIT1 = 3'd2,
    LANE_INIT2 = 3'd3,
    LANE_INIT3 = 3'd4,
    LANE_ACTIVE = 3'd5,
    LANE_QUIET = 3'd6
  } lane_state_e;

  // Build-dependent sizes
  function automatic int frame_words(int lanes);
    int words;
    words = (32 * lanes < 64) ? 32 * lanes : 64;
    return words - (words % lanes);
  endfunction

  function automatic int frame_rows(int lanes);
    return frame_words(lanes) / lanes;
  endfunction

  // Rows per 256-byte buffer unit
  function automatic int unit_rows(int lanes);
    return (64 + lanes - 1) / lanes;
  endfunction

  function automatic int secded_width(int data_bits);
    int check;
    check = 1;
    while ((1 << check) < data_bits + check + 1) check++;
    return data_bits + check + 1;
  endfunction

  // CRC-8, polynomial 0x07, initial 0xFF, MSB first over bytes 0..2
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] value;
    value = crc ^ data;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[7] ? {value[6:0], 1'b0} ^ 8'h07 : {value[6:0], 1'b0};
    end
    return value;
  endfunction

  // Byte 3 holds the CRC itself and is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] crc8_word(word_t word);
    logic [7:0] crc;
    crc = 8'hFF;
    crc = crc8_byte(crc, word[7:0]);
    crc = crc8_byte(crc, word[15:8]);
    crc = crc8_byte(crc, word[23:16]);
    return crc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t seal_control(logic [7:0] code, logic [7:0] byte1, logic [7:0] byte2);
    word_t word;
    word = {8'h00, byte2, byte1, code};
    word[31:24] = crc8_word(word);
    return word;
  endfunction

  function automatic logic crc8_ok(word_t word);
    return crc8_word(word) == word[31:24];
  endfunction

  // Mask of one word, 32 steps of the scrambler from a state
  function automatic word_t scramble_mask(logic [SCRAMBLE_BITS-1:0] state);
    logic [SCRAMBLE_BITS-1:0] value;
    word_t mask;
    value = state;
    for (int step = 0; step < WORD_BITS; step++) begin
      mask[step] = value[SCRAMBLE_BITS-1] ^ value[SCRAMBLE_TAP];
      value = {value[SCRAMBLE_BITS-2:0], mask[step]};
    end
    return mask;
  endfunction

  // State after those 32 steps
  function automatic logic [SCRAMBLE_BITS-1:0] scramble_next(logic [SCRAMBLE_BITS-1:0] state);
    logic [SCRAMBLE_BITS-1:0] value;
    value = state;
    for (int step = 0; step < WORD_BITS; step++) begin
      value = {value[SCRAMBLE_BITS-2:0], value[SCRAMBLE_BITS-1] ^ value[SCRAMBLE_TAP]};
    end
    return value;
  endfunction

  // CRC-16, polynomial 0x1021, initial 0xFFFF, MSB first, byte 0 of each word first
  localparam logic [15:0] CRC16_INIT = 16'hFFFF;

  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] data);
    logic [15:0] value;
    value = crc ^ {data, 8'h00};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[15] ? {value[14:0], 1'b0} ^ 16'h1021 : {value[14:0], 1'b0};
    end
    return value;
  endfunction

  function automatic logic [15:0] crc16_word(logic [15:0] crc, word_t word);
    logic [15:0] value;
    value = crc16_byte(crc, word[7:0]);
    value = crc16_byte(value, word[15:8]);
    value = crc16_byte(value, word[23:16]);
    value = crc16_byte(value, word[31:24]);
    return value;
  endfunction

  // CRC-16 as linear maps over GF(2), each row a mask of the input bits of one output bit
  typedef logic [15:0][15:0] crc16_state_map_t;
  typedef logic [15:0][WORD_BITS-1:0] crc16_word_map_t;

  // Step a CRC-16 over zero bits, or back over them when bits is negative
  // Stepping back works because the polynomial's x^0 term copies the bit shifted out into bit 0.
  function automatic logic [15:0] crc16_zero_bits(logic [15:0] crc, int bits);
    logic [15:0] value;
    value = crc;
    for (int step = 0; step < bits; step++) begin
      value = value[15] ? {value[14:0], 1'b0} ^ 16'h1021 : {value[14:0], 1'b0};
    end
    for (int step = 0; step < -bits; step++) begin
      value = value[0] ? {1'b1, value[15:1] ^ 15'h0810} : {1'b0, value[15:1]};
    end
    return value;
  endfunction

  // Map of a state moved over bits zero bits
  function automatic crc16_state_map_t crc16_state_map(int bits);
    crc16_state_map_t map;
    logic [15:0] image;
    for (int column = 0; column < 16; column++) begin
      image = crc16_zero_bits(16'(1) << column, bits);
      for (int row = 0; row < 16; row++) begin
        map[row][column] = image[row];
      end
    end
    return map;
  endfunction

  // Map of one word's share of the CRC from a zero state, with bits_after zero bits after it
  function automatic crc16_word_map_t crc16_word_map(int bits_after);
    crc16_word_map_t map;
    logic [15:0] image;
    for (int column = 0; column < WORD_BITS; column++) begin
      image = crc16_zero_bits(crc16_word(16'h0000, word_t'(1) << column), bits_after);
      for (int row = 0; row < 16; row++) begin
        map[row][column] = image[row];
      end
    end
    return map;
  endfunction

  // Apply a map as one XOR tree per output bit
  function automatic logic [15:0] crc16_state_apply(crc16_state_map_t map, logic [15:0] value);
    logic [15:0] result;
    for (int row = 0; row < 16; row++) begin
      result[row] = ^(map[row] & value);
    end
    return result;
  endfunction

  function automatic logic [15:0] crc16_word_apply(crc16_word_map_t map, word_t value);
    logic [15:0] result;
    for (int row = 0; row < 16; row++) begin
      result[row] = ^(map[row] & value);
    end
    return result;
  endfunction

  // End word: bytes 0 and 1 go into the CRC, bytes 2 and 3 carry it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] crc16_end(logic [15:0] crc, word_t word);
    logic [15:0] value;
    value = crc16_byte(crc, word[7:0]);
    value = crc16_byte(value, word[15:8]);
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word builders
  function automatic word_t make_sof(logic bcast, logic first, vc_t vc, seq_t seq);
    return seal_control(CODE_SOF, {bcast, first, 3'b000, vc}, {2'b00, seq});
  endfunction

  function automatic word_t make_end(end_kind_e kind, logic [1:0] last_bytes_m1,
                                     logic [15:0] crc_in);
    word_t word;
    logic [15:0] crc;
    word = {16'h0000, kind, 4'b0000, last_bytes_m1, CODE_END};
    crc = crc16_end(crc_in, word);
    word[23:16] = crc[15:8];
    word[31:24] = crc[7:0];
    return word;
  endfunction

  function automatic word_t make_ack(seq_t seq);
    return seal_control(CODE_ACK, {2'b00, seq}, 8'h00);
  endfunction

  function automatic word_t make_nack(seq_t seq, recovery_t recovery);
    return seal_control(CODE_NACK, {2'b00, seq}, {4'h0, recovery});
  endfunction

  function automatic word_t make_fct(vc_t vc, credit_t limit);
    return seal_control(CODE_FCT, {1'b0, vc, limit[11:8]}, limit[7:0]);
  endfunction

  function automatic word_t make_init(init_step_e step, logic link_reset,
                                      logic [LANE_BITS-1:0] lane);
    return seal_control(CODE_IDLE_INIT, {5'b00000, link_reset, step}, {5'b00000, lane});
  endfunction

  function automatic word_t make_align(logic [MAX_LANES-1:0] tx_map, logic second, logic [3:0] tag,
                                       logic switching = 1'b0);
    return seal_control(CODE_ALIGN, tx_map, {second, switching, 2'b00, tag});
  endfunction

  // Word field views
  typedef struct packed {
    logic [7:0] crc;
    logic [1:0] reserved2;
    seq_t seq;
    logic bcast;
    logic first;
    logic [2:0] reserved1;
    vc_t vc;
    logic [7:0] code;
  } sof_word_t;

  typedef struct packed {
    logic [15:0] crc;
    end_kind_e   kind;
    logic [3:0]  reserved;
    logic [1:0]  last_bytes_m1;
    logic [7:0]  code;
  } end_word_t;

  // Decoded link control, one per cycle from the receive side
  typedef struct packed {
    logic valid;
    seq_t seq;
  } ack_t;

  typedef struct packed {
    logic valid;
    seq_t seq;
    recovery_t recovery;
  } nack_t;

  typedef struct packed {
    logic valid;
    credit_t limit;
  } fct_t;

  // Link-side configuration, moved as one bundle at each commit
  typedef struct packed {
    logic [2:0]  priority_level;
    logic [7:0]  reservation;
    logic [15:0] babble_threshold;
    logic [63:0] slot_mask;
  } vc_cfg_t;

  typedef struct packed {
    logic [MAX_LANES-1:0][1:0] role;
    logic [MAX_LANES-1:0][1:0] dir;
    logic [MAX_LANES-1:0] standby;
    logic master;
    logic [3:0] active_lanes;
    logic [7:0] align_interval;
    logic [15:0] error_window;
    logic [7:0] error_threshold;
    logic [11:0] quiet_time;
    logic [7:0] ack_gap;
    logic [11:0] ack_timeout;
    logic [7:0] nack_repeat;
    logic [11:0] recovery_timeout;
    logic [11:0] fct_refresh;
    logic [11:0] slot_period;
    logic [7:0] bcast_reservation;
    logic [15:0] bcast_threshold;
    logic [MAX_VCS-1:0] clear_isolation;
    logic clear_bcast_isolation;
    vc_cfg_t [MAX_VCS-1:0] vc;
  } link_cfg_t;

  // Statistics events from the link side, one bit per cycle each
  typedef struct packed {
    logic [MAX_LANES-1:0] rx_error;
    logic [MAX_LANES-1:0] lane_disconnect;
    logic retry;
    logic [3:0] crc8_error;
    logic crc16_error;
    logic [1:0] edac_correct;
    logic [1:0] edac_fail;
    logic [DROP_COUNT_BITS-1:0] drop_tx_reset;
    logic [DROP_COUNT_BITS-1:0] drop_rx_reset;
    logic drop_continuation;
    logic [MAX_VCS-1:0] babble_isolated;
    logic bcast_isolated;
  } link_events_t;

endpackage
