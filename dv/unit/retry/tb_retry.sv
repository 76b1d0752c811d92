// Retry layer unit test

`timescale 1ns / 1ps

// Wait on negedges while a condition holds, failing after a cycle limit
`define WAIT_WHILE(condition, limit, message) \
  begin \
    int waited_cycles; \
    waited_cycles = 0; \
    while (condition) begin \
      @(negedge clk); \
      if (++waited_cycles > (limit)) fail(message); \
    end \
  end

module tb_retry #(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 4,
    parameter int PACKETS = 1500
);
  import ldg_pkg::word_t;
  import ldg_pkg::seq_t;
  import ldg_pkg::vc_t;
  import ldg_pkg::recovery_t;
  import ldg_pkg::credit_t;
  import ldg_pkg::ack_t;
  import ldg_pkg::nack_t;
  import ldg_pkg::fct_t;

  localparam realtime PERIOD = 12.8ns;

  // Sizes, restated from the specification
  localparam int FRAME_WORDS_MAX = (32 * LANES < 64) ? 32 * LANES : 64;
  localparam int FRAME_WORDS = FRAME_WORDS_MAX - FRAME_WORDS_MAX % LANES;
  localparam int FRAME_ROWS = FRAME_WORDS / LANES;
  localparam int UNIT_ROWS = (64 + LANES - 1) / LANES;
  localparam int REGION_ROWS = RX_FRAMES * UNIT_ROWS;
  localparam int ROW_BYTES = 4 * LANES;
  localparam int GROUP_WORDS = LANES + 2;
  localparam int COUNT_BITS = $clog2(GROUP_WORDS + 1);
  localparam int ROW_COUNT_BITS = $clog2(LANES + 1);
  localparam int ROW_BYTES_BITS = $clog2(ROW_BYTES + 1);
  localparam int SLOT_STRIDE = 1 << $clog2(FRAME_ROWS);
  localparam int BCAST_ROWS = (3 + LANES - 1) / LANES;

  // Link settings
  localparam int ACK_GAP = 8;
  localparam int ACK_TIMEOUT = 1200;
  localparam int NACK_REPEAT = 32;
  localparam int RECOVERY_TIMEOUT = 256;
  localparam int FCT_REFRESH = 256;
  localparam int CYCLE_LIMIT = 400000;

  // Codes
  localparam logic [7:0] CODE_SOF = 8'hFB;
  localparam logic [7:0] CODE_END = 8'hFD;
  localparam logic [7:0] CODE_ACK = 8'h1C;
  localparam logic [7:0] CODE_NACK = 8'h5C;
  localparam logic [7:0] CODE_FCT = 8'h7C;

  // LSET header, roles, directions and interval
  localparam int LSET_WORDS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned seed = 1;
  bit verbose = 1'b0;

  // Independent CRC-8 and CRC-16 from the specification
  function automatic logic [7:0] tb_crc8(logic [23:0] bytes);
    logic [7:0] crc = 8'hFF;
    for (int b = 0; b < 3; b++) begin
      logic [7:0] data = bytes[8*b+:8];
      for (int i = 7; i >= 0; i--) begin
        logic feedback = crc[7] ^ data[i];
        crc = {crc[6:0], 1'b0};
        if (feedback) crc ^= 8'h07;
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] tb_crc16_byte(logic [15:0] crc, logic [7:0] data);
    for (int i = 7; i >= 0; i--) begin
      logic feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  function automatic word_t control_word(logic [7:0] code, logic [7:0] b1, logic [7:0] b2);
    return {tb_crc8({b2, b1, code}), b2, b1, code};
  endfunction

  // Packet contents: word 0 of every row names the packet and row
  function automatic logic [7:0] packet_byte(int id, int index);
    int row = index / ROW_BYTES;
    int in_row = index % ROW_BYTES;
    logic [31:0] head = {row[11:0], id[19:0]};
    if (in_row < 4) return head[8*in_row+:8];
    return 8'((id * 97 + index * 31 + (index >> 3) * 7) ^ (id >> 3));
  endfunction

  // ACKs past the span are held back to leave frames unacknowledged at a link reset
  function automatic bit ack_held(seq_t seq);
    return ack_pass_span >= 0 && int'(seq_t'(seq - ack_base)) > ack_pass_span;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  //--------------------------------------------------------------------
  // Devices under test
  //--------------------------------------------------------------------

  logic link_reset = 1'b0;
  logic link_up = 1'b0;
  logic replay_hold = 1'b0;
  logic auto_switched = 1'b0;
  int limit_rows = FRAME_ROWS;
  logic [5:0] frame_limit_rows = 6'(FRAME_ROWS);

  logic grp_valid;
  logic grp_ready = 1'b0;
  logic [COUNT_BITS-1:0] grp_count;
  word_t [GROUP_WORDS-1:0] grp_words;
  logic [GROUP_WORDS-1:0] grp_control;
  logic [1:0] grp_mode;

  logic a_ack_request = 1'b0;
  seq_t a_ack_seq = '0;
  logic a_ack_taken;
  logic a_nack_request = 1'b0;
  seq_t a_nack_seq = '0;
  recovery_t a_nack_recovery = '0;
  logic a_nack_taken;
  logic a_fct_request = 1'b0;
  vc_t a_fct_vc = '0;
  credit_t a_fct_limit = '0;
  logic a_fct_taken;
  logic a_lset_valid = 1'b0;
  word_t [LSET_WORDS-1:0] a_lset_words = '0;
  logic a_lset_ready;

  ack_t rx_ack = '0;
  nack_t rx_nack = '0;
  fct_t [VCS-1:0] rx_fct = '0;
  logic [VCS-1:0] credit_ok;

  logic pick_valid = 1'b0;
  logic pick_bcast = 1'b0;
  vc_t pick_vc = '0;
  logic pick_take;
  logic sent_valid;
  logic sent_bcast;
  vc_t sent_vc;
  logic [6:0] sent_words;

  logic txb_rd_en;
  vc_t txb_rd_vc;
  logic txb_last_ahead;
  logic txb_rd_valid = 1'b0;
  word_t [LANES-1:0] txb_rd_data = '0;
  logic txb_rd_last = 1'b0;
  logic [ROW_BYTES_BITS-1:0] txb_rd_bytes = '0;
  logic txb_rd_user_error = 1'b0;
  logic txb_rd_fail = 1'b0;
  logic txb_rd_held_end = 1'b0;
  logic txb_rd_held_counted = 1'b0;
  logic [VCS-1:0][ldg_pkg::DROP_COUNT_BITS-1:0] txb_ends_acked;

  logic bc_msg_valid = 1'b0;
  logic [7:0] bc_msg_channel = '0;
  logic [63:0] bc_msg_data = '0;
  logic bc_msg_take;

  logic rtb_wr_en;
  logic [3:0] rtb_wr_slot;
  logic [5:0] rtb_wr_row;
  word_t [LANES-1:0] rtb_wr_data;
  logic rtb_rd_en;
  logic [3:0] rtb_rd_slot;
  logic [5:0] rtb_rd_row;
  logic rtb_rd_valid;
  word_t [LANES-1:0] rtb_rd_data;
  logic rtb_rd_corrected;
  logic rtb_rd_fail;
  logic retry;
  logic [ldg_pkg::DROP_COUNT_BITS-1:0] drop_tx_reset;

  logic row_valid = 1'b0;
  logic row_sof_valid = 1'b0;
  word_t row_sof = '0;
  logic [ROW_COUNT_BITS-1:0] row_count = '0;
  word_t [LANES-1:0] row_data = '0;
  logic row_end_valid = 1'b0;
  word_t row_end = '0;
  logic row_damaged = 1'b0;

  logic b_ack_request;
  seq_t b_ack_seq;
  logic b_ack_taken;
  logic b_nack_request;
  seq_t b_nack_seq;
  recovery_t b_nack_recovery;
  logic b_nack_taken;
  logic b_fct_request;
  vc_t b_fct_vc;
  credit_t b_fct_limit;
  logic b_fct_taken;
  logic b_slot = 1'b0;

  logic wr_valid;
  vc_t wr_vc;
  word_t [LANES-1:0] wr_data;
  logic wr_last;
  logic [ROW_BYTES_BITS-1:0] wr_bytes;
  logic wr_error;
  logic commit;
  logic rewind;
  vc_t frame_vc;
  logic free_valid;
  vc_t free_vc;
  logic [5:0] free_rows;
  credit_t [VCS-1:0] credit_limit = '0;
  logic [VCS-1:0] emptied = '0;
  logic bc_valid;
  logic [7:0] bc_channel;
  logic [63:0] bc_data;
  logic crc8_error;
  logic crc16_error;
  logic drop_continuation;
  logic drop_rx_reset;

  ldg_link_tx #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_link_tx (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_link_reset(link_reset),
      .i_link_up(link_up),
      .i_lset_up(1'b0),
      .i_replay_hold(replay_hold),
      .i_auto_switched(auto_switched),
      .i_frame_limit_rows(frame_limit_rows),
      .i_take_hold(1'b0),
      .o_tx_queued(),
      .i_ack_timeout(12'(ACK_TIMEOUT)),
      .o_grp_flush(),
      .o_grp_valid(grp_valid),
      .i_grp_ready(grp_ready),
      .o_grp_count(grp_count),
      .o_grp_words(grp_words),
      .o_grp_control(grp_control),
      .o_grp_mode(grp_mode),
      .i_ack_request(a_ack_request),
      .i_ack_seq(a_ack_seq),
      .o_ack_taken(a_ack_taken),
      .i_nack_request(a_nack_request),
      .i_nack_seq(a_nack_seq),
      .i_nack_recovery(a_nack_recovery),
      .o_nack_taken(a_nack_taken),
      .i_fct_request(a_fct_request),
      .i_fct_vc(a_fct_vc),
      .i_fct_limit(a_fct_limit),
      .o_fct_taken(a_fct_taken),
      .i_lset_valid(a_lset_valid),
      .i_lset_words(a_lset_words),
      .o_lset_ready(a_lset_ready),
      .i_rx_ack(rx_ack),
      .i_rx_nack(rx_nack),
      .i_rx_fct(rx_fct),
      .o_credit_ok(credit_ok),
      .i_vc_ready('1),
      .i_pick_valid(pick_valid),
      .i_pick_bcast(pick_bcast),
      .i_pick_vc(pick_vc),
      .o_pick_take(pick_take),
      .o_sent_valid(sent_valid),
      .o_sent_bcast(sent_bcast),
      .o_sent_vc(sent_vc),
      .o_sent_words(sent_words),
      .o_txb_rd_en(txb_rd_en),
      .o_txb_rd_vc(txb_rd_vc),
      .i_txb_rd_last_ahead(txb_last_ahead),
      .i_txb_rd_valid(txb_rd_valid),
      .i_txb_rd_data(txb_rd_data),
      .i_txb_rd_last(txb_rd_last),
      .i_txb_rd_bytes(txb_rd_bytes),
      .i_txb_rd_user_error(txb_rd_user_error),
      .i_txb_rd_fail(txb_rd_fail),
      .i_txb_rd_held_end(txb_rd_held_end),
      .o_txb_ends_acked(txb_ends_acked),
      .i_bc_msg_valid(bc_msg_valid),
      .i_bc_msg_channel(bc_msg_channel),
      .i_bc_msg_data(bc_msg_data),
      .o_bc_msg_take(bc_msg_take),
      .o_rtb_wr_en(rtb_wr_en),
      .o_rtb_wr_slot(rtb_wr_slot),
      .o_rtb_wr_row(rtb_wr_row),
      .o_rtb_wr_data(rtb_wr_data),
      .o_rtb_rd_en(rtb_rd_en),
      .o_rtb_rd_slot(rtb_rd_slot),
      .o_rtb_rd_row(rtb_rd_row),
      .i_rtb_rd_valid(rtb_rd_valid),
      .i_rtb_rd_data(rtb_rd_data),
      .i_rtb_rd_fail(rtb_rd_fail),
      .o_retry(retry),
      .o_drop_tx_reset(drop_tx_reset)
  );

  ldg_retry_buf #(
      .LANES(LANES)
  ) u_retry_buf (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wr_en(rtb_wr_en),
      .i_wr_slot(rtb_wr_slot),
      .i_wr_row(rtb_wr_row),
      .i_wr_data(rtb_wr_data),
      .i_rd_en(rtb_rd_en),
      .i_rd_slot(rtb_rd_slot),
      .i_rd_row(rtb_rd_row),
      .o_rd_valid(rtb_rd_valid),
      .o_rd_data(rtb_rd_data),
      .o_rd_corrected(rtb_rd_corrected),
      .o_rd_fail(rtb_rd_fail)
  );

  ldg_link_rx #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_link_rx (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_link_reset(link_reset),
      .i_link_up(link_up),
      .i_ack_gap(8'(ACK_GAP)),
      .i_nack_repeat(8'(NACK_REPEAT)),
      .i_recovery_timeout(12'(RECOVERY_TIMEOUT)),
      .i_fct_refresh(12'(FCT_REFRESH)),
      .i_frame_rows(frame_limit_rows),
      .i_row_valid(row_valid),
      .i_row_sof_valid(row_sof_valid),
      .i_row_sof(row_sof),
      .i_row_count(row_count),
      .i_row_data(row_data),
      .i_row_end_valid(row_end_valid),
      .i_row_end(row_end),
      .i_row_damaged(row_damaged),
      .o_ack_request(b_ack_request),
      .o_ack_seq(b_ack_seq),
      .i_ack_taken(b_ack_taken),
      .o_nack_request(b_nack_request),
      .o_nack_seq(b_nack_seq),
      .o_nack_recovery(b_nack_recovery),
      .i_nack_taken(b_nack_taken),
      .o_fct_request(b_fct_request),
      .o_fct_vc(b_fct_vc),
      .o_fct_limit(b_fct_limit),
      .i_fct_taken(b_fct_taken),
      .o_wr_valid(wr_valid),
      .o_wr_vc(wr_vc),
      .o_wr_data(wr_data),
      .o_wr_last(wr_last),
      .o_wr_bytes(wr_bytes),
      .o_wr_error(wr_error),
      .o_commit(commit),
      .o_rewind(rewind),
      .o_frame_vc(frame_vc),
      .o_free_valid(free_valid),
      .o_free_vc(free_vc),
      .o_free_rows(free_rows),
      .i_credit_limit(credit_limit),
      .i_emptied(emptied),
      .o_bc_valid(bc_valid),
      .o_bc_channel(bc_channel),
      .o_bc_data(bc_data),
      .o_crc8_error(crc8_error),
      .o_crc16_error(crc16_error),
      .o_drop_continuation(drop_continuation),
      .o_drop_rx_reset(drop_rx_reset)
  );

  // The buffer tells whether the row being read ends its packet
  always_comb begin
    txb_last_ahead = 1'b0;
    for (int v = 0; v < VCS; v++) begin
      if (txb_rd_vc == vc_t'(v)) txb_last_ahead = head_last[v];
    end
  end

  // The far transmitter takes one control request when it has a free slot
  assign b_nack_taken = b_slot && b_nack_request;
  assign b_ack_taken  = b_slot && !b_nack_request && b_ack_request;
  assign b_fct_taken  = b_slot && !b_nack_request && !b_ack_request && b_fct_request;

  //--------------------------------------------------------------------
  // Model state
  //--------------------------------------------------------------------

  typedef struct {
    int id;
    int row;
    bit last;
    int bytes;
    bit user_error;
    bit fail;
  } txb_row_t;

  typedef struct {
    bit valid;
    bit cancel;
    int vc;
    txb_row_t row;
  } txb_read_t;

  typedef struct {
    int id;
    int bytes;
    bit user_error;
    bit expect_error;
    int prefix_rows;
    bit at_risk;
    int error_bytes;
  } expect_t;

  typedef struct {
    bit sof_valid;
    word_t sof;
    int count;
    word_t data[LANES];
    bit end_valid;
    word_t end_word;
    bit damaged;
    bit measure;
    seq_t frame_seq;
    longint unsigned due;
  } fwd_item_t;

  typedef enum int {
    REV_ACK,
    REV_NACK,
    REV_FCT
  } rev_kind_e;

  typedef struct {
    rev_kind_e kind;
    seq_t seq;
    recovery_t recovery;
    vc_t vc;
    credit_t limit;
    longint unsigned due;
  } rev_item_t;

  typedef enum int {
    FWD_NONE,
    FWD_DAMAGE_PAYLOAD,
    FWD_CORRUPT_PAYLOAD,
    FWD_BAD_SOF,
    FWD_DAMAGE_END,
    FWD_DROP_SOF,
    FWD_DROP_END,
    FWD_DAMAGE_IDLE
  } fwd_command_e;

  typedef struct {
    bit valid;
    bit complete;
    word_t sof;
    int words;
    word_t data[64];
    logic [1:0] kind;
    bit rtb_fail;
  } frame_record_t;

  // Transmit buffer model
  txb_row_t txb_queue[VCS][$];
  txb_read_t txb_p1;
  int cancel_vc = -1;
  int cancel_left = 0;
  logic [VCS-1:0] head_last = '0;
  logic [VCS-1:0] vc_ready = '0;
  int next_id = 1;
  int generated = 0;
  bit generate_on = 1'b1;

  // Scoreboard
  expect_t expected[VCS][$];
  logic [71:0] bc_expected[$];
  int bc_at_risk = 0;
  int delivered = 0;
  int delivered_error = 0;
  int bc_delivered = 0;
  logic [71:0] bc_queue[$];
  int rr_pointer = 0;

  // Receive buffer model
  typedef struct {
    word_t data[LANES];
    bit last;
    int bytes;
    bit error;
  } rx_row_t;

  rx_row_t rx_pending[VCS][$];
  rx_row_t rx_committed[VCS][$];
  int freed[VCS];
  int model_limit[VCS];
  bit model_open[VCS];
  bit guard[VCS];
  int fct_last[VCS];
  byte unsigned rx_packet[VCS][$];
  int read_percent[VCS];
  int max_occupancy = 0;

  // Channels
  fwd_item_t fwd_queue[$];
  rev_item_t rev_queue[$];
  fwd_command_e fwd_command = FWD_NONE;
  longint unsigned fwd_blackout_until = 0;
  longint unsigned ack_blackout_until = 0;
  longint unsigned nack_blackout_until = 0;
  longint unsigned fwd_last_due = 0;
  longint unsigned rev_last_due = 0;
  int fwd_latency = 50;
  seq_t forward_seq = '0;
  int rev_latency = 50;
  int drop_ack = 0;
  bit early_nack = 1'b0;
  seq_t early_nack_seq = '0;
  recovery_t early_nack_recovery = '0;
  bit early_ack = 1'b0;
  seq_t early_ack_seq = '0;
  recovery_t nack_recovery_seen = '0;
  seq_t nack_seq_sent = '0;
  recovery_t nack_recovery_sent = '0;
  int drop_nack = 0;
  int drop_fct = 0;
  int grp_ready_percent = 85;
  bit after_end = 1'b1;
  int rtb_fail_seq = -1;
  int rtb_fail_id = -1;
  int rtb_fail_prefix = 0;
  int ack_pass_span = -1;
  seq_t ack_base = '0;
  seq_t ack_passed = '0;

  // One frame watched at the group port, and the rows of its slot written
  int watch_seq = -1;
  int watch_ends = 0;
  logic [1:0] watch_kind = '0;
  int watch_words = 0;
  word_t watch_sof = '0;
  int watch_slot = -1;
  int watch_rows_written = 0;
  int watch_rows_read = 0;

  // Credit and frame reports per VC, for the first-row discard case
  int frames_taken[VCS] = '{default: 0};
  int frames_reported[VCS] = '{default: 0};
  int words_reported[VCS] = '{default: 0};
  int rows_refunded[VCS] = '{default: 0};
  int whole_refunds[VCS] = '{default: 0};
  int rows_charged[VCS] = '{default: 0};
  int words_sent[VCS] = '{default: 0};
  int first_reads_cancelled[VCS] = '{default: 0};
  int first_rows_discarded[VCS] = '{default: 0};
  int txb_fail_reads = 0;

  // Transmit monitor
  frame_record_t records[64];
  frame_record_t current;
  int highest_new = 63;
  bit in_frame = 1'b0;
  int lset_step = 0;
  word_t control_expected[$];
  word_t lset_expected[LSET_WORDS];

  // Statistics
  int frames_new = 0;
  int frames_replayed = 0;
  int retries = 0;
  int nacks_sent = 0;
  int acks_sent = 0;
  int fcts_sent = 0;
  int crc8_errors = 0;
  int crc16_errors = 0;
  int continuation_drops = 0;
  int rx_reset_drops = 0;
  int rx_rows_written[VCS] = '{default: 0};
  int rx_rows_read[VCS] = '{default: 0};
  int tx_reset_drops = 0;
  int ends_read = 0;

  // Packet ends returned to the transmitter, and those it retired
  int held_returned = 0;
  int held_cut = 0;
  int held_retired = 0;
  int last_read_id = 0;
  int last_read_row = 0;
  bit last_read_last = 1'b0;
  int rtb_fails_seen = 0;
  int edac_fails = 0;
  int controls_checked = 0;
  int carried_controls = 0;
  int lsets_checked = 0;
  bit window_full_seen = 1'b0;
  int recovery_count = 0;
  int recovery_max = 0;
  longint unsigned recovery_sum = 0;
  bit measure_armed = 1'b0;
  bit measure_enable = 1'b1;
  bit measure_replay_seen = 1'b0;
  longint unsigned measure_start = 0;
  seq_t measure_seq = '0;

  // Close a recovery time measurement
  task automatic measure_done();
    int time_taken = int'(cycle - measure_start);
    recovery_count++;
    recovery_sum += longint'(time_taken);
    if (time_taken > recovery_max) recovery_max = time_taken;
    $display("[%0d] recovery in %0d cycles (damaged row at link_rx to first replayed row out)",
             cycle, time_taken);
    if (time_taken >= ACK_TIMEOUT) fail("recovery waited for the ACK timeout");
    measure_armed = 1'b0;
  endtask

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  //--------------------------------------------------------------------
  // Packet source
  //--------------------------------------------------------------------

  task automatic make_packet(int vc, int fixed_bytes = 0);
    int bytes;
    int rows;
    int kind;
    bit user_error;
    expect_t entry;
    kind = random_range(0, 99);
    if (kind < 30) bytes = random_range(1, ROW_BYTES);
    else if (kind < 70) bytes = random_range(1, 4 * FRAME_WORDS);
    else bytes = random_range(4 * FRAME_WORDS, 600);
    user_error = random_range(0, 99) < 3;
    if (fixed_bytes != 0) begin
      bytes = fixed_bytes;
      user_error = 1'b0;
    end
    rows = (bytes + ROW_BYTES - 1) / ROW_BYTES;
    for (int row = 0; row < rows; row++) begin
      txb_row_t r;
      r.id = next_id;
      r.row = row;
      r.last = row == rows - 1;
      r.bytes = r.last ? bytes - row * ROW_BYTES : ROW_BYTES;
      r.user_error = r.last && user_error;
      r.fail = 1'b0;
      txb_queue[vc].push_back(r);
    end
    entry.id = next_id;
    entry.bytes = bytes;
    entry.user_error = user_error;
    entry.expect_error = user_error;
    entry.prefix_rows = rows;
    entry.at_risk = 1'b0;
    entry.error_bytes = 0;
    expected[vc].push_back(entry);
    next_id++;
    generated++;
  endtask

  // Mark a row of a queued packet uncorrectable
  task automatic inject_txb_fail(int vc);
    int first;
    int id;
    int count;
    int pick;
    if (txb_queue[vc].size() < 4) return;
    // Pick a packet that has not started, away from the head
    first = 2;
    while (first < txb_queue[vc].size() && txb_queue[vc][first].row != 0) first++;
    if (first >= txb_queue[vc].size()) return;
    id = txb_queue[vc][first].id;
    count = 0;
    while (first + count < txb_queue[vc].size() && txb_queue[vc][first+count].id == id) count++;
    pick = random_range(0, count - 1);
    txb_queue[vc][first+pick].fail = 1'b1;
    foreach (expected[vc][i]) begin
      if (expected[vc][i].id == id) begin
        expected[vc][i].expect_error = 1'b1;
        expected[vc][i].prefix_rows  = pick;
      end
    end
    $display("[%0d] transmit buffer row %0d of packet %0d on VC %0d made uncorrectable", cycle,
             pick, id, vc);
  endtask

  //--------------------------------------------------------------------
  // Scoreboard
  //--------------------------------------------------------------------

  function automatic bit packet_matches(expect_t entry, int vc, bit error, bit allow_truncated);
    int length = rx_packet[vc].size();
    int compare;
    if (entry.expect_error || allow_truncated) begin
      if (!error && !allow_truncated) return 1'b0;
      if (!error && length != entry.bytes) return 1'b0;
      if (error && entry.error_bytes != 0 && length != entry.error_bytes) return 1'b0;
      compare = entry.prefix_rows * ROW_BYTES;
      if (compare > entry.bytes) compare = entry.bytes;
      if (compare > length) compare = length;
      if (!error) compare = length;
      for (int i = 0; i < compare; i++) begin
        if (rx_packet[vc][i] != packet_byte(entry.id, i)) return 1'b0;
      end
      return 1'b1;
    end
    if (error != entry.user_error || length != entry.bytes) return 1'b0;
    for (int i = 0; i < length; i++) begin
      if (rx_packet[vc][i] != packet_byte(entry.id, i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_packet(int vc, bit error);
    forever begin
      if (expected[vc].size() == 0) begin
        fail($sformatf(
             "VC %0d delivered a packet of %0d bytes that was never sent", vc, rx_packet[vc].size()
             ));
      end
      if (verbose) begin
        $display("[%0d] VC %0d delivered %0d bytes error %0d, expecting packet %0d at risk %0d",
                 cycle, vc, rx_packet[vc].size(), error, expected[vc][0].id,
                 expected[vc][0].at_risk);
      end
      if (packet_matches(expected[vc][0], vc, error, expected[vc][0].at_risk)) begin
        delivered++;
        if (error) delivered_error++;
        void'(expected[vc].pop_front());
        break;
      end
      if (!expected[vc][0].at_risk) begin
        if (rx_packet[vc].size() >= 4) begin
          $display("received packet starts with %02x%02x%02x%02x", rx_packet[vc][3],
                   rx_packet[vc][2], rx_packet[vc][1], rx_packet[vc][0]);
        end
        foreach (expected[vc][i]) begin
          if (i < 4) begin
            $display("expected %0d: packet %0d bytes %0d at risk %0d", i, expected[vc][i].id,
                     expected[vc][i].bytes, expected[vc][i].at_risk);
          end
        end
        fail($sformatf(
             "VC %0d packet %0d: got %0d bytes error %0d, expected %0d bytes error %0d",
             vc,
             expected[vc][0].id,
             rx_packet[vc].size(),
             error,
             expected[vc][0].bytes,
             expected[vc][0].expect_error
             ));
      end
      void'(expected[vc].pop_front());
    end
    rx_packet[vc].delete();
  endtask

  //--------------------------------------------------------------------
  // Transmit monitor: frames and control words at the group port
  //--------------------------------------------------------------------

  task automatic finish_frame(word_t end_word);
    logic [15:0] crc;
    int seq;
    int last_bytes;
    logic [1:0] kind;
    crc = 16'hFFFF;
    for (int b = 0; b < 4; b++) crc = tb_crc16_byte(crc, current.sof[8*b+:8]);
    for (int w = 0; w < current.words; w++) begin
      for (int b = 0; b < 4; b++) crc = tb_crc16_byte(crc, current.data[w][8*b+:8]);
    end
    crc = tb_crc16_byte(crc, end_word[7:0]);
    crc = tb_crc16_byte(crc, end_word[15:8]);
    if ({end_word[23:16], end_word[31:24]} != crc) fail("END word carries a wrong CRC-16");
    kind = end_word[15:14];
    if (kind == 2'b00) fail("END kind 00 sent");
    if (end_word[13:10] != '0 || end_word[7:0] != CODE_END) fail("malformed END word");
    if (current.words == 0 || current.words > FRAME_WORDS) fail("frame length out of range");
    if (kind == 2'b01 && current.words != limit_rows * LANES) begin
      fail($sformatf("EOF frame with %0d words", current.words));
    end
    last_bytes = int'(end_word[9:8]) + 1;
    for (int b = last_bytes; b < 4; b++) begin
      if (current.data[current.words-1][8*b+:8] != 8'h00) fail("unused END bytes not zero");
    end
    if (current.sof[15] && (current.words != 3 || kind != 2'b10)) fail("malformed broadcast");
    current.kind = kind;
    current.complete = 1'b1;
    seq = int'(current.sof[21:16]);
    if (seq == watch_seq) begin
      watch_ends++;
      watch_kind  = kind;
      watch_words = current.words;
      watch_sof   = current.sof;
    end
    if (records[seq].valid && records[seq].complete) begin
      // A replay repeats the frame, or ends it EEP after an uncorrectable row
      frames_replayed++;
      if (records[seq].sof != current.sof || records[seq].words != current.words) begin
        $display("original SOF %08x words %0d, replay SOF %08x words %0d", records[seq].sof,
                 records[seq].words, current.sof, current.words);
        fail($sformatf("replay of frame %0d differs from the original", seq));
      end
      for (int w = 0; w < current.words; w++) begin
        if (seq != rtb_fail_seq && records[seq].data[w] != current.data[w]) begin
          fail($sformatf("replay of frame %0d carries other data", seq));
        end
      end
      if (seq == rtb_fail_seq) begin
        if (kind != 2'b11) fail("replay from an uncorrectable row did not end EEP");
        rtb_fails_seen++;
      end else if (kind != records[seq].kind) begin
        fail($sformatf("replay of frame %0d changed its end kind", seq));
      end
    end else begin
      records[seq] = current;
      records[seq].valid = 1'b1;

      // Charge a new data frame its rows, and one more with the first bit
      if (!current.sof[15]) begin
        rows_charged[int'(current.sof[10:8])] += (current.words + LANES - 1) / LANES +
            int'(current.sof[14]);
        words_sent[int'(current.sof[10:8])] += current.words;
      end
    end
  endtask

  task automatic monitor_group();
    int words;
    word_t w;
    words = int'(grp_count);
    if (verbose) begin
      string text = "";
      for (int i = 0; i < words; i++) begin
        text = {text, $sformatf(" %s%08x", grp_control[i] ? "K" : "", grp_words[i])};
      end
      $display("[%0d] group mode %0d:%s", cycle, grp_mode, text);
    end
    if (grp_mode == 2'd2) begin
      if (words != 1 || !grp_control[0]) fail("LSET group shape");
      if (grp_words[0] != lset_expected[lset_step]) fail("LSET word out of order");
      lset_step = (lset_step + 1) % LSET_WORDS;
      if (lset_step == 0) lsets_checked++;
      return;
    end
    if (lset_step != 0) fail("LSET words not consecutive");
    if (grp_mode == 2'd1) begin
      if (words != 1 || !grp_control[0] || grp_words[0][7:0] != CODE_NACK) fail("NACK group");
    end
    if (words == 0 || words > GROUP_WORDS) fail("group count out of range");
    // An ACK or FCT travels alone or after the words of a frame row
    if (grp_control[words-1] && grp_words[words-1][7:0] != CODE_SOF &&
        grp_words[words-1][7:0] != CODE_END) begin
      w = grp_words[words-1];
      if (words > 1 && w[7:0] != CODE_ACK && w[7:0] != CODE_FCT) begin
        fail("control word other than ACK or FCT after a frame row");
      end
      if (control_expected.size() == 0) fail("control word sent that was not requested");
      if (w != control_expected[0]) fail("control word differs from its request");
      void'(control_expected.pop_front());
      controls_checked++;
      if (words > 1) carried_controls++;
      words--;
      if (words == 0) return;
    end
    for (int i = 0; i < words; i++) begin
      w = grp_words[i];
      if (grp_control[i] && w[7:0] == CODE_SOF) begin
        if (i != 0) fail("SOF inside a group");
        if (w[31:24] != tb_crc8(w[23:0])) fail("SOF with a bad CRC-8");
        if (w[13:11] != '0 || w[23:22] != '0) fail("SOF reserved bits set");
        if (w[15] && (w[10:8] != '0 || !w[14])) fail("broadcast SOF not on VC 0 or not first");
        current = '{default: '0};
        current.valid = 1'b1;
        current.sof = w;
        in_frame = 1'b1;
        if (int'(w[21:16]) == (highest_new + 1) % 64) begin
          highest_new = int'(w[21:16]);
          records[highest_new].valid = 1'b0;
          if (highest_new == rtb_fail_seq) rtb_fail_seq = -1;
          frames_new++;
        end
      end else if (grp_control[i] && w[7:0] == CODE_END) begin
        if (i != words - 1) fail("END inside a group");
        if (!in_frame) fail("END outside a frame");
        finish_frame(w);
        in_frame = 1'b0;
      end else if (grp_control[i]) begin
        fail("control word inside a frame row");
      end else begin
        if (!in_frame) fail("payload word outside a frame");
        if (current.words < 64) current.data[current.words] = w;
        current.words++;
      end
    end
  endtask

  // Turn a frame group into a row for the far receiver
  task automatic forward_group();
    fwd_item_t item;
    fwd_item_t first;
    int index;
    int words;
    bit drop;
    item  = '{default: '0};
    words = int'(grp_count);
    index = 0;
    if (grp_control[0] && grp_words[0][7:0] == CODE_SOF) begin
      item.sof_valid = 1'b1;
      item.sof = grp_words[0];
      index = 1;
    end
    while (index < words && !grp_control[index]) begin
      item.data[item.count] = grp_words[index];
      item.count++;
      index++;
    end
    if (index < words && grp_control[index] && grp_words[index][7:0] == CODE_END) begin
      item.end_valid = 1'b1;
      item.end_word  = grp_words[index];
    end
    if (item.sof_valid) forward_seq = item.sof[21:16];
    item.frame_seq = forward_seq;

    // Apply the pending fault
    drop = 1'b0;
    unique case (fwd_command)
      FWD_DAMAGE_PAYLOAD:
      if (item.count != 0 && !item.sof_valid && !item.end_valid) begin
        item.damaged = 1'b1;
        item.measure = 1'b1;
        fwd_command  = FWD_NONE;
      end
      FWD_CORRUPT_PAYLOAD:
      if (item.count != 0 && !item.sof_valid) begin
        item.data[0][1] = !item.data[0][1];
        item.measure = 1'b1;
        fwd_command = FWD_NONE;
      end
      FWD_BAD_SOF:
      if (item.sof_valid) begin
        item.sof[17] = !item.sof[17];
        item.measure = 1'b1;
        fwd_command  = FWD_NONE;
      end
      FWD_DAMAGE_END:
      if (item.end_valid) begin
        item.damaged = 1'b1;
        item.measure = 1'b1;
        fwd_command  = FWD_NONE;
      end
      FWD_DROP_SOF:
      if (item.sof_valid && !item.end_valid) begin
        drop = 1'b1;
        fwd_command = FWD_NONE;
      end
      FWD_DROP_END:
      if (item.end_valid && !item.sof_valid) begin
        drop = 1'b1;
        fwd_command = FWD_NONE;
      end
      FWD_DAMAGE_IDLE:
      if (after_end && item.sof_valid) begin
        fwd_item_t idle;
        idle = '{default: '0};
        idle.count = 1;
        idle.data[0] = word_t'($urandom);
        idle.damaged = 1'b1;
        push_forward(idle);
        fwd_command = FWD_NONE;
      end
      default: ;
    endcase
    if (verbose && (item.measure || drop)) begin
      $display("[%0d] fault applied: SOF %0d %08x count %0d END %0d drop %0d", cycle,
               item.sof_valid, item.sof, item.count, item.end_valid, drop);
    end
    after_end = item.end_valid;
    if (drop || cycle < fwd_blackout_until) return;

    // Split some rows the way a row former may present them
    if (item.sof_valid && item.count != 0 && random_range(0, 9) == 0) begin
      first = '{default: '0};
      first.sof_valid = 1'b1;
      first.sof = item.sof;
      first.damaged = item.damaged;
      first.measure = item.measure;
      first.frame_seq = item.frame_seq;
      item.sof_valid = 1'b0;
      item.measure = 1'b0;
      push_forward(first);
    end
    if (item.end_valid && item.count != 0 && random_range(0, 9) == 0) begin
      first = item;
      first.end_valid = 1'b0;
      item = '{default: '0};
      item.end_valid = 1'b1;
      item.end_word = first.end_word;
      item.damaged = first.damaged;
      item.measure = first.measure;
      item.frame_seq = first.frame_seq;
      first.measure = 1'b0;
      push_forward(first);
    end
    push_forward(item);
  endtask

  task automatic push_forward(fwd_item_t item);
    longint unsigned due;
    due = cycle + longint'(fwd_latency);
    if (due <= fwd_last_due) due = fwd_last_due + 1;
    item.due = due;
    fwd_last_due = due;
    fwd_queue.push_back(item);
  endtask

  task automatic push_reverse(rev_item_t item);
    longint unsigned due;
    due = cycle + longint'(rev_latency);
    if (due <= rev_last_due) due = rev_last_due + 1;
    item.due = due;
    rev_last_due = due;
    rev_queue.push_back(item);
  endtask

  //--------------------------------------------------------------------
  // Link reset at both ends
  //--------------------------------------------------------------------

  task automatic reset_models();
    fwd_queue.delete();
    rev_queue.delete();
    fwd_last_due = cycle;
    rev_last_due = cycle;
    for (int vc = 0; vc < VCS; vc++) begin
      int unsent[$];
      // Packets not yet started are emptied from the buffer, the others may be cut
      foreach (txb_queue[vc][i]) begin
        if (txb_queue[vc][i].row == 0) unsent.push_back(txb_queue[vc][i].id);
      end
      txb_queue[vc].delete();
      for (int i = expected[vc].size() - 1; i >= 0; i--) begin
        if (expected[vc][i].id inside {unsent}) expected[vc].delete(i);
        else expected[vc][i].at_risk = 1'b1;
      end
    end
    bc_at_risk = bc_expected.size();
    txb_p1 = '{default: '0};
    cancel_left = 0;
    for (int seq = 0; seq < 64; seq++) records[seq].valid = 1'b0;
    highest_new = 63;
    in_frame = 1'b0;
    lset_step = 0;
    control_expected.delete();
    measure_armed = 1'b0;
    rtb_fail_seq  = -1;
  endtask

  //--------------------------------------------------------------------
  // Cycle model
  //--------------------------------------------------------------------

  always @(posedge clk) begin
    txb_read_t returning;
    int vc;
    bit first_read;
    cycle++;
    if (cycle > longint'(CYCLE_LIMIT)) fail("cycle watchdog expired");

    // Track the last recovery number that reached the transmitter
    if (!rst_n || link_reset) nack_recovery_seen = '0;
    else if (rx_nack.valid) nack_recovery_seen = rx_nack.recovery;

    if (!rst_n) begin
      // nothing
    end else if (link_reset) begin
      // An end returning in the cycle of the pulse is retired by the buffer
      if (txb_rd_held_counted) held_cut++;
      txb_rd_held_counted <= 1'b0;
      reset_models();
      txb_rd_valid <= 1'b0;
      row_valid <= 1'b0;
      rx_ack <= '0;
      rx_nack <= '0;
      rx_fct <= '0;
      a_ack_request <= 1'b0;
      a_nack_request <= 1'b0;
      a_fct_request <= 1'b0;
      a_lset_valid <= 1'b0;
    end else begin

      // Transmit buffer: return the row read two cycles ago
      returning = txb_p1;
      txb_rd_valid <= returning.valid;
      txb_rd_last <= returning.row.last;
      txb_rd_bytes <= ROW_BYTES_BITS'(returning.row.bytes);
      txb_rd_user_error <= returning.row.user_error;
      txb_rd_fail <= returning.valid && !returning.cancel && returning.row.fail;
      txb_rd_held_end <= returning.row.last;
      txb_rd_held_counted <= returning.valid && !returning.cancel && returning.row.last;
      if (returning.valid && !returning.cancel && returning.row.last) held_returned++;
      for (int lane = 0; lane < LANES; lane++) begin
        automatic word_t w = '0;
        for (int b = 0; b < 4; b++) begin
          if (4 * lane + b < returning.row.bytes) begin
            w[8*b+:8] = packet_byte(returning.row.id, returning.row.row * ROW_BYTES + 4 * lane + b);
          end else begin
            w[8*b+:8] = 8'($urandom);
          end
        end
        txb_rd_data[lane] <= w;
      end

      // Transmit buffer: take this cycle's read
      txb_p1 = '{default: '0};
      first_read = txb_rd_en && pick_take && !pick_bcast;
      if (txb_rd_en) begin
        vc = int'(txb_rd_vc);
        if (vc >= VCS) fail("read of a VC that does not exist");
        // Reads right after a failed row are cancelled, and the rows they would have read may
        // already be discarded
        if (txb_queue[vc].size() == 0 && !(cancel_left > 0 && cancel_vc == vc)) begin
          fail($sformatf("read of empty VC %0d", vc));
        end
        if (verbose && txb_queue[vc].size() != 0) begin
          $display("[%0d] read VC %0d packet %0d row %0d last %0d ahead %0d", cycle, vc,
                   txb_queue[vc][0].id, txb_queue[vc][0].row, txb_queue[vc][0].last,
                   txb_last_ahead);
        end
        txb_p1.valid = 1'b1;
        txb_p1.vc = vc;
        txb_p1.row.bytes = ROW_BYTES;
        if (txb_queue[vc].size() != 0) txb_p1.row = txb_queue[vc][0];
        if (cancel_left > 0 && cancel_vc == vc) begin
          txb_p1.cancel = 1'b1;
        end else begin
          last_read_id   = txb_p1.row.id;
          last_read_row  = txb_p1.row.row;
          last_read_last = txb_p1.row.last;
          if (txb_p1.row.last) ends_read++;
          void'(txb_queue[vc].pop_front());
        end
      end
      if (cancel_left > 0) cancel_left--;

      // A failed row cancels later reads of its VC and drops the rest of its packet
      if (returning.valid && !returning.cancel && returning.row.fail) begin
        cancel_vc   = returning.vc;
        cancel_left = 1;
        if (txb_p1.valid && txb_p1.vc == returning.vc && !txb_p1.cancel) begin
          txb_queue[returning.vc].push_front(txb_p1.row);
          txb_p1.cancel = 1'b1;
        end
        while (txb_queue[returning.vc].size() != 0 &&
               txb_queue[returning.vc][0].id == returning.row.id) begin
          void'(txb_queue[returning.vc].pop_front());
        end
      end
      if (first_read && txb_p1.cancel) first_reads_cancelled[txb_p1.vc]++;

      // Packet source
      for (int v = 0; v < VCS; v++) begin
        if (generate_on && generated < PACKETS && txb_queue[v].size() < 3 * FRAME_ROWS &&
            random_range(
                0, 3
            ) == 0) begin
          make_packet(v);
        end
      end
      if (generate_on && bc_queue.size() < 2 && random_range(0, 299) == 0) begin
        bc_queue.push_back({8'($urandom), $urandom, $urandom});
      end

      // Scheduler: broadcast first, then round-robin over ready VCs with credit
      if (pick_take) begin
        if (pick_bcast) begin
          bc_expected.push_back(bc_queue.pop_front());
        end else begin
          rr_pointer = (int'(pick_vc) + 1) % VCS;
        end
      end
      for (int v = 0; v < VCS; v++) begin
        head_last[v] <= txb_queue[v].size() != 0 && txb_queue[v][0].last;
        vc_ready[v] = txb_queue[v].size() != 0 && !(cancel_left > 0 && cancel_vc == v);
      end
      begin
        automatic bit found = 1'b0;
        pick_valid <= 1'b0;
        if (bc_queue.size() != 0) begin
          found = 1'b1;
          pick_valid <= 1'b1;
          pick_bcast <= 1'b1;
          pick_vc <= '0;
        end
        for (int k = 0; k < VCS && !found; k++) begin
          automatic int v = (rr_pointer + k) % VCS;
          if (vc_ready[v] && credit_ok[v]) begin
            found = 1'b1;
            pick_valid <= 1'b1;
            pick_bcast <= 1'b0;
            pick_vc <= vc_t'(v);
          end
        end
        bc_msg_valid <= bc_queue.size() != 0;
        if (bc_queue.size() != 0) begin
          bc_msg_channel <= bc_queue[0][71:64];
          bc_msg_data <= bc_queue[0][63:0];
        end
      end

      // Near-end control requests for the transmitter to insert
      if (a_ack_taken) begin
        control_expected.push_back(control_word(CODE_ACK, {2'b00, a_ack_seq}, 8'h00));
        a_ack_request <= 1'b0;
      end else if (!a_ack_request && random_range(0, 199) == 0) begin
        a_ack_request <= 1'b1;
        a_ack_seq <= seq_t'($urandom);
      end
      if (a_nack_taken) begin
        control_expected.push_back(control_word(
                                   CODE_NACK, {2'b00, a_nack_seq}, {4'h0, a_nack_recovery}));
        a_nack_request <= 1'b0;
      end else if (!a_nack_request && random_range(0, 499) == 0) begin
        a_nack_request <= 1'b1;
        a_nack_seq <= seq_t'($urandom);
        a_nack_recovery <= recovery_t'($urandom);
      end
      if (a_fct_taken) begin
        control_expected.push_back(
            control_word(CODE_FCT, {1'b0, a_fct_vc, a_fct_limit[11:8]}, a_fct_limit[7:0]));
        a_fct_request <= 1'b0;
      end else if (!a_fct_request && random_range(0, 199) == 0) begin
        a_fct_request <= 1'b1;
        a_fct_vc <= vc_t'($urandom);
        a_fct_limit <= credit_t'($urandom);
      end
      if (a_lset_ready) begin
        a_lset_valid <= 1'b0;
      end else if (!a_lset_valid && random_range(0, 999) == 0) begin
        word_t words[LSET_WORDS];
        for (int i = 0; i < LSET_WORDS; i++) words[i] = {$urandom} | 32'h0000_0001;
        for (int i = 0; i < LSET_WORDS; i++) lset_expected[i] = words[i];
        a_lset_valid <= 1'b1;
        a_lset_words <= {words[3], words[2], words[1], words[0]};
      end

      // Group port: monitor and forward
      if (grp_valid && grp_ready) begin
        monitor_group();
        if (grp_mode == 2'd0 && !(grp_count == 1 && grp_control[0] &&
            grp_words[0][7:0] != CODE_SOF && grp_words[0][7:0] != CODE_END)) begin
          forward_group();
        end
      end
      grp_ready <= random_range(0, 99) < grp_ready_percent;

      // Forward channel: one row a cycle to the receiver
      row_valid <= 1'b0;
      row_sof_valid <= 1'b0;
      row_end_valid <= 1'b0;
      row_damaged <= 1'b0;
      if (fwd_queue.size() != 0 && fwd_queue[0].due <= cycle) begin
        automatic fwd_item_t item = fwd_queue.pop_front();
        row_valid <= 1'b1;
        row_sof_valid <= item.sof_valid;
        row_sof <= item.sof;
        row_count <= ROW_COUNT_BITS'(item.count);
        for (int lane = 0; lane < LANES; lane++) row_data[lane] <= item.data[lane];
        row_end_valid <= item.end_valid;
        row_end <= item.end_word;
        row_damaged <= item.damaged;
        if (verbose) begin
          $display(
              "[%0d] row to link_rx: SOF %0d seq %0d count %0d END %0d damaged %0d E %0d rec %0d",
              cycle, item.sof_valid, item.sof[21:16], item.count, item.end_valid, item.damaged,
              u_link_rx.u_seq.expected_r, u_link_rx.u_seq.recovering_r);
        end
        if (item.measure && measure_enable) begin
          measure_armed = 1'b1;
          measure_replay_seen = 1'b0;
          measure_start = cycle;
          measure_seq = item.frame_seq;
        end else if (measure_armed && item.sof_valid && item.sof[21:16] == measure_seq &&
                     !item.damaged) begin
          measure_replay_seen = 1'b1;
        end
      end
      if (fwd_latency < 40) fwd_latency = 40;
      else if (fwd_latency > 60) fwd_latency = 60;
      else if (random_range(0, 63) == 0) fwd_latency += random_range(-1, 1);

      // Reverse channel: the far transmitter sends the receiver's requests
      if (b_nack_taken) begin
        nacks_sent++;
        nack_seq_sent = b_nack_seq;
        nack_recovery_sent = b_nack_recovery;
        if (drop_nack > 0) drop_nack--;
        else if (cycle >= nack_blackout_until) begin
          push_reverse('{REV_NACK, b_nack_seq, b_nack_recovery, '0, '0, 0});
        end
      end
      if (b_ack_taken) begin
        acks_sent++;
        if (drop_ack > 0) drop_ack--;
        else if (cycle >= ack_blackout_until && !ack_held(b_ack_seq)) begin
          push_reverse('{REV_ACK, b_ack_seq, '0, '0, '0, 0});
          ack_passed = b_ack_seq;
        end
      end
      if (b_fct_taken) begin
        fcts_sent++;
        if (fct_last[int'(b_fct_vc)] >= 0 &&
            credit_t'(b_fct_limit - credit_t'(fct_last[int'(b_fct_vc)])) >= credit_t'(2048)) begin
          fail($sformatf("FCT for VC %0d went back from %0d to %0d", b_fct_vc,
                         fct_last[int'(b_fct_vc)], b_fct_limit));
        end
        fct_last[int'(b_fct_vc)] = int'(b_fct_limit);
        if (drop_fct > 0) drop_fct--;
        else begin
          push_reverse('{REV_FCT, '0, '0, b_fct_vc, b_fct_limit, 0});
        end
      end
      b_slot  <= random_range(0, 99) < 80;
      rx_ack  <= '0;
      rx_nack <= '0;
      rx_fct  <= '0;
      if (rev_queue.size() != 0 && rev_queue[0].due <= cycle) begin
        automatic rev_item_t item = rev_queue.pop_front();
        unique case (item.kind)
          REV_ACK: begin
            rx_ack <= '{1'b1, item.seq};
            // An ACK and a NACK may share a row
            if (rev_queue.size() != 0 && rev_queue[0].due <= cycle + 1 &&
                rev_queue[0].kind == REV_NACK) begin
              automatic rev_item_t nack = rev_queue.pop_front();
              rx_nack <= '{1'b1, nack.seq, nack.recovery};
            end
          end
          REV_NACK: begin
            rx_nack <= '{1'b1, item.seq, item.recovery};
            if (verbose)
              $display(
                  "[%0d] NACK %0d recovery %0d to the transmitter", cycle, item.seq, item.recovery
              );
          end
          default: begin
            for (int v = 0; v < VCS; v++) begin
              if (item.vc == vc_t'(v)) rx_fct[v] <= '{1'b1, item.limit};
            end
          end
        endcase
      end
      if (early_nack) begin
        rx_nack <= '{1'b1, early_nack_seq, early_nack_recovery};
        early_nack = 1'b0;
      end
      if (early_ack) begin
        rx_ack <= '{1'b1, early_ack_seq};
        early_ack = 1'b0;
      end
      if (rev_latency < 40) rev_latency = 40;
      else if (rev_latency > 60) rev_latency = 60;
      else if (random_range(0, 63) == 0) rev_latency += random_range(-1, 1);
    end

    if (verbose && (link_reset || u_link_rx.u_store.reset_pending_r != 0 ||
                    u_link_rx.u_store.reset_rewind_r != 0)) begin
      $display("[%0d] reset state: open %b pending %b rewind %b fill %0d", cycle,
               u_link_rx.u_store.open_r, u_link_rx.u_store.reset_pending_r,
               u_link_rx.u_store.reset_rewind_r, u_link_rx.u_store.queue_fill);
    end

    // Receive buffer model
    if (verbose && (wr_valid || commit || rewind)) begin
      $display(
          "[%0d] rx op: write %0d vc %0d word0 %08x last %0d bytes %0d error %0d commit %0d rewind %0d frame vc %0d",
          cycle, wr_valid, wr_vc, wr_data[0], wr_last, wr_bytes, wr_error, commit, rewind,
          frame_vc);
    end
    if (rst_n) begin
      if (wr_valid) begin
        rx_row_t r;
        vc = int'(wr_vc);
        if (guard[vc]) fail($sformatf("row written to VC %0d after it was emptied", vc));
        for (int lane = 0; lane < LANES; lane++) r.data[lane] = wr_data[lane];
        r.last  = wr_last;
        r.bytes = int'(wr_bytes);
        r.error = wr_error;
        rx_pending[vc].push_back(r);
        rx_rows_written[vc]++;
        if (measure_armed && measure_replay_seen) measure_done();
      end
      if ((free_valid || bc_valid) && measure_armed && measure_replay_seen) measure_done();

      // The far end's packet end frees the row that the packet's first frame paid for its
      // error end, and an error end row of the receiver takes that row
      if (commit) begin
        vc = int'(frame_vc);
        if (guard[vc]) fail($sformatf("frame committed on VC %0d after it was emptied", vc));
        while (rx_pending[vc].size() != 0) begin
          automatic rx_row_t r = rx_pending[vc].pop_front();
          if (r.last && r.bytes != 0) freed[vc]++;
          model_open[vc] = !r.last;
          rx_committed[vc].push_back(r);
        end
      end
      if (rewind) begin
        if (guard[int'(frame_vc)]) fail($sformatf("VC %0d rewound after it was emptied", frame_vc));
        rx_pending[int'(frame_vc)].delete();
      end
      if (free_valid) freed[int'(free_vc)] += int'(free_rows);

      // Emptying a VC frees every row it holds
      for (int v = 0; v < VCS; v++) begin
        if (emptied[v]) begin
          if (rx_pending[v].size() != 0) fail($sformatf("VC %0d emptied inside a frame", v));
          freed[v] += rx_committed[v].size() + int'(model_open[v]);
          rx_committed[v].delete();
          rx_packet[v].delete();
          model_open[v] = 1'b0;
        end
      end

      // A link reset counts the rows still held, and the error end row that will close an open
      // packet, as negative freed rows, and the receiver rewinds every uncommitted row itself
      if (link_reset) begin
        for (int v = 0; v < VCS; v++) begin
          freed[v] = -rx_committed[v].size() - int'(model_open[v]);
          model_limit[v] = 0;
          fct_last[v] = -1;
        end
      end
      for (int v = 0; v < VCS; v++) begin
        automatic int occupancy = rx_pending[v].size() + rx_committed[v].size();
        automatic int count;
        if (occupancy > max_occupancy) max_occupancy = occupancy;
        if (occupancy > REGION_ROWS) begin
          fail($sformatf("VC %0d holds %0d rows in a region of %0d", v, occupancy, REGION_ROWS));
        end

        // The user reads one row now and then
        if (rx_committed[v].size() != 0 && random_range(0, 99) < read_percent[v]) begin
          automatic rx_row_t r = rx_committed[v].pop_front();
          freed[v]++;
          rx_rows_read[v]++;
          for (int b = 0; b < r.bytes; b++) rx_packet[v].push_back(r.data[b/4][8*(b%4)+:8]);
          if (r.last) check_packet(v, r.error);
        end

        // The limit is the highest count since the link reset
        count = freed[v] + REGION_ROWS - 1;
        if (count > model_limit[v]) model_limit[v] = count;
        credit_limit[v] <= credit_t'(model_limit[v]);
      end
      if (bc_valid) begin
        forever begin
          if (bc_expected.size() == 0) fail("broadcast message received that was never sent");
          if (bc_expected[0] == {bc_channel, bc_data}) break;
          if (bc_at_risk == 0) fail("broadcast message out of order or changed");
          void'(bc_expected.pop_front());
          bc_at_risk--;
        end
        void'(bc_expected.pop_front());
        if (bc_at_risk > 0) bc_at_risk--;
        bc_delivered++;
      end
    end

    if (verbose && u_link_tx.u_return.s3_r.valid) begin
      $display(
          "[%0d] s3 source %0d seq %0d row %0d end %0d keep %0d send %0d trigger %0d number %0d",
          cycle, u_link_tx.u_return.s3_r.source, u_link_tx.u_return.s3_seq, u_link_tx.u_return.s3_r.row,
          u_link_tx.u_return.s3_frame_end, u_link_tx.u_return.s3_keep, u_link_tx.u_return.s3_r.send, u_link_tx.trigger,
          u_link_tx.number);
    end

    // Counters
    if (rst_n) begin
      if (retry) retries++;
      if (rtb_rd_fail) edac_fails++;
      if (rtb_wr_en && int'(rtb_wr_slot) == watch_slot &&
          int'(rtb_wr_row) >= watch_rows_written) begin
        watch_rows_written = int'(rtb_wr_row) + 1;
      end
      if (rtb_rd_en && int'(rtb_rd_slot) == watch_slot) watch_rows_read++;
      if (crc8_error) crc8_errors++;
      if (crc16_error) crc16_errors++;
      if (drop_continuation) continuation_drops++;
      tx_reset_drops += int'(drop_tx_reset);
      if (txb_rd_valid && txb_rd_fail) txb_fail_reads++;
      if (pick_take && !pick_bcast) frames_taken[int'(pick_vc)]++;
      if (sent_valid && !sent_bcast) begin
        frames_reported[int'(sent_vc)]++;
        words_reported[int'(sent_vc)] += int'(sent_words);
      end
      if (u_link_tx.u_credit.i_refund_valid) begin
        rows_refunded[int'(u_link_tx.u_credit.i_refund_vc)] +=
            int'(u_link_tx.u_credit.i_refund_rows);
        if (int'(u_link_tx.u_credit.i_refund_rows) == limit_rows + 1) begin
          whole_refunds[int'(u_link_tx.u_credit.i_refund_vc)]++;
        end
      end
      if (u_link_tx.s3.valid && u_link_tx.s3.source == ldg_link_tx_pkg::SOURCE_TXB &&
          u_link_tx.s3.row == '0 && !u_link_tx.s3_keep) begin
        first_rows_discarded[int'(u_link_tx.s3.vc)]++;
      end
      for (int v = 0; v < VCS; v++) held_retired += int'(txb_ends_acked[v]);
      if (drop_rx_reset) rx_reset_drops++;
      if (seq_t'(u_link_tx.u_window.next_r - u_link_tx.u_window.oldest_r) == seq_t'(16)) begin
        window_full_seen = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------
  // Directed sequence
  //--------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until every queued packet has been sent and acknowledged
  task automatic wait_idle();
    automatic int waited = 0;
    automatic bit busy = 1'b1;
    while (busy) begin
      @(negedge clk);
      waited++;
      if (waited > 60000) fail("traffic did not drain");
      busy = bc_queue.size() != 0 || u_link_tx.u_window.next_r != u_link_tx.u_window.oldest_r ||
          u_link_tx.u_issue.new_busy_r || u_link_rx.u_seq.recovering_r;
      for (int v = 0; v < VCS; v++) begin
        if (txb_queue[v].size() != 0) busy = 1'b1;
      end
    end
  endtask

  task automatic wait_quiet(int limit);
    int waited = 0;
    while ((u_link_rx.u_seq.recovering_r || u_link_tx.u_issue.replay_active_r) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail("link did not settle after an error");
  endtask

  task automatic forward_fault(fwd_command_e command, string name);
    int retries_before = retries;
    $display("[%0d] forward fault: %s", cycle, name);
    fwd_command = command;
    while (fwd_command != FWD_NONE) @(negedge clk);
    wait_cycles(400);
    wait_quiet(3000);
    if (command != FWD_DAMAGE_IDLE && retries == retries_before) begin
      fail($sformatf("%s caused no replay", name));
    end
  endtask

  task automatic recovery_sequence();
    recovery_t start;
    int retries_before;
    int nacks_before;
    $display("[%0d] recovery numbers: R1 acted, damage between frames, R3 acted", cycle);
    wait_quiet(3000);
    start = u_link_rx.u_seq.recovery_r;
    forward_fault(FWD_DAMAGE_PAYLOAD, "R1 damaged payload row");
    if (u_link_rx.u_seq.recovery_r != start + recovery_t'(1))
      fail("R1 was not exactly one recovery");
    retries_before = retries;
    nacks_before   = nacks_sent;
    forward_fault(FWD_DAMAGE_IDLE, "damaged word between frames");
    if (u_link_rx.u_seq.recovery_r != start + recovery_t'(1))
      fail("damage between frames raised a recovery");
    if (nacks_sent != nacks_before || retries != retries_before) begin
      fail("damage between frames caused a NACK or a replay");
    end
    forward_fault(FWD_DAMAGE_PAYLOAD, "R3 damaged payload row");
    if (u_link_rx.u_seq.recovery_r != start + recovery_t'(2)) fail("R3 did not follow R1 directly");
  endtask

  // Flip two bits of the first word of a retry buffer row, an uncorrectable error
  task automatic break_retry_row(int slot, int row);
    int address = slot * SLOT_STRIDE + row;
    u_retry_buf.u_ram.g_macro.g_row[0].g_column[0].g_shape.u_macro.memory[address][3] ^= 1'b1;
    u_retry_buf.u_ram.g_macro.g_row[0].g_column[0].g_shape.u_macro.memory[address][9] ^= 1'b1;
  endtask

  task automatic rtb_fault();
    int seq;
    int tries = 0;
    $display("[%0d] retry buffer row made uncorrectable", cycle);
    // Wait for a new data frame with a full first row, then break its slot
    forever begin
      @(negedge clk);
      tries++;
      if (tries > 20000) fail("no frame found for the retry buffer fault");
      // Prefer a frame that ends with EOF, so that the rest of its packet is dropped
      if (!in_frame && records[highest_new].valid && records[highest_new].complete &&
          !records[highest_new].sof[15] && records[highest_new].words >= 2 &&
          (records[highest_new].kind == 2'b01 || tries > 5000) &&
          !u_link_tx.u_issue.replay_active_r && fwd_queue.size() > 4) begin
        seq = highest_new;
        break;
      end
    end
    // Find the frame's rows still in the channel and damage one
    begin
      bit found = 1'b0;
      foreach (fwd_queue[i]) begin
        if (!found && fwd_queue[i].sof_valid && int'(fwd_queue[i].sof[21:16]) == seq) begin
          fwd_queue[i].damaged = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) begin
        $display("[%0d] frame %0d already delivered, trying again", cycle, seq);
        rtb_fault();
        return;
      end
    end
    rtb_fail_seq = seq;
    rtb_fail_id = int'(records[seq].data[0][19:0]);
    rtb_fail_prefix = int'(records[seq].data[0][31:20]);
    for (int v = 0; v < VCS; v++) begin
      if (records[seq].sof[10:8] == 3'(v)) begin
        foreach (expected[v][i]) begin
          if (expected[v][i].id == rtb_fail_id) begin
            expected[v][i].expect_error = 1'b1;
            expected[v][i].prefix_rows  = rtb_fail_prefix;
          end
        end
      end
    end
    break_retry_row(seq % 16, 0);
    $display("[%0d] frame %0d (packet %0d, row %0d) flipped two bits", cycle, seq, rtb_fail_id,
             rtb_fail_prefix);
    wait_cycles(600);
    wait_quiet(3000);
    if (rtb_fails_seen == 0) fail("replay of the broken slot was not seen");
  endtask

  // Put one frame of a packet straight into the forward channel
  // The frame is built from the specification's word formats, not by the
  // transmitter, so that the receiver can be given a sequence the
  // transmitter never makes.
  task automatic inject_frame(int vc, seq_t seq, bit first, logic [1:0] kind, int id,
                              int first_byte, int bytes, bit truncated = 1'b0,
                              bit bad_crc = 1'b0, int damaged_row = -1);
    word_t sof;
    word_t payload[$];
    word_t end_word;
    logic [15:0] crc;
    logic [7:0] end_byte1;
    int words;
    int index;

    // Build the words
    sof   = control_word(CODE_SOF, {1'b0, first, 3'b000, 3'(vc)}, {2'b00, seq});
    words = (bytes + 3) / 4;
    for (int w = 0; w < words; w++) begin
      word_t word = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < bytes) word[8*b+:8] = packet_byte(id, first_byte + 4 * w + b);
      end
      payload.push_back(word);
    end
    end_byte1 = {kind, 4'b0000, 2'((bytes - 1) % 4)};

    // Compute the CRC-16
    crc = 16'hFFFF;
    for (int b = 0; b < 4; b++) crc = tb_crc16_byte(crc, sof[8*b+:8]);
    foreach (payload[w]) begin
      for (int b = 0; b < 4; b++) crc = tb_crc16_byte(crc, payload[w][8*b+:8]);
    end
    crc = tb_crc16_byte(crc, CODE_END);
    crc = tb_crc16_byte(crc, end_byte1);
    end_word = {crc[7:0], crc[15:8], end_byte1, CODE_END};
    if (bad_crc) end_word[16] = !end_word[16];

    // Send it as rows of LANES words
    index = 0;
    while (index < words) begin
      fwd_item_t item;
      item = '{default: '0};
      item.sof_valid = index == 0;
      item.sof = sof;
      item.frame_seq = seq;
      item.damaged = index / LANES == damaged_row;
      while (item.count < LANES && index < words) begin
        item.data[item.count] = payload[index];
        item.count++;
        index++;
      end
      item.end_valid = index == words && !truncated;
      item.end_word  = end_word;
      push_forward(item);
    end
  endtask

  // A first frame on a VC whose packet is still open
  // Run on an idle link at the end of the test, because the injected frames
  // take sequence numbers that the transmitter never used.
  // Every packet end returned is retired once, at its ACK or at a link reset
  // Check the packets and error ends delivered since a count was taken
  task automatic check_delivered(int delivered_before, int errors_before, int packets,
                                 int error_ends);
    if (delivered - delivered_before != packets || delivered_error - errors_before != error_ends)
    begin
      fail($sformatf("%0d packets delivered with %0d error ends, expected %0d with %0d",
                     delivered - delivered_before, delivered_error - errors_before, packets,
                     error_ends));
    end
  endtask

  task automatic check_ends_retired(string name);
    wait_cycles(4);
    if (held_retired != held_returned - held_cut) begin
      fail($sformatf(
           "%s: %0d packet ends retired, %0d returned and %0d cut at a link reset",
           name,
           held_retired,
           held_returned,
           held_cut
           ));
    end
  endtask

  // Empty the link and hold back ACKs past base + span
  task automatic lost_count_setup(int span, output seq_t base);
    generate_on = 1'b0;
    wait_idle();
    wait_cycles(300);
    wait_idle();
    check_ends_retired("idle link");
    base = seq_t'(highest_new + 1);
    ack_base = base;
    ack_pass_span = span;
  endtask

  // Pulse the link reset and hold the link down for 200 cycles
  task automatic reset_link_down();
    link_reset = 1'b1;
    link_up = 1'b0;
    @(negedge clk);
    link_reset = 1'b0;
    wait_cycles(200);
  endtask

  // Reset the link and check the transmitter's DROP_TX_RESET count
  task automatic lost_count_reset(int expected_drops, string name);
    int drops_before = tx_reset_drops;
    reset_link_down();
    if (tx_reset_drops - drops_before != expected_drops) begin
      fail($sformatf(
           "%s: DROP_TX_RESET from the retry layer %0d, expected %0d",
           name,
           tx_reset_drops - drops_before,
           expected_drops
           ));
    end
    $display("[%0d] %s: %0d packets counted in DROP_TX_RESET", cycle, name, expected_drops);
    ack_pass_span = -1;
    link_up = 1'b1;
    wait_cycles(100);
  endtask

  // Packets lost to a link reset: each counts once when its end has left the
  // transmit buffer and is not acknowledged
  task automatic lost_count_sequence();
    int   limit_bytes = limit_rows * ROW_BYTES;
    int   ends_before;
    int   long_id;
    int   acked;
    int   retries_before;
    seq_t base;

    // Three packets, the first acknowledged, the second only in part
    $display("[%0d] link reset with a packet partly acknowledged", cycle);
    lost_count_setup(2, base);
    ends_before = ends_read;
    make_packet(0, ROW_BYTES);
    wait_cycles(300);
    make_packet(0, 2 * limit_bytes + 5);
    make_packet(0, 7);
    `WAIT_WHILE(highest_new != int'(seq_t'(base + seq_t'(4))), 20000,
                "frames of the partly acknowledged packets not sent")
    wait_cycles(300);
    if (ends_read - ends_before != 3) fail("packet ends not all read");
    $display("[%0d] acknowledged up to %0d of frames %0d to %0d", cycle,
             u_link_tx.u_window.oldest_r, base, base + seq_t'(4));
    lost_count_reset(2, "partly acknowledged packet");

    // Reset in the middle of a packet's second frame, its end still in the buffer
    $display("[%0d] link reset in the middle of a frame", cycle);
    lost_count_setup(0, base);
    ends_before = ends_read;
    make_packet(0, 7);
    make_packet(0, 2 * limit_bytes + 5);
    long_id = next_id - 1;
    `WAIT_WHILE(!(last_read_id == long_id && last_read_row == limit_rows + 1), 20000,
                "second frame of the long packet not read")
    if (ends_read - ends_before != 1) fail("packet ends read before the mid-frame reset");
    lost_count_reset(1, "mid-frame reset");

    // Reset while the end row is on its way through the read pipeline, or just past it
    for (int delay = 0; delay < 5; delay++) begin
      $display("[%0d] link reset %0d cycles after a packet end was read", cycle, delay);
      lost_count_setup(0, base);
      ends_before = ends_read;
      make_packet(0, 7);
      make_packet(0, limit_bytes + 5);
      long_id = next_id - 1;
      `WAIT_WHILE(!(last_read_id == long_id && last_read_last), 20000,
                  "end of the long packet not read")
      wait_cycles(delay);
      if (ends_read - ends_before != 2) fail("packet ends not read");
      lost_count_reset(2, $sformatf("reset %0d cycles after the end was read", delay));
    end

    // Packet ends spread over most of the window, some acknowledged
    for (int span = 0; span < 8; span += 5) begin
      $display("[%0d] link reset with 12 one-frame packets out and up to %0d acknowledged", cycle,
               span);
      lost_count_setup(span, base);
      ack_passed = base;
      for (int packet = 0; packet < 12; packet++) make_packet(packet % VCS, 7);
      `WAIT_WHILE(highest_new != int'(seq_t'(base + seq_t'(11))), 20000,
                  "one-frame packets not all sent")
      wait_cycles(300);
      acked = int'(seq_t'(ack_passed - base));
      $display("[%0d] ACK %0d passed for frames %0d to %0d", cycle, ack_passed, base,
               base + seq_t'(11));
      if (acked > span) fail("ACK passed beyond its span");
      if (held_returned - held_cut - held_retired != 12 - acked) begin
        fail($sformatf("%0d packet ends unacknowledged before the reset, expected %0d",
                       held_returned - held_cut - held_retired, 12 - acked));
      end
      lost_count_reset(12 - acked, $sformatf("12 one-frame packets, %0d acknowledged", acked));
    end

    // A replayed packet whose end frame was acknowledged, then one that was not
    $display("[%0d] link reset after a replayed packet was acknowledged", cycle);
    lost_count_setup(3, base);
    ack_passed = base;
    retries_before = retries;
    fwd_command = FWD_DAMAGE_PAYLOAD;
    make_packet(0, 2 * limit_bytes + 5);
    `WAIT_WHILE(ack_passed != seq_t'(base + seq_t'(3)), 20000, "replayed packet not acknowledged")
    if (retries == retries_before) fail("damaged frame of the packet caused no replay");
    make_packet(0, 7);
    `WAIT_WHILE(highest_new != int'(seq_t'(base + seq_t'(3))), 20000,
                "frame after the replayed packet not sent")
    wait_cycles(300);
    lost_count_reset(1, "replayed packet acknowledged, next one not");
    generate_on = 1'b1;
  endtask

  task automatic first_on_open_packet();
    int vc;
    seq_t seq;
    int cut_id;
    int next_packet_id;
    int next_bytes;
    int drops_before;
    int delivered_before;
    int errors_before;
    int continuations_before;
    expect_t entry;
    int waited;

    vc = VCS - 1;
    seq = seq_t'(highest_new + 1);
    cut_id = next_id;
    next_packet_id = next_id + 1;
    next_id += 2;
    next_bytes = ROW_BYTES + 5;
    drops_before = rx_reset_drops;
    delivered_before = delivered;
    errors_before = delivered_error;
    continuations_before = continuation_drops;
    $display("[%0d] first frame on VC %0d while its packet is open", cycle, vc);

    // Keep the receiver's ACKs of these frames from the transmitter, which never sent them
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);

    // Expect the open packet cut after its first frame, then the new packet whole
    entry = '{default: 0};
    entry.id = cut_id;
    entry.bytes = limit_rows * ROW_BYTES;
    entry.expect_error = 1'b1;
    entry.prefix_rows = limit_rows;
    expected[vc].push_back(entry);
    entry = '{default: 0};
    entry.id = next_packet_id;
    entry.bytes = next_bytes;
    entry.prefix_rows = (next_bytes + ROW_BYTES - 1) / ROW_BYTES;
    expected[vc].push_back(entry);

    // Send a first frame ending EOF, then a first frame ending EOP
    inject_frame(vc, seq, 1'b1, 2'b01, cut_id, 0, limit_rows * ROW_BYTES);
    wait_cycles(fwd_latency + 4 * limit_rows + 40);
    inject_frame(vc, seq + seq_t'(1), 1'b1, 2'b10, next_packet_id, 0, next_bytes);

    // Wait for both packets to be read
    waited = 0;
    while (expected[vc].size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) fail("packets around the cut were not delivered");
    end
    wait_cycles(20);
    if (rx_reset_drops != drops_before + 1) begin
      fail($sformatf("DROP_RX_RESET moved by %0d, expected 1", rx_reset_drops - drops_before));
    end
    if (delivered != delivered_before + 2 || delivered_error != errors_before + 1) begin
      fail("cut packet not ended with an error end beat");
    end
    if (continuation_drops != continuations_before) fail("DROP_CONTINUATION moved");
    $display("[%0d] open packet ended with an error end beat, new packet delivered", cycle);
  endtask

  // A link reset while a packet is open in the receive buffer
  // The receiver must end it with an error end row that closes the packet, so
  // that the next packet on the VC is delivered on its own.
  task automatic link_reset_pulse();
    reset_link_down();
    link_up = 1'b1;
    wait_cycles(50);
  endtask

  task automatic reset_on_open_packet();
    int vc;
    int cut_id;
    int next_packet_id;
    int next_bytes;
    int drops_before;
    int errors_before;
    expect_t entry;

    vc = 0;
    cut_id = next_id;
    next_packet_id = next_id + 1;
    next_id += 2;
    next_bytes = ROW_BYTES + 3;
    $display("[%0d] link reset with a packet open in the receive buffer of VC %0d", cycle, vc);

    // Start from sequence number 0 at both ends
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    link_reset_pulse();

    // Open a packet with a first frame that ends with EOF
    entry = '{default: 0};
    entry.id = cut_id;
    entry.bytes = limit_rows * ROW_BYTES;
    entry.expect_error = 1'b1;
    entry.prefix_rows = limit_rows;
    expected[vc].push_back(entry);
    inject_frame(vc, seq_t'(0), 1'b1, 2'b01, cut_id, 0, limit_rows * ROW_BYTES);
    wait_cycles(fwd_latency + 4 * limit_rows + 40);
    if (!u_link_rx.u_store.buffer_open_r[vc]) fail("injected first frame did not open a packet");

    // Reset: the open packet ends with an error end beat and counts once
    drops_before  = rx_reset_drops;
    errors_before = delivered_error;
    link_reset_pulse();
    `WAIT_WHILE(expected[vc].size() != 0, 5000, "packet open at the link reset not ended")
    if (delivered_error != errors_before + 1)
      fail("packet open at the link reset not ended in error");
    if (rx_reset_drops != drops_before + 1) begin
      fail($sformatf("DROP_RX_RESET moved by %0d, expected 1", rx_reset_drops - drops_before));
    end

    // The next packet on the VC arrives whole and alone
    entry = '{default: 0};
    entry.id = next_packet_id;
    entry.bytes = next_bytes;
    entry.prefix_rows = (next_bytes + ROW_BYTES - 1) / ROW_BYTES;
    expected[vc].push_back(entry);
    inject_frame(vc, seq_t'(0), 1'b1, 2'b10, next_packet_id, 0, next_bytes);
    `WAIT_WHILE(expected[vc].size() != 0, 5000, "packet after the link reset not delivered")
    $display("[%0d] open packet ended with an error end beat, next packet delivered whole", cycle);
  endtask

  // A first frame still arriving when its VC is emptied
  // The buffer empties a VC between the rows it has been given, so a first
  // frame whose rows are still in the receiver is dropped, and its packet
  // counts once in DROP_RX_RESET.
  task automatic first_frame_emptied();
    int vc;
    int cut_id;
    int drops_before;
    int delivered_before;
    int continuations_before;
    int rows_before;

    vc = 0;
    cut_id = next_id;
    next_id++;
    $display("[%0d] VC %0d emptied while a first frame arrives", cycle, vc);

    // Start from sequence number 0 at both ends
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    link_reset_pulse();
    drops_before = rx_reset_drops;
    delivered_before = delivered;
    continuations_before = continuation_drops;
    rows_before = rx_rows_written[vc];

    // Empty the VC as soon as the receiver stores the frame (state 1 is FRAME_STORE)
    inject_frame(vc, seq_t'(0), 1'b1, 2'b10, cut_id, 0, limit_rows * ROW_BYTES);
    `WAIT_WHILE(!(u_link_rx.u_seq.state_r == 2'd1 && u_link_rx.u_store.current_store_r &&
                  int'(u_link_rx.u_store.current_vc_r) == vc), 5000,
                "injected first frame not stored")
    if (rx_rows_written[vc] != rows_before) fail("frame row written before the VC was emptied");
    emptied[vc] = 1'b1;
    @(negedge clk);
    emptied = '0;

    // The frame is dropped and its packet counted
    wait_cycles(fwd_latency + 4 * limit_rows + 40);
    if (rx_reset_drops != drops_before + 1) begin
      fail($sformatf("DROP_RX_RESET moved by %0d, expected 1", rx_reset_drops - drops_before));
    end
    if (delivered != delivered_before) fail("packet of the emptied frame delivered");
    if (rx_committed[vc].size() != 0) fail("rows of the emptied frame committed");
    if (continuation_drops != continuations_before) fail("DROP_CONTINUATION moved");
    $display("[%0d] first frame dropped at the emptying, its packet counted once", cycle);
  endtask

  // Check that the transmitter's window, E and RETRY are as expected
  task automatic check_window_kept(string name, seq_t oldest, seq_t next, seq_t expected_seq,
                                   int retries_before, int replayed_before);
    for (int waited = 0; waited < 100; waited++) begin
      @(negedge clk);
      if (u_link_tx.u_issue.replay_active_r) fail($sformatf("%s started a replay", name));
    end
    if (u_link_tx.u_window.oldest_r != oldest) begin
      fail($sformatf("%s: A is %0d, expected %0d", name, u_link_tx.u_window.oldest_r, oldest));
    end
    if (u_link_tx.u_window.next_r != next) begin
      fail($sformatf("%s: N is %0d, expected %0d", name, u_link_tx.u_window.next_r, next));
    end
    if (u_link_rx.u_seq.expected_r != expected_seq) begin
      fail($sformatf("%s: E is %0d, expected %0d", name, u_link_rx.u_seq.expected_r, expected_seq));
    end
    if (retries != retries_before) fail($sformatf("%s counted in RETRY", name));
    if (frames_replayed != replayed_before) fail($sformatf("%s replayed a frame", name));
    $display("[%0d] %s: A %0d, N %0d, E %0d, no replay", cycle, name, oldest, next, expected_seq);
  endtask

  // NACKs that lie outside the window with frames outstanding
  // The receiver's ACKs are held back, so that six frames stay unacknowledged
  // after the receiver has accepted them.
  task automatic ignored_nacks();
    seq_t base;
    seq_t expected_seq;
    int   retries_before;
    int   replayed_before;
    bit   generating;

    // Send six one-frame packets and hold back their ACKs
    $display("[%0d] NACKs outside the window with six frames outstanding", cycle);
    generating  = generate_on;
    generate_on = 1'b0;
    wait_idle();
    wait_cycles(300);
    wait_idle();
    base = seq_t'(highest_new + 1);
    ack_base = base;
    ack_pass_span = 0;
    for (int packet = 0; packet < 6; packet++) make_packet(packet % VCS, 7);
    `WAIT_WHILE(u_link_rx.u_seq.expected_r != seq_t'(base + seq_t'(6)), 2000,
                "six frames not accepted")
    wait_cycles(100);
    expected_seq = seq_t'(base + seq_t'(6));
    retries_before = retries;
    replayed_before = frames_replayed;
    check_window_kept("held ACKs", base, expected_seq, expected_seq, retries_before,
                      replayed_before);

    // Send a NACK with a new recovery number and the number E + 30
    early_nack_seq = seq_t'(expected_seq + seq_t'(30));
    early_nack_recovery = nack_recovery_seen + recovery_t'(1);
    early_nack = 1'b1;
    $display("[%0d] NACK %0d, recovery %0d", cycle, early_nack_seq, early_nack_recovery);
    check_window_kept("NACK E + 30", base, expected_seq, expected_seq, retries_before,
                      replayed_before);

    // Send ACK(A + 2) and NACK(A + 1) with a new recovery number in one row
    early_ack_seq = seq_t'(base + seq_t'(2));
    early_nack_seq = seq_t'(base + seq_t'(1));
    early_nack_recovery = nack_recovery_seen + recovery_t'(1);
    early_ack = 1'b1;
    early_nack = 1'b1;
    $display("[%0d] ACK %0d and NACK %0d, recovery %0d, in one row", cycle, early_ack_seq,
             early_nack_seq, early_nack_recovery);
    check_window_kept("NACK A + 1 after ACK A + 2", seq_t'(base + seq_t'(2)), expected_seq,
                      expected_seq, retries_before, replayed_before);

    // Deliver the receiver's last ACK and go back to normal traffic
    early_ack_seq = expected_seq;
    early_ack = 1'b1;
    ack_pass_span = -1;
    wait_idle();
    generate_on = generating;
  endtask

  // A NACK that names the frame still being read from the transmit buffer, early in that frame
  // The replay must start (RETRY) before the frame's last row has been read, because it sends
  // the rows already kept and then goes on from the transmit buffer.
  task automatic cut_frame_replay();
    int tries;
    int cut_row;
    int rows_read;
    int rows_at_start;
    int frame_rows;
    int delivered_before;
    int retries_before;
    seq_t cut_seq;
    longint unsigned nack_cycle;
    bit sof_seen;

    // Cut the frame at rows 1 to 4, three rows before the NACK takes effect, leaving four rows
    // or more unread
    for (int trial = 0; trial < 4; trial++) begin
      cut_row = 1 + trial;
      if (cut_row + 7 > limit_rows) break;
      $display("[%0d] NACK naming the frame in progress at row %0d of %0d", cycle, cut_row,
               limit_rows);
      generate_on = 1'b0;
      wait_idle();
      wait_cycles(300);
      wait_idle();
      delivered_before = delivered;
      retries_before = retries;
      make_packet(0, 4 * FRAME_WORDS);

      // Wait for the first frame of the packet, read up to the cut row
      tries = 0;
      forever begin
        @(negedge clk);
        tries++;
        if (tries > 20000) fail("no frame found for the NACK");
        if (u_link_tx.u_issue.new_busy_r && u_link_tx.u_issue.new_row_r == 6'(cut_row) &&
            !u_link_tx.u_issue.replay_active_r && !u_link_rx.u_seq.recovering_r &&
            u_link_rx.u_seq.expected_r == seq_t'(u_link_tx.u_window.next_r +
                                               seq_t'(u_link_tx.u_issue.pending_r) - seq_t'(1)) &&
            u_link_tx.u_window.oldest_r == u_link_rx.u_seq.expected_r) begin
          break;
        end
      end
      frame_rows = int'(u_link_tx.u_issue.new_limit_r);
      rows_read = cut_row;
      cut_seq = u_link_rx.u_seq.expected_r;
      early_nack_seq = cut_seq;
      early_nack_recovery = nack_recovery_seen + recovery_t'(1);
      early_nack = 1'b1;
      nack_cycle = cycle;

      // Count the rows read until the replay starts, then wait for its SOF
      rows_at_start = -1;
      sof_seen = 1'b0;
      tries = 0;
      while (!sof_seen) begin
        if (rows_at_start < 0 && retries != retries_before) rows_at_start = rows_read;
        if (txb_rd_en) rows_read++;
        if (rows_at_start >= 0 && grp_valid && grp_ready && grp_control[0] &&
            grp_words[0][7:0] == CODE_SOF && grp_words[0][21:16] == cut_seq) begin
          sof_seen = 1'b1;
        end
        @(negedge clk);
        if (++tries > 2000) fail("replayed SOF not seen");
      end
      $display("[%0d] replay started with %0d of %0d rows read, SOF taken %0d cycles after the NACK",
               cycle, rows_at_start, frame_rows, cycle - nack_cycle);
      if (rows_at_start >= frame_rows) begin
        fail($sformatf("replay of frame %0d waited for all %0d of its rows", cut_seq,
                       frame_rows));
      end

      // Deliver the packet after exactly one replay
      wait_cycles(600);
      wait_quiet(5000);
      if (retries != retries_before + 1) fail("the NACK did not start exactly one replay");
      `WAIT_WHILE(delivered == delivered_before, 20000, "packet not delivered after the replay")
    end
    generate_on = 1'b1;
  endtask

  // The buffer side of a VC with no frame in progress and no operation this cycle
  function automatic bit buffer_idle(int vc);
    return rx_pending[vc].size() == 0 && !(wr_valid && int'(wr_vc) == vc) &&
        !((commit || rewind) && int'(frame_vc) == vc);
  endfunction

  // Empty a VC from a given cycle on, at the first cycle in which its buffer side is idle, as
  // the buffer does, and give the rows it held then
  task automatic empty_when_idle(int vc, longint unsigned from, output int held);
    while (cycle < from || !buffer_idle(vc)) @(negedge clk);
    held = rx_committed[vc].size();
    emptied[vc] = 1'b1;
    @(negedge clk);
    emptied = '0;
    guard[vc] = 1'b1;
  endtask

  // Check what a VC emptied by a sweep case counted and freed
  task automatic check_emptied_case(string name, int vc, int rx_reset_before,
                                    int continuation_before, int freed_before, int rx_reset_count,
                                    int continuation_count, int rows_freed);
    wait_cycles(fwd_latency + 80);
    guard[vc] = 1'b0;
    if (rx_reset_drops - rx_reset_before != rx_reset_count) begin
      fail($sformatf("%s: DROP_RX_RESET moved by %0d, expected %0d", name,
                     rx_reset_drops - rx_reset_before, rx_reset_count));
    end
    if (continuation_drops - continuation_before != continuation_count) begin
      fail($sformatf("%s: DROP_CONTINUATION moved by %0d, expected %0d", name,
                     continuation_drops - continuation_before, continuation_count));
    end
    if (freed[vc] - freed_before != rows_freed) begin
      fail($sformatf("%s: %0d rows freed, expected %0d", name, freed[vc] - freed_before,
                     rows_freed));
    end
    read_percent[vc] = 60;
  endtask

  // The end frame of a packet around the emptying of its VC
  // The packet's first frame is stored, then the VC is emptied at a cycle swept across the
  // arrival of the end frame. An end frame whose commit has reached the buffer is emptied with
  // the packet. A later one, still in the receiver or in its operation queue, is not stored,
  // its rows are freed and it counts in DROP_CONTINUATION.
  task automatic end_frame_emptied();
    int vc;
    int id;
    int first_bytes;
    int end_bytes;
    longint unsigned end_due;
    int held;
    int rx_reset_before;
    int continuation_before;
    int freed_before;
    int dropped;
    int emptied_whole;

    vc = VCS - 1;
    first_bytes = limit_rows * ROW_BYTES;
    dropped = 0;
    emptied_whole = 0;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    for (int rows = 1; rows <= 2; rows++) begin
      for (int offset = -4; offset <= 6; offset++) begin
        id = next_id;
        next_id++;
        end_bytes = (rows - 1) * ROW_BYTES + random_range(1, ROW_BYTES);
        link_reset_pulse();
        read_percent[vc] = 0;
        rx_reset_before = rx_reset_drops;
        continuation_before = continuation_drops;
        freed_before = freed[vc];

        // Store the first frame, then send the end frame
        inject_frame(vc, seq_t'(0), 1'b1, 2'b01, id, 0, first_bytes);
        `WAIT_WHILE(rx_committed[vc].size() != limit_rows, 5000, "first frame not stored")
        inject_frame(vc, seq_t'(1), 1'b0, 2'b10, id, first_bytes, end_bytes);
        end_due = fwd_queue[fwd_queue.size()-1].due;

        // Empty the VC around the cycle in which the END row reaches the receiver
        empty_when_idle(vc, longint'(end_due) + longint'(offset), held);
        if (held > limit_rows) emptied_whole++;
        else dropped++;
        if (verbose) begin
          $display("[%0d] VC %0d emptied %0d cycles from the END row, %0d rows held", cycle, vc,
                   offset, held);
        end
        check_emptied_case($sformatf("end frame of %0d rows, emptied %0d cycles from its END",
                                     rows, offset), vc, rx_reset_before, continuation_before,
                           freed_before, 0, (held > limit_rows) ? 0 : 1, limit_rows + rows + 1);
      end
    end
    $display("[%0d] end frame around the emptying: %0d emptied with its packet, %0d dropped and counted",
             cycle, emptied_whole, dropped);
  endtask

  // An error end queued behind another VC's operation when its VC is emptied
  // A first frame on a VC whose packet is open cuts a frame of another VC, so the rewind of
  // that frame and the error end enter the queue together, and the VC is emptied while the
  // rewind leaves. The error end must not reach the buffer, and it counts nothing, because
  // the emptying counts its packet. The first frame is lost with the emptying and counts once.
  task automatic error_end_emptied();
    int vc;
    int other;
    int first_bytes;
    int held;
    int rx_reset_before;
    int continuation_before;
    int freed_before;

    if (VCS < 2) begin
      $display("[%0d] error end queued behind another VC's operation: not run, it needs two VCs",
               cycle);
      return;
    end
    vc = 0;
    other = VCS - 1;
    first_bytes = limit_rows * ROW_BYTES;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    for (int rows = 1; rows <= 2; rows++) begin
      $display("[%0d] VC %0d emptied with an error end queued, first frame of %0d rows", cycle, vc,
               rows);
      link_reset_pulse();
      read_percent[vc] = 0;
      rx_reset_before = rx_reset_drops;
      continuation_before = continuation_drops;
      freed_before = freed[vc];

      // Open a packet, start a frame of another VC, and cut it with a first frame
      inject_frame(vc, seq_t'(0), 1'b1, 2'b01, next_id, 0, first_bytes);
      `WAIT_WHILE(rx_committed[vc].size() != limit_rows, 5000, "first frame not stored")
      inject_frame(other, seq_t'(1), 1'b1, 2'b10, next_id + 1, 0, 3 * ROW_BYTES, 1'b1);
      inject_frame(vc, seq_t'(1), 1'b1, 2'b10, next_id + 2, 0, rows * ROW_BYTES);
      next_id += 3;
      `WAIT_WHILE(!(u_link_rx.start && u_link_rx.u_store.first_open), 5000,
                  "first frame on the open packet not started")

      // Empty the VC in the next cycle, with the error end behind the rewind
      empty_when_idle(vc, cycle + 1, held);
      if (held != limit_rows) fail("error end reached the buffer before the emptying");
      check_emptied_case($sformatf("error end queued at the emptying, first frame of %0d rows",
                                   rows), vc, rx_reset_before, continuation_before, freed_before,
                         1, 0, limit_rows + rows + 2);
    end
  endtask

  // The error end of a link reset around the emptying of its VC
  // A packet is open at a link reset, and its VC is emptied at a cycle swept from the reset to
  // the commit of the error end row. An error end that has reached the buffer counts its
  // packet. One still in the receiver must not reach the buffer afterwards and counts nothing.
  task automatic reset_end_emptied();
    int vc;
    int first_bytes;
    int held;
    int landed;
    int rx_reset_before;
    int continuation_before;
    longint unsigned base;

    vc = 0;
    first_bytes = limit_rows * ROW_BYTES;
    landed = 0;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    for (int offset = 0; offset <= VCS + 3; offset++) begin
      link_reset_pulse();
      read_percent[vc] = 0;
      inject_frame(vc, seq_t'(0), 1'b1, 2'b01, next_id, 0, first_bytes);
      next_id++;
      `WAIT_WHILE(rx_committed[vc].size() != limit_rows, 5000, "first frame not stored")
      wait_cycles(4);
      rx_reset_before = rx_reset_drops;
      continuation_before = continuation_drops;

      // Reset the link and empty the VC a swept number of cycles later
      base = cycle;
      link_reset = 1'b1;
      link_up = 1'b0;
      fork
        begin
          @(negedge clk);
          link_reset = 1'b0;
        end
        empty_when_idle(vc, base + longint'(offset), held);
      join
      if (held > limit_rows) landed++;
      if (verbose) $display("[%0d] VC %0d emptied %0d cycles after the link reset", cycle, vc, offset);

      // The rows held at the reset and the error end row are freed by the emptying
      check_emptied_case($sformatf("error end of a link reset, emptied %0d cycles after it",
                                   offset), vc, rx_reset_before, continuation_before,
                         -limit_rows - 1, (held > limit_rows) ? 1 : 0, 0, limit_rows + 1);
      if (freed[vc] != 0) begin
        fail("credit count not back to the region less one after the emptying");
      end
      wait_cycles(150);
      link_up = 1'b1;
      wait_cycles(50);
    end
    $display("[%0d] error end of a link reset around the emptying: %0d of %0d landed first",
             cycle, landed, VCS + 4);
  endtask

  // A first frame that needs a second error end row before a row is read
  // Each error end row takes the row that the packet it ends paid for, so the frame is taken at
  // once. The far end then fills its credit with both error end rows unread, and the region
  // never overfills.
  task automatic second_error_end_taken();
    int vc;
    int first_bytes;
    int ids[3];
    int rx_reset_before;
    int nacks_before;
    int charged;
    int fill_rows;
    seq_t seq;
    expect_t entry;

    vc = 0;
    first_bytes = limit_rows * ROW_BYTES;
    for (int i = 0; i < 3; i++) ids[i] = next_id + i;
    next_id += 3;
    $display("[%0d] first frame needing a second error end row on VC %0d", cycle, vc);
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    nack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    link_reset_pulse();
    read_percent[vc] = 0;
    rx_reset_before = rx_reset_drops;
    nacks_before = nacks_sent;

    // Two packets cut by first frames, then a whole one
    entry = '{default: 0};
    entry.id = ids[0];
    entry.bytes = first_bytes;
    entry.expect_error = 1'b1;
    entry.prefix_rows = limit_rows;
    expected[vc].push_back(entry);
    entry.id = ids[1];
    entry.bytes = ROW_BYTES;
    entry.prefix_rows = 1;
    expected[vc].push_back(entry);
    entry = '{default: 0};
    entry.id = ids[2];
    entry.bytes = ROW_BYTES - 1;
    entry.prefix_rows = 1;
    expected[vc].push_back(entry);

    // Both first frames that find the packet open are taken with nothing read
    inject_frame(vc, seq_t'(0), 1'b1, 2'b01, ids[0], 0, first_bytes);
    inject_frame(vc, seq_t'(1), 1'b1, 2'b01, ids[1], 0, ROW_BYTES);
    `WAIT_WHILE(rx_committed[vc].size() != limit_rows + 2, 5000, "first two frames not stored")
    wait_cycles(4);
    inject_frame(vc, seq_t'(2), 1'b1, 2'b10, ids[2], 0, ROW_BYTES - 1);
    `WAIT_WHILE(u_link_rx.u_seq.expected_r != seq_t'(3), 5000,
                "frame needing a second error end row not taken")
    wait_cycles(10);
    if (rx_committed[vc].size() != limit_rows + 4) begin
      fail($sformatf("%0d rows held after two error ends, expected %0d", rx_committed[vc].size(),
                     limit_rows + 4));
    end
    if (nacks_sent != nacks_before) fail("frame needing a second error end row refused");

    // Fill the credit that the limit gives with one-frame packets, both error end rows unread
    charged = limit_rows + 5;
    seq = seq_t'(3);
    do begin
      while (model_limit[vc] - charged >= 2) begin
        fill_rows = model_limit[vc] - charged - 1;
        if (fill_rows > limit_rows) fill_rows = limit_rows;
        entry = '{default: 0};
        entry.id = next_id;
        entry.bytes = fill_rows * ROW_BYTES;
        entry.prefix_rows = fill_rows;
        expected[vc].push_back(entry);
        inject_frame(vc, seq, 1'b1, 2'b10, next_id, 0, fill_rows * ROW_BYTES);
        next_id++;
        seq++;
        charged += fill_rows + 1;
      end
      `WAIT_WHILE(u_link_rx.u_seq.expected_r != seq, 20000, "filling frames not taken")
      wait_cycles(10);
    end while (model_limit[vc] - charged >= 2);
    if (rx_committed[vc].size() < REGION_ROWS - 2) begin
      fail($sformatf("credit filled to %0d rows of %0d", rx_committed[vc].size(), REGION_ROWS));
    end
    $display("[%0d] VC %0d holds %0d rows of %0d with two error end rows unread", cycle, vc,
             rx_committed[vc].size(), REGION_ROWS);

    // Everything comes out in order
    read_percent[vc] = 100;
    `WAIT_WHILE(expected[vc].size() != 0, 20000, "packets around the error ends not delivered")
    read_percent[vc] = 60;
    if (rx_reset_drops - rx_reset_before != 2) begin
      fail($sformatf("DROP_RX_RESET moved by %0d, expected 2", rx_reset_drops - rx_reset_before));
    end
    if (nacks_sent != nacks_before) fail("NACK sent while the credit was filled");
    $display("[%0d] second error end taken with nothing read, region never overfilled", cycle);
  endtask

  // A first frame into an open packet, dropped after some of its rows were written
  // The open packet is ended when the frame's SOF is taken, so it stays ended when the frame is
  // dropped, and the frame sent again starts a packet of its own. Every VC is run twice, with a
  // bad CRC-16 and with a damaged payload row, from a link reset each time.
  task automatic first_frame_dropped();
    int new_rows;
    int open_id;
    int new_id;
    int open_bytes;
    int new_bytes;
    int rx_reset_before;
    int continuation_before;
    int crc16_before;
    int nacks_before;
    int delivered_before;
    int errors_before;
    int freed_before;
    int cases;
    bit bad_crc;
    string name;
    recovery_t recovery_before;
    expect_t entry;

    new_rows = 4;
    open_bytes = limit_rows * ROW_BYTES;
    cases = 0;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    nack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    for (int vc = 0; vc < VCS; vc++) begin
      for (int damage = 0; damage < 2; damage++) begin
        bad_crc = damage == 0;
        if (bad_crc) name = $sformatf("first frame on VC %0d dropped by a bad CRC-16", vc);
        else name = $sformatf("first frame on VC %0d dropped by a damaged row", vc);
        $display("[%0d] %s while its packet is open", cycle, name);
        link_reset_pulse();
        read_percent[vc] = 0;
        open_id = next_id;
        new_id = next_id + 1;
        next_id += 2;
        new_bytes = (new_rows - 1) * ROW_BYTES + random_range(1, ROW_BYTES);
        rx_reset_before = rx_reset_drops;
        continuation_before = continuation_drops;
        crc16_before = crc16_errors;
        nacks_before = nacks_sent;
        delivered_before = delivered;
        errors_before = delivered_error;
        freed_before = freed[vc];
        recovery_before = u_link_rx.u_seq.recovery_r;

        // Expect the open packet ended after its rows, then the new packet whole
        entry = '{default: 0};
        entry.id = open_id;
        entry.bytes = open_bytes;
        entry.expect_error = 1'b1;
        entry.prefix_rows = limit_rows;
        entry.error_bytes = open_bytes;
        expected[vc].push_back(entry);
        entry = '{default: 0};
        entry.id = new_id;
        entry.bytes = new_bytes;
        entry.prefix_rows = new_rows;
        expected[vc].push_back(entry);

        // Open a packet with a first frame that ends with EOF
        inject_frame(vc, seq_t'(0), 1'b1, 2'b01, open_id, 0, open_bytes);
        `WAIT_WHILE(rx_committed[vc].size() != limit_rows, 5000, "first frame not stored")

        // Send a first frame numbered E that is dropped at its END or at its third row
        inject_frame(vc, seq_t'(1), 1'b1, 2'b10, new_id, 0, new_bytes, 1'b0, bad_crc,
                     bad_crc ? -1 : 2);
        `WAIT_WHILE(nacks_sent == nacks_before, 5000, $sformatf("%s: no NACK", name))
        if (nack_seq_sent != seq_t'(1) || nack_recovery_sent != recovery_t'(recovery_before + 1))
        begin
          fail($sformatf("%s: NACK %0d with recovery %0d, expected NACK 1 with recovery %0d", name,
                         nack_seq_sent, nack_recovery_sent, recovery_t'(recovery_before + 1)));
        end

        // The error end row is committed and the dropped frame's rows rewound
        wait_cycles(20);
        if (rx_pending[vc].size() != 0 || rx_committed[vc].size() != limit_rows + 1 ||
            !rx_committed[vc][limit_rows].last || !rx_committed[vc][limit_rows].error ||
            rx_committed[vc][limit_rows].bytes != 0) begin
          fail($sformatf("%s: %0d rows committed and %0d pending, expected %0d with an error end",
                         name, rx_committed[vc].size(), rx_pending[vc].size(), limit_rows + 1));
        end

        // Send the frame again, good, as the replay would
        inject_frame(vc, seq_t'(1), 1'b1, 2'b10, new_id, 0, new_bytes);
        `WAIT_WHILE(u_link_rx.u_seq.expected_r != seq_t'(2), 5000,
                    $sformatf("%s: frame sent again not taken", name))
        read_percent[vc] = 100;
        `WAIT_WHILE(expected[vc].size() != 0, 5000,
                    $sformatf("%s: packets around the dropped frame not delivered", name))
        wait_cycles(20);
        read_percent[vc] = 60;

        // One packet ended in error and counted, one whole, one recovery
        check_delivered(delivered_before, errors_before, 2, 1);
        if (rx_reset_drops - rx_reset_before != 1) begin
          fail($sformatf("%s: DROP_RX_RESET moved by %0d, expected 1", name,
                         rx_reset_drops - rx_reset_before));
        end
        if (crc16_errors - crc16_before != int'(bad_crc)) begin
          fail($sformatf("%s: CRC16_ERR moved by %0d, expected %0d", name,
                         crc16_errors - crc16_before, bad_crc));
        end
        if (continuation_drops != continuation_before) begin
          fail($sformatf("%s: DROP_CONTINUATION moved", name));
        end
        if (recovery_t'(u_link_rx.u_seq.recovery_r - recovery_before) != recovery_t'(1) ||
            u_link_rx.u_seq.recovering_r) begin
          fail($sformatf("%s: recovery number moved by %0d, recovering %0d, expected 1 and 0",
                         name, recovery_t'(u_link_rx.u_seq.recovery_r - recovery_before),
                         u_link_rx.u_seq.recovering_r));
        end
        if (freed[vc] - freed_before != limit_rows + new_rows + 2) begin
          fail($sformatf("%s: %0d rows freed, expected %0d", name, freed[vc] - freed_before,
                         limit_rows + new_rows + 2));
        end
        cases++;
      end
    end
    $display("[%0d] %0d first frames dropped into open packets, each packet ended once", cycle,
             cases);
  endtask

  // First frames into an open packet on a stalled VC, then whole packets on another VC
  // Nothing is read from VC a after the port's output queue of four beats has taken its rows.
  // Two first frames ending EOF and a short first frame ending EOP arrive on VC a, each within
  // the credit advertised, so the second and the third each end the open packet with an error
  // end beat. Six one-frame packets on VC b must be delivered while VC a stays stalled. VC a's
  // credit is then filled with a packet left open, and after a link reset six more packets on
  // VC b must be delivered too. VC a's packets come out as the packet-state rules give them
  // once its port is read.
  task automatic stalled_port_first_frames();
    int vc_a;
    int vc_b;
    int ids[3];
    int bytes[3];
    int charged[VCS];
    int read_before;
    int rx_reset_before;
    int continuation_before;
    int nacks_before;
    int errors_before;
    int delivered_before;
    int fill_frames;
    bit generating;
    seq_t seq;
    expect_t entry;

    if (VCS < 2) begin
      $display("[%0d] stalled port with first frames: not run, it needs two VCs", cycle);
      return;
    end
    vc_a = 0;
    vc_b = 1;
    $display("[%0d] first frames into open packets on stalled VC %0d, then packets on VC %0d",
             cycle, vc_a, vc_b);
    generating  = generate_on;
    generate_on = 1'b0;
    wait_idle();
    wait_cycles(300);
    wait_idle();

    // Start from sequence number 0, and keep the receiver's ACKs from the transmitter
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    link_reset_pulse();
    for (int v = 0; v < VCS; v++) charged[v] = 0;
    rx_reset_before = rx_reset_drops;
    continuation_before = continuation_drops;
    nacks_before = nacks_sent;
    errors_before = delivered_error;
    delivered_before = delivered;

    // Two packets cut by first frames, then a short whole one
    bytes[0] = limit_rows * ROW_BYTES;
    bytes[1] = limit_rows * ROW_BYTES;
    bytes[2] = random_range(1, 16);
    for (int i = 0; i < 3; i++) begin
      ids[i] = next_id + i;
      entry = '{default: 0};
      entry.id = ids[i];
      entry.bytes = bytes[i];
      entry.expect_error = i < 2;
      entry.prefix_rows = (bytes[i] + ROW_BYTES - 1) / ROW_BYTES;
      expected[vc_a].push_back(entry);
    end
    next_id += 3;

    // Open a packet, and let the port's output queue take four rows of it
    read_percent[vc_a] = 0;
    seq = seq_t'(0);
    send_within_credit(vc_a, seq, 1'b1, 2'b01, ids[0], 0, bytes[0], charged);
    `WAIT_WHILE(rx_committed[vc_a].size() != limit_rows, 5000, "first frame not stored")
    read_before = rx_rows_read[vc_a];
    read_percent[vc_a] = 100;
    `WAIT_WHILE(rx_rows_read[vc_a] < read_before + 4, 100, "output queue rows not taken")
    read_percent[vc_a] = 0;
    wait_cycles(300);

    // End it with a second first frame, then end that one with a short first frame
    send_within_credit(vc_a, seq, 1'b1, 2'b01, ids[1], 0, bytes[1], charged);
    send_within_credit(vc_a, seq, 1'b1, 2'b10, ids[2], 0, bytes[2], charged);

    // Six whole packets on the other VC, delivered while VC a stalls
    for (int i = 0; i < 6; i++) begin
      entry = '{default: 0};
      entry.id = next_id;
      entry.bytes = random_range(1, 2 * ROW_BYTES);
      entry.prefix_rows = (entry.bytes + ROW_BYTES - 1) / ROW_BYTES;
      expected[vc_b].push_back(entry);
      send_within_credit(vc_b, seq, 1'b1, 2'b10, next_id, 0, entry.bytes, charged);
      next_id++;
    end
    `WAIT_WHILE(expected[vc_b].size() != 0, 3000,
                "packets of VC b not delivered while VC a's port stalls")
    wait_cycles(20);
    if (u_link_rx.u_seq.expected_r != seq) begin
      fail($sformatf("E is %0d after the frames, expected %0d", u_link_rx.u_seq.expected_r, seq));
    end
    if (nacks_sent != nacks_before) begin
      fail($sformatf("%0d NACKs sent for frames within the credit", nacks_sent - nacks_before));
    end
    if (rx_reset_drops - rx_reset_before != 2) begin
      fail($sformatf("DROP_RX_RESET moved by %0d during the stall, expected 2",
                     rx_reset_drops - rx_reset_before));
    end
    $display("[%0d] six packets of VC %0d delivered, VC %0d holds %0d rows unread", cycle, vc_b,
             vc_a, rx_committed[vc_a].size());

    // Fill the credit of VC a with a packet left open, then reset the link
    entry = '{default: 0};
    entry.id = next_id;
    entry.expect_error = 1'b1;
    fill_frames = 0;
    while (int'(credit_t'(credit_limit[vc_a] - credit_t'(charged[vc_a]))) >= limit_rows + 1) begin
      send_within_credit(vc_a, seq, fill_frames == 0, 2'b01, next_id,
                         fill_frames * limit_rows * ROW_BYTES, limit_rows * ROW_BYTES, charged);
      fill_frames++;
    end
    entry.bytes = fill_frames * limit_rows * ROW_BYTES;
    entry.prefix_rows = fill_frames * limit_rows;
    expected[vc_a].push_back(entry);
    next_id++;
    `WAIT_WHILE(u_link_rx.u_seq.expected_r != seq, 5000, "frames filling VC a not taken")
    wait_cycles(10);
    $display("[%0d] VC %0d holds %0d rows of %0d with a packet open", cycle, vc_a,
             rx_committed[vc_a].size(), REGION_ROWS);
    link_reset_pulse();
    if (u_link_rx.u_store.reset_pending_r != '0) fail("error end of the link reset not written");

    // Six more packets on VC b after the reset, delivered while VC a stalls
    seq = seq_t'(0);
    for (int v = 0; v < VCS; v++) charged[v] = 0;
    for (int i = 0; i < 6; i++) begin
      entry = '{default: 0};
      entry.id = next_id;
      entry.bytes = random_range(1, 2 * ROW_BYTES);
      entry.prefix_rows = (entry.bytes + ROW_BYTES - 1) / ROW_BYTES;
      expected[vc_b].push_back(entry);
      send_within_credit(vc_b, seq, 1'b1, 2'b10, next_id, 0, entry.bytes, charged);
      next_id++;
    end
    `WAIT_WHILE(expected[vc_b].size() != 0, 3000,
                "packets of VC b not delivered after the link reset while VC a's port stalls")
    wait_cycles(20);
    if (nacks_sent != nacks_before) begin
      fail($sformatf("%0d NACKs sent for frames within the credit", nacks_sent - nacks_before));
    end

    // Release VC a: three packets end with an error end beat, the short one is whole
    read_percent[vc_a] = 100;
    `WAIT_WHILE(expected[vc_a].size() != 0, 5000, "packets of VC a not delivered after release")
    read_percent[vc_a] = 60;
    wait_cycles(20);
    check_delivered(delivered_before, errors_before, 16, 3);
    if (rx_reset_drops - rx_reset_before != 3) begin
      fail($sformatf("DROP_RX_RESET moved by %0d, expected 3", rx_reset_drops - rx_reset_before));
    end
    if (continuation_drops != continuation_before) fail("DROP_CONTINUATION moved");
    generate_on = generating;
    $display("[%0d] stalled port held up no other VC, its packets ended as the rules give", cycle);
  endtask

  // Send a frame of one VC within the credit the receiver advertises
  // A frame with the first bit is charged one row more than it takes, for the error end row
  // that its packet may need.
  task automatic send_within_credit(int vc, inout seq_t seq, input bit first,
                                    input logic [1:0] kind, input int id, input int first_byte,
                                    input int bytes, inout int charged[VCS]);
    int rows;
    rows = (bytes + ROW_BYTES - 1) / ROW_BYTES + int'(first);
    if (int'(credit_t'(credit_limit[vc] - credit_t'(charged[vc]))) < rows) begin
      fail($sformatf("frame of %0d rows on VC %0d past the credit limit %0d, %0d rows charged",
                     rows, vc, credit_limit[vc], charged[vc]));
    end
    charged[vc] += rows;
    inject_frame(vc, seq, first, kind, id, first_byte, bytes);
    seq++;
  endtask

  // Wait for the RETRY pulse of a replay, sampled at negedges, and give its cycle
  task automatic wait_retry(int limit, string message, output longint unsigned at);
    int waited = 0;
    while (!retry) begin
      @(negedge clk);
      if (++waited > limit) fail(message);
    end
    at = cycle;
  endtask

  // Check the cycle of an ACK timeout's replay against the count of the rule
  task automatic check_timeout_cycle(string name, seq_t oldest, longint unsigned start,
                                     longint unsigned retry_at, int delay, int retries_before);
    longint unsigned expected_at;
    expected_at = start + longint'(ACK_TIMEOUT) + longint'(delay);
    if (u_link_tx.u_window.oldest_r != oldest) begin
      fail($sformatf("%s: A moved to %0d before the timeout", name, u_link_tx.u_window.oldest_r));
    end
    if (retries != retries_before) fail($sformatf("%s: another replay came first", name));
    $display("[%0d] %s: count from cycle %0d, RETRY in cycle %0d, expected %0d", cycle, name,
             start, retry_at, expected_at);
    if (retry_at != expected_at) begin
      fail($sformatf("%s: ACK timeout replayed in cycle %0d, %0d cycles from the rule's", name,
                     retry_at, longint'(retry_at) - longint'(expected_at)));
    end
  endtask

  // ACK timeout at its exact cycle, from an empty window and after an ACK
  // The delay from the cause of a replay to its RETRY pulse is not specified, so it is taken
  // from the replay of an automatic switch, which replays from A without cutting a frame as the
  // timeout does. The count is zero in the first cycle in which the window holds its new N or
  // A, and the timeout acts in the cycle in which the count reaches ACK_TIMEOUT, as a switch
  // acts in the cycle of its pulse. The link is otherwise idle, so no frame boundary is waited
  // for.
  task automatic ack_timeout_cycle();
    bit generating;
    int ready_percent;
    int delay;
    int retries_before;
    longint unsigned cause;
    longint unsigned retry_at;
    seq_t base;

    generating = generate_on;
    ready_percent = grp_ready_percent;
    generate_on = 1'b0;
    grp_ready_percent = 100;
    wait_idle();
    wait_cycles(300);
    wait_idle();

    // Measure the delay on a switch with one frame outstanding and every ACK held
    base = u_link_tx.u_window.next_r;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    make_packet(0, 7);
    `WAIT_WHILE(u_link_tx.u_window.next_r == base, 2000, "frame before the switch not numbered")
    wait_cycles(200);
    auto_switched = 1'b1;
    cause = cycle;
    @(negedge clk);
    auto_switched = 1'b0;
    wait_retry(200, "automatic switch started no replay", retry_at);
    delay = int'(retry_at - cause);
    $display("[%0d] ACK timeout cycle: switch in cycle %0d, RETRY %0d cycles later", cycle, cause,
             delay);
    ack_blackout_until = cycle;
    wait_idle();

    // Fill the window from empty, every ACK held
    base = u_link_tx.u_window.next_r;
    retries_before = retries;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    make_packet(0, 7);
    `WAIT_WHILE(u_link_tx.u_window.next_r == base, 2000, "frame of the empty window not numbered")
    cause = cycle;
    wait_retry(ACK_TIMEOUT + 200, "window filled from empty not replayed", retry_at);
    check_timeout_cycle("window filled from empty", base, cause, retry_at, delay, retries_before);
    ack_blackout_until = cycle;
    wait_idle();

    // Move A by one ACK with a second frame outstanding
    base = u_link_tx.u_window.next_r;
    ack_blackout_until = cycle + 64'(CYCLE_LIMIT);
    make_packet(0, 7);
    make_packet(0, 7);
    `WAIT_WHILE(u_link_tx.u_window.next_r != seq_t'(base + seq_t'(2)), 2000,
                "two frames not numbered")
    wait_cycles(200);
    retries_before = retries;
    early_ack_seq = seq_t'(base + seq_t'(1));
    early_ack = 1'b1;
    `WAIT_WHILE(u_link_tx.u_window.oldest_r == base, 10, "ACK did not move A")
    cause = cycle;
    wait_retry(ACK_TIMEOUT + 200, "window moved by an ACK not replayed", retry_at);
    check_timeout_cycle("window moved by an ACK", seq_t'(base + seq_t'(1)), cause, retry_at, delay,
                        retries_before);
    ack_blackout_until = cycle;
    wait_idle();
    grp_ready_percent = ready_percent;
    generate_on = generating;
  endtask

  // Any packet still expected at a receive port
  function automatic bit packets_expected();
    for (int v = 0; v < VCS; v++) begin
      if (expected[v].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An uncorrectable retry buffer row of a frame cut by a NACK
  // A NACK names the first frame of a three-frame packet while that frame is read from the
  // transmit buffer. A row of it already in the retry buffer is broken before the replay reads
  // it, and the replay goes on with the rest of the frame from the transmit buffer. The frame
  // must end with EEP and a good CRC-16 at its full length, the row must count once as an
  // uncorrectable read, the packet must end in error with its two later frames dropped as
  // continuations, and the next packet must arrive whole. In the second trial nothing is
  // acknowledged, and a link reset must count both packets once in DROP_TX_RESET.
  task automatic cut_frame_rtb_fail();
    int cut_row;
    int broken;
    int packet_id;
    int limit_bytes;
    int tries;
    int delivered_before;
    int errors_before;
    int continuations_before;
    int rx_reset_before;
    int fails_before;
    int retries_before;
    int crc16_before;
    int nacks_before;
    bit generating;
    bit hold;
    seq_t base;

    // Cut the frame early enough that the replay catches up with its rows
    limit_bytes = limit_rows * ROW_BYTES;
    cut_row = (limit_rows >= 12) ? 4 : 2;
    if (limit_rows < 8) fail($sformatf("frame limit of %0d rows too short to cut", limit_rows));
    generating = generate_on;
    for (int trial = 0; trial < 2; trial++) begin
      broken = (trial == 0) ? 0 : cut_row - 1;
      hold = trial == 1;
      if (hold) begin
        $display("[%0d] retry buffer row %0d broken in a frame cut at row %0d, ACKs held", cycle,
                 broken, cut_row);
      end else begin
        $display("[%0d] retry buffer row %0d broken in a frame cut at row %0d, ACKs passed", cycle,
                 broken, cut_row);
      end
      generate_on = 1'b0;
      `WAIT_WHILE(packets_expected(), 20000, "packets still on their way before the cut")
      if (hold) begin
        lost_count_setup(0, base);
      end else begin
        wait_idle();
        wait_cycles(300);
        wait_idle();
        base = u_link_tx.u_window.next_r;
      end
      delivered_before = delivered;
      errors_before = delivered_error;
      continuations_before = continuation_drops;
      rx_reset_before = rx_reset_drops;
      fails_before = edac_fails;
      retries_before = retries;
      crc16_before = crc16_errors;
      nacks_before = nacks_sent;
      watch_seq = int'(base);
      watch_ends = 0;
      watch_slot = int'(base) % 16;
      watch_rows_written = 0;
      watch_rows_read = 0;

      // Expect the packet to end in error after the cut frame, intact up to the broken row
      make_packet(0, 2 * limit_bytes + 5);
      packet_id = next_id - 1;
      foreach (expected[0][i]) begin
        if (expected[0][i].id == packet_id) begin
          expected[0][i].expect_error = 1'b1;
          expected[0][i].prefix_rows  = broken;
          expected[0][i].error_bytes  = limit_bytes;
        end
      end
      make_packet(0, 7);

      // Wait for the first frame read up to the cut row
      tries = 0;
      forever begin
        @(negedge clk);
        if (++tries > 20000) fail("first frame of the packet not read to the cut row");
        if (u_link_tx.u_issue.new_busy_r && u_link_tx.u_issue.new_row_r == 6'(cut_row) &&
            !u_link_tx.u_issue.replay_active_r && u_link_tx.u_window.oldest_r == base &&
            u_link_rx.u_seq.expected_r == base) begin
          break;
        end
      end

      // Cut the frame, then break the row in the first cycle after it is written
      // The replay reads a row of the open frame only after its write, so the row is still
      // unread here.
      early_nack_seq = base;
      early_nack_recovery = nack_recovery_seen + recovery_t'(1);
      early_nack = 1'b1;
      `WAIT_WHILE(watch_rows_written <= broken, 20, "row to break not written to the retry buffer")
      if (watch_rows_read > broken) fail("row to break read before it could be broken");
      break_retry_row(watch_slot, broken);

      // Both packets arrive, the first in error
      `WAIT_WHILE(expected[0].size() != 0, 5000, "packets around the cut frame not delivered")
      wait_cycles(20);
      if (retries - retries_before != 1) begin
        fail($sformatf("%0d replays for one NACK", retries - retries_before));
      end
      if (watch_ends != 1) begin
        fail($sformatf("frame %0d ended %0d times, expected once by its replay", base,
                       watch_ends));
      end
      if (watch_kind != 2'b11) begin
        fail($sformatf("cut frame with an uncorrectable row ended with kind %b", watch_kind));
      end
      if (!watch_sof[14]) fail("replay of the packet's first frame without the first bit");
      if (watch_rows_read <= broken || watch_rows_read >= limit_rows) begin
        fail($sformatf("replay read %0d retry buffer rows of the cut frame, expected %0d to %0d",
                       watch_rows_read, broken + 1, limit_rows - 1));
      end
      if (watch_words != limit_rows * LANES) begin
        fail($sformatf("cut frame replayed with %0d words, expected %0d", watch_words,
                       limit_rows * LANES));
      end
      if (edac_fails - fails_before != 1) begin
        fail($sformatf("%0d uncorrectable retry buffer reads, expected 1",
                       edac_fails - fails_before));
      end
      if (crc16_errors != crc16_before || nacks_sent != nacks_before) begin
        fail("far end refused the EEP frame");
      end
      check_delivered(delivered_before, errors_before, 2, 1);
      if (continuation_drops - continuations_before != 2) begin
        fail($sformatf("DROP_CONTINUATION moved by %0d, expected 2",
                       continuation_drops - continuations_before));
      end
      if (rx_reset_drops != rx_reset_before) fail("DROP_RX_RESET moved");
      $display("[%0d] frame %0d: %0d rows replayed from the retry buffer, then the transmit buffer",
               cycle, base, watch_rows_read);
      $display("[%0d] frame %0d ended EEP at %0d words, packet %0d in error, 2 frames dropped",
               cycle, base, watch_words, packet_id);

      // Count the packets at a link reset, or retire their ends at the ACKs
      if (hold) begin
        lost_count_reset(2, "cut frame with an uncorrectable row, nothing acknowledged");
        if (rx_reset_drops != rx_reset_before) fail("DROP_RX_RESET moved at the link reset");
      end else begin
        wait_idle();
        check_ends_retired("cut frame with an uncorrectable row");
      end
      watch_seq  = -1;
      watch_slot = -1;
    end
    generate_on = generating;
  endtask

  // Wait until a VC's receive rows are all freed and its limit has reached the transmitter, then
  // check that its whole credit is free
  task automatic check_credit_full(int vc, string name);
    int available;
    `WAIT_WHILE(rx_pending[vc].size() != 0 || rx_committed[vc].size() != 0 ||
                u_link_tx.u_credit.limit_r[vc] != credit_t'(model_limit[vc]),
                4 * FCT_REFRESH + 400,
                $sformatf("%s: VC %0d limit did not reach the transmitter", name, vc))
    wait_cycles(2);
    available = int'(credit_t'(u_link_tx.u_credit.limit_r[vc] -
                               u_link_tx.u_credit.charged_r[vc]));
    if (available != REGION_ROWS - 1) begin
      fail($sformatf("%s: VC %0d has %0d rows of credit with everything freed, expected %0d",
                     name, vc, available, REGION_ROWS - 1));
    end
  endtask

  // A transmit buffer frame discarded at its first row
  // A row near the end of a frame fails, and the next frame of the same VC is taken in the cycle
  // after that frame's last row, before the failure comes back. The buffer cancels that frame's
  // first read and the transmitter drops it unsent, so its whole reservation must come back and
  // it must be reported as ended. In the first trial the next frame continues the failing
  // packet, whose rest is discarded. In the second a two-row packet fails at its last row and
  // the next packet is taken behind it, then sent whole once the buffer reads it again. Each
  // trial must see exactly one such discard at the buffer and at the return stage.
  task automatic first_row_discard();
    int vc;
    int failing_id;
    int fail_row;
    int error_bytes;
    int packets;
    int eep_words;
    int charge_expected;
    int words_expected;
    int takes_expected;
    int frames_new_expected;
    int delivered_before;
    int errors_before;
    int continuations_before;
    int rx_reset_before;
    int rtb_fails_before;
    int retries_before;
    int crc8_before;
    int crc16_before;
    int nacks_before;
    int frames_new_before;
    int fail_reads_before;
    int taken_before;
    int reported_before;
    int words_reported_before;
    int refunded_before;
    int whole_before;
    int charged_before;
    int words_sent_before;
    int cancelled_before;
    int discarded_before;
    int ready_percent;
    int reserved;
    int charged;
    bit generating;
    seq_t base;

    // Skip where the credit covers only one reservation, so no frame can follow at once
    if (REGION_ROWS - 1 < 2 * (limit_rows + 1)) begin
      $display("[%0d] first-row discard not reachable: %0d rows of credit, %0d a reservation",
               cycle, REGION_ROWS - 1, limit_rows + 1);
      return;
    end
    generating = generate_on;
    ready_percent = grp_ready_percent;
    for (int trial = 0; trial < 2; trial++) begin
      vc = (trial == 0) ? VCS - 1 : 0;
      generate_on = 1'b0;
      `WAIT_WHILE(packets_expected(), 20000, "packets still on their way before the discard")
      wait_idle();
      wait_cycles(300);
      wait_idle();
      check_credit_full(vc, "before the first-row discard");
      base = u_link_tx.u_window.next_r;
      delivered_before = delivered;
      errors_before = delivered_error;
      continuations_before = continuation_drops;
      rx_reset_before = rx_reset_drops;
      rtb_fails_before = edac_fails;
      retries_before = retries;
      crc8_before = crc8_errors;
      crc16_before = crc16_errors;
      nacks_before = nacks_sent;
      frames_new_before = frames_new;
      fail_reads_before = txb_fail_reads;
      taken_before = frames_taken[vc];
      reported_before = frames_reported[vc];
      words_reported_before = words_reported[vc];
      refunded_before = rows_refunded[vc];
      whole_before = whole_refunds[vc];
      charged_before = rows_charged[vc];
      words_sent_before = words_sent[vc];
      cancelled_before = first_reads_cancelled[vc];
      discarded_before = first_rows_discarded[vc];
      watch_seq = int'(base);
      watch_ends = 0;

      // Queue the packets at once on an idle link with the group port always ready
      grp_ready_percent = 100;
      if (trial == 0) begin
        fail_row = limit_rows - 1;
        error_bytes = limit_rows * ROW_BYTES;
        make_packet(vc, 2 * limit_rows * ROW_BYTES + 5);
        failing_id = next_id - 1;
        make_packet(vc, 7);
        packets = 2;
        eep_words = limit_rows * LANES;
        // The EEP frame with the first bit, then the next packet of 7 bytes
        charge_expected = (limit_rows + 1) + ((7 + ROW_BYTES - 1) / ROW_BYTES + 1);
        words_expected = eep_words + 2;
        // The failing frame, the discarded one and the next packet
        takes_expected = 3;
        frames_new_expected = 2;
      end else begin
        fail_row = 1;
        error_bytes = 2 * ROW_BYTES;
        make_packet(vc, 2 * ROW_BYTES);
        failing_id = next_id - 1;
        make_packet(vc, 7);
        make_packet(vc, ROW_BYTES + 1);
        packets = 3;
        eep_words = 2 * LANES;
        charge_expected = (2 + 1) + ((7 + ROW_BYTES - 1) / ROW_BYTES + 1) + (2 + 1);
        words_expected = eep_words + 2 + LANES + 1;
        // The discarded frame is taken again once the buffer reads its first row
        takes_expected = 4;
        frames_new_expected = 3;
      end
      foreach (txb_queue[vc][i]) begin
        if (txb_queue[vc][i].id == failing_id && txb_queue[vc][i].row == fail_row) begin
          txb_queue[vc][i].fail = 1'b1;
        end
      end
      foreach (expected[vc][i]) begin
        if (expected[vc][i].id == failing_id) begin
          expected[vc][i].expect_error = 1'b1;
          expected[vc][i].prefix_rows  = fail_row;
          expected[vc][i].error_bytes  = error_bytes;
        end
      end
      $display("[%0d] transmit buffer row %0d of packet %0d on VC %0d made uncorrectable", cycle,
               fail_row, failing_id, vc);

      // Every packet arrives, the failing one in error
      `WAIT_WHILE(expected[vc].size() != 0, 5000,
                  "packets around the first-row discard not delivered")
      wait_idle();
      wait_cycles(20);

      // The frame behind the failing row must have been dropped at its first row
      if (first_reads_cancelled[vc] - cancelled_before != 1) begin
        fail($sformatf("%0d first-row reads cancelled by the buffer, expected 1",
                       first_reads_cancelled[vc] - cancelled_before));
      end
      if (first_rows_discarded[vc] - discarded_before != 1) begin
        fail($sformatf("%0d frames dropped at their first row by the return stage, expected 1",
                       first_rows_discarded[vc] - discarded_before));
      end

      // The failing frame ends EEP after its failing row, and nothing else is refused
      if (watch_ends != 1 || watch_kind != 2'b11 || watch_words != eep_words ||
          !watch_sof[14]) begin
        fail($sformatf(
             "frame %0d ended %0d times, kind %b, %0d words, first bit %0d, expected EEP %0d",
             base, watch_ends, watch_kind, watch_words, watch_sof[14], eep_words));
      end
      if (frames_new - frames_new_before != frames_new_expected) begin
        fail($sformatf("%0d new frames sent, expected %0d", frames_new - frames_new_before,
                       frames_new_expected));
      end
      check_delivered(delivered_before, errors_before, packets, 1);
      if (txb_fail_reads - fail_reads_before != 1) begin
        fail($sformatf("%0d uncorrectable transmit buffer reads, expected 1",
                       txb_fail_reads - fail_reads_before));
      end
      if (edac_fails != rtb_fails_before) fail("uncorrectable retry buffer read");
      if (continuation_drops != continuations_before) fail("DROP_CONTINUATION moved");
      if (rx_reset_drops != rx_reset_before) fail("DROP_RX_RESET moved");
      if (crc8_errors != crc8_before || crc16_errors != crc16_before ||
          nacks_sent != nacks_before) begin
        fail("far end refused a frame around the discard");
      end
      if (retries != retries_before) fail("replay around the first-row discard");

      // Only the rows sent are charged
      reserved = (frames_taken[vc] - taken_before) * (limit_rows + 1);
      charged = rows_charged[vc] - charged_before;
      if (charged != charge_expected) begin
        fail($sformatf("frames sent on VC %0d take %0d rows of credit, expected %0d", vc, charged,
                       charge_expected));
      end
      if (reserved - (rows_refunded[vc] - refunded_before) != charge_expected) begin
        fail($sformatf("VC %0d reserved %0d rows and got %0d back, expected to keep %0d", vc,
                       reserved, rows_refunded[vc] - refunded_before, charge_expected));
      end
      if (whole_refunds[vc] - whole_before != 1) begin
        fail($sformatf("%0d whole reservations given back, expected 1",
                       whole_refunds[vc] - whole_before));
      end

      // Every frame taken is reported as ended once, with the words it sent
      if (frames_taken[vc] - taken_before != takes_expected) begin
        fail($sformatf("%0d frames taken on VC %0d, expected %0d",
                       frames_taken[vc] - taken_before, vc, takes_expected));
      end
      if (frames_reported[vc] - reported_before != takes_expected) begin
        fail($sformatf("%0d of %0d frames taken on VC %0d reported as ended",
                       frames_reported[vc] - reported_before, takes_expected, vc));
      end
      if (words_reported[vc] - words_reported_before != words_expected ||
          words_sent[vc] - words_sent_before != words_expected) begin
        fail($sformatf("%0d words reported and %0d sent on VC %0d, expected %0d",
                       words_reported[vc] - words_reported_before,
                       words_sent[vc] - words_sent_before, vc, words_expected));
      end

      // The credit comes back whole once everything is freed
      check_credit_full(vc, "after the first-row discard");
      check_ends_retired("first-row discard");
      $display("[%0d] frame behind packet %0d dropped at its first row, %0d rows charged",
               cycle, failing_id, charged);
      watch_seq = -1;
    end
    grp_ready_percent = ready_percent;
    generate_on = generating;
  endtask

  initial begin
    int baseline;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    // The lane set's frame limit, in rows
    if ($value$plusargs("frame_limit=%d", limit_rows)) begin
      frame_limit_rows = 6'(limit_rows);
    end
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    for (int v = 0; v < VCS; v++) begin
      freed[v] = 0;
      model_limit[v] = REGION_ROWS - 1;
      model_open[v] = 1'b0;
      guard[v] = 1'b0;
      fct_last[v] = -1;
      read_percent[v] = 60;
    end
    $display(
        "retry layer test: LANES=%0d VCS=%0d FRAME_ROWS=%0d limit %0d rows, region %0d rows, seed %0d",
        LANES, VCS, FRAME_ROWS, limit_rows, REGION_ROWS, seed);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    link_up = 1'b1;

    $display("[%0d] clean traffic", cycle);
    wait_cycles(3000);
    if (delivered == 0) fail("no packet delivered on a clean link");
    if (retries != 0) fail("replay on a clean link");

    // Run the stalled port case alone when asked
    if ($test$plusargs("stalled_port")) begin
      stalled_port_first_frames();
      $display("TEST PASSED");
      $finish;
    end

    // Run the replay of a cut frame alone when asked
    if ($test$plusargs("cut_replay")) begin
      cut_frame_replay();
      $display("frames new %0d, replayed %0d, replays %0d", frames_new, frames_replayed, retries);
      $display("TEST PASSED");
      $finish;
    end

    // Run the ignored NACKs alone when asked
    if ($test$plusargs("ignored_nacks")) begin
      ignored_nacks();
      $display("frames new %0d, replayed %0d, replays %0d", frames_new, frames_replayed, retries);
      $display("TEST PASSED");
      $finish;
    end

    // Single faults on the forward channel
    forward_fault(FWD_DAMAGE_PAYLOAD, "damaged payload row");
    forward_fault(FWD_CORRUPT_PAYLOAD, "silent payload corruption (CRC-16)");
    baseline = crc16_errors;
    forward_fault(FWD_CORRUPT_PAYLOAD, "silent payload corruption again");
    if (crc16_errors == baseline) fail("CRC16_ERR not counted");
    baseline = crc8_errors;
    forward_fault(FWD_BAD_SOF, "SOF with a bad CRC-8");
    if (crc8_errors == baseline) fail("CRC8_ERR not counted");
    forward_fault(FWD_DAMAGE_END, "damaged END row");
    forward_fault(FWD_DROP_SOF, "lost SOF row");
    forward_fault(FWD_DROP_END, "lost END row");

    // Faults on the reverse channel
    $display("[%0d] reverse fault: lost ACKs", cycle);
    drop_ack = 6;
    wait_cycles(600);
    $display("[%0d] reverse fault: lost FCTs", cycle);
    drop_fct = 2 * VCS;
    wait_cycles(1200);
    $display("[%0d] reverse fault: lost NACK, repaired by its repeat", cycle);
    begin
      automatic int retries_at_start = retries;
      drop_nack   = 1;
      fwd_command = FWD_DAMAGE_PAYLOAD;
      wait_cycles(600);
      wait_quiet(3000);
      if (drop_nack != 0) fail("no NACK was dropped");
      if (retries == retries_at_start) fail("repeated NACK not acted on");
    end

    recovery_sequence();

    // Recovery timeout: the replays are lost too
    $display("[%0d] forward blackout after damage: RECOVERY_TIMEOUT", cycle);
    measure_enable = 1'b0;
    begin
      automatic recovery_t start = u_link_rx.u_seq.recovery_r;
      fwd_command = FWD_DAMAGE_PAYLOAD;
      while (fwd_command != FWD_NONE) @(negedge clk);
      fwd_blackout_until = cycle + 2 * RECOVERY_TIMEOUT + 100;
      wait_cycles(2 * RECOVERY_TIMEOUT + 400);
      wait_quiet(5000);
      if (recovery_t'(u_link_rx.u_seq.recovery_r - start) < recovery_t'(2)) begin
        fail("RECOVERY_TIMEOUT started no new recovery");
      end
    end

    // ACK timeout with the window full
    $display("[%0d] every ACK lost: window fills, ACK timeout", cycle);
    begin
      automatic int retries_at_start = retries;
      ack_blackout_until = cycle + 64'(ACK_TIMEOUT + 300);
      wait_cycles(ACK_TIMEOUT + 700);
      wait_quiet(5000);
      if (retries == retries_at_start) fail("ACK timeout caused no replay");
      if (!window_full_seen) fail("window never reached 16 frames");
    end
    ack_timeout_cycle();

    // Uncorrectable errors in the transmit and retry buffers
    $display("[%0d] transmit buffer uncorrectable rows", cycle);
    for (int v = 0; v < VCS; v++) begin
      @(negedge clk);
      inject_txb_fail(v);
    end
    wait_cycles(2000);
    rtb_fault();
    cut_frame_rtb_fail();
    first_row_discard();

    // Replay hold and an automatic lane switch
    $display("[%0d] replay held, then automatic switch", cycle);
    replay_hold = 1'b1;
    fwd_command = FWD_DAMAGE_PAYLOAD;
    wait_cycles(300);
    replay_hold = 1'b0;
    wait_quiet(3000);
    auto_switched = 1'b1;
    @(negedge clk);
    auto_switched = 1'b0;
    wait_cycles(300);
    wait_quiet(3000);

    measure_enable = 1'b1;

    // A NACK for the frame still being read from the transmit buffer
    $display("[%0d] NACK naming the frame still being read", cycle);
    begin
      automatic int tries = 0;
      automatic int retries_at_start = retries;
      generate_on = 1'b0;
      wait_idle();
      wait_cycles(300);
      wait_idle();
      make_packet(0, 4 * FRAME_WORDS);
      if (verbose) $display("[%0d] idle, long packet %0d queued", cycle, next_id - 1);
      forever begin
        @(negedge clk);
        tries++;
        if (tries > 20000) fail("no frame found for the early NACK");
        if (u_link_tx.u_issue.new_busy_r && u_link_tx.u_issue.new_row_r == 6'd5 && !u_link_tx.u_issue.replay_active_r &&
            !u_link_rx.u_seq.recovering_r && u_link_tx.u_issue.pending_r == '0 &&
            u_link_rx.u_seq.expected_r == seq_t'(u_link_tx.u_window.next_r - seq_t'(1)) &&
            u_link_tx.u_window.oldest_r == u_link_rx.u_seq.expected_r &&
            u_link_tx.u_issue.new_limit_r > 6'd6) begin
          break;
        end
      end
      early_nack_seq = u_link_rx.u_seq.expected_r;
      early_nack_recovery = u_link_rx.u_seq.recovery_r + recovery_t'(8);
      early_nack = 1'b1;
      generate_on = 1'b1;
      wait_cycles(600);
      wait_quiet(5000);
      if (retries == retries_at_start) fail("early NACK caused no replay");
    end

    // User stalls
    $display("[%0d] receive user stalls until credit runs out", cycle);
    for (int v = 0; v < VCS; v++) read_percent[v] = 0;
    wait_cycles(1500);
    for (int v = 0; v < VCS; v++) read_percent[v] = 60;
    wait_cycles(500);

    // Random faults, which may overlap, so recovery times are not measured
    $display("[%0d] random faults", cycle);
    measure_enable = 1'b0;
    for (int event_index = 0; event_index < 20; event_index++) begin
      automatic int choice = random_range(0, 9);
      wait_cycles(random_range(100, 600));
      unique case (choice)
        0: fwd_command = FWD_DAMAGE_PAYLOAD;
        1: fwd_command = FWD_CORRUPT_PAYLOAD;
        2: fwd_command = FWD_BAD_SOF;
        3: fwd_command = FWD_DAMAGE_END;
        4: fwd_command = FWD_DROP_SOF;
        5: fwd_command = FWD_DROP_END;
        6: drop_ack = random_range(1, 4);
        7: drop_nack = 1;
        8: drop_fct = random_range(1, 4);
        default: begin
          @(negedge clk);
          inject_txb_fail(random_range(0, VCS - 1));
        end
      endcase
      grp_ready_percent = random_range(50, 100);
    end
    fwd_command = FWD_NONE;
    wait_cycles(1000);
    wait_quiet(5000);

    lost_count_sequence();

    // Link reset in mid-traffic
    $display("[%0d] link reset in mid-traffic", cycle);
    if (generated > PACKETS - 300) generated = PACKETS - 300;
    reset_link_down();
    link_up = 1'b1;
    begin
      automatic int delivered_at_reset = delivered;
      wait_cycles(3000);
      if (delivered == delivered_at_reset) fail("no traffic after the link reset");
    end

    // Drain
    $display("[%0d] draining", cycle);
    generate_on = 1'b0;
    grp_ready_percent = 90;
    begin
      automatic int waited = 0;
      automatic bit busy = 1'b1;
      while (busy) begin
        @(negedge clk);
        waited++;
        if (waited > 60000) fail("traffic did not drain");
        busy = bc_queue.size() != 0 || bc_expected.size() != 0 ||
            u_link_tx.u_window.next_r != u_link_tx.u_window.oldest_r;
        for (int v = 0; v < VCS; v++) begin
          if (txb_queue[v].size() != 0 || expected[v].size() != 0) busy = 1'b1;
        end
      end
    end
    wait_cycles(200);
    check_ends_retired("drained link");
    $display("packet ends: %0d returned, %0d retired at their ACK or a reset, %0d cut",
             held_returned, held_retired, held_cut);

    ignored_nacks();

    first_on_open_packet();
    reset_on_open_packet();
    first_frame_emptied();
    end_frame_emptied();
    error_end_emptied();
    reset_end_emptied();
    second_error_end_taken();
    first_frame_dropped();

    $display("packets delivered %0d (%0d with an error end), broadcasts %0d", delivered,
             delivered_error, bc_delivered);
    $display("frames new %0d, replayed %0d, replays %0d, NACKs %0d, ACKs %0d, FCTs %0d",
             frames_new, frames_replayed, retries, nacks_sent, acks_sent, fcts_sent);
    $display("CRC8_ERR %0d, CRC16_ERR %0d, continuation drops %0d, error ends by reset %0d",
             crc8_errors, crc16_errors, continuation_drops, rx_reset_drops);
    $display(
        "control words checked %0d (%0d after a frame row), LSET requests checked %0d, peak region use %0d of %0d rows",
        controls_checked, carried_controls, lsets_checked, max_occupancy, REGION_ROWS);
    if (recovery_count != 0) begin
      $display("recovery time: %0d measured, mean %0d, max %0d cycles", recovery_count,
               int'(recovery_sum / longint'(recovery_count)), recovery_max);
    end
    if (recovery_count == 0) fail("no recovery time measured");
    if (controls_checked == 0) fail("no control word checked");
    if (carried_controls == 0) fail("no ACK or FCT carried after a frame row");
    if (rtb_fails_seen == 0) fail("uncorrectable retry buffer row not seen");
    $display("TEST PASSED");
    $finish;
  end

endmodule
