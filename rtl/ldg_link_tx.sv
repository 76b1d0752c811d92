// Retry layer transmitter

module ldg_link_tx
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,
    input logic i_link_up,
    input logic i_lset_up,
    input logic i_replay_hold,
    input logic i_auto_switched,
    input logic [5:0] i_frame_limit_rows,
    input logic i_take_hold,
    output logic o_tx_queued,
    input logic [11:0] i_ack_timeout,

    // Word groups to the multi-lane layer
    output logic                          o_grp_valid,
    input  logic                          i_grp_ready,
    output logic  [$clog2(LANES + 3)-1:0] o_grp_count,
    output word_t [            LANES+1:0] o_grp_words,
    output logic  [            LANES+1:0] o_grp_control,
    output logic  [                  1:0] o_grp_mode,

    // Control requests from the receive side
    input  logic            i_ack_request,
    input  seq_t            i_ack_seq,
    output logic            o_ack_taken,
    input  logic            i_nack_request,
    input  seq_t            i_nack_seq,
    input  recovery_t       i_nack_recovery,
    output logic            o_nack_taken,
    input  logic            i_fct_request,
    input  vc_t             i_fct_vc,
    input  credit_t         i_fct_limit,
    output logic            o_fct_taken,
    input  logic            i_lset_valid,
    input  word_t     [2:0] i_lset_words,
    output logic            o_lset_ready,

    // Received link control
    input  ack_t            i_rx_ack,
    input  nack_t           i_rx_nack,
    input  fct_t  [VCS-1:0] i_rx_fct,
    output logic  [VCS-1:0] o_credit_ok,

    // Scheduler
    input  logic [VCS-1:0] i_vc_ready,
    input  logic           i_pick_valid,
    input  logic           i_pick_bcast,
    input  vc_t            i_pick_vc,
    output logic           o_pick_take,
    output logic           o_sent_valid,
    output logic           o_sent_bcast,
    output vc_t            o_sent_vc,
    output logic [    6:0] o_sent_words,

    // Transmit VC buffer read port
    output logic                                                   o_txb_rd_en,
    output vc_t                                                    o_txb_rd_vc,
    input  logic                                                   i_txb_rd_last_ahead,
    input  logic                                                   i_txb_rd_valid,
    input  word_t [                LANES-1:0]                      i_txb_rd_data,
    input  logic                                                   i_txb_rd_last,
    input  logic  [$clog2(LANES * 4 + 1)-1:0]                      i_txb_rd_bytes,
    input  logic                                                   i_txb_rd_user_error,
    input  logic                                                   i_txb_rd_fail,
    input  logic                                                   i_txb_rd_held_end,
    output logic  [                  VCS-1:0][DROP_COUNT_BITS-1:0] o_txb_ends_acked,

    // Broadcast messages
    input  logic                          i_bc_msg_valid,
    input  logic [BCAST_CHANNEL_BITS-1:0] i_bc_msg_channel,
    input  logic [   BCAST_DATA_BITS-1:0] i_bc_msg_data,
    output logic                          o_bc_msg_take,

    // Retry buffer
    output logic                  o_rtb_wr_en,
    output logic  [SLOT_BITS-1:0] o_rtb_wr_slot,
    output logic  [          5:0] o_rtb_wr_row,
    output word_t [    LANES-1:0] o_rtb_wr_data,
    output logic                  o_rtb_rd_en,
    output logic  [SLOT_BITS-1:0] o_rtb_rd_slot,
    output logic  [          5:0] o_rtb_rd_row,
    input  logic                  i_rtb_rd_valid,
    input  word_t [    LANES-1:0] i_rtb_rd_data,
    input  logic                  i_rtb_rd_fail,

    output logic                       o_retry,
    output logic [DROP_COUNT_BITS-1:0] o_drop_tx_reset
);

  localparam int WORD_COUNT_BITS = $clog2(LANES + 1);
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);
  localparam int FIFO_DEPTH = 8;
  localparam int LEVEL_BITS = $clog2(FIFO_DEPTH + 3);
  localparam int BCAST_ROWS = (BCAST_FRAME_WORDS + LANES - 1) / LANES;
  localparam int BCAST_LAST_WORDS = BCAST_FRAME_WORDS - (BCAST_ROWS - 1) * LANES;
  localparam int HOLD_CYCLES = 4;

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
    logic [WORD_COUNT_BITS-1:0] last_words;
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
    logic [WORD_COUNT_BITS-1:0] last_words;
    end_kind_e end_kind;
    logic [1:0] last_bytes_m1;
  } slot_info_t;

  // Read one VC's bit of a per-VC vector
  function automatic logic vc_bit(logic [VCS-1:0] bits, vc_t vc);
    logic value;
    value = 1'b0;
    for (int index = 0; index < VCS; index++) begin
      if (vc == vc_t'(index)) begin
        value = bits[index];
      end
    end
    return value;
  endfunction

  // Window
  seq_t oldest;
  seq_t next;
  logic trigger;
  logic soft_trigger;
  logic soft_pending_r;
  logic soft_start;
  logic pick_credit;
  logic number;

  // Issue stage
  issue_t issue;
  issue_t p1_r;
  issue_t p2_r;
  logic [LEVEL_BITS-1:0] level;
  logic [2:0] in_flight;
  logic room;
  logic new_in_flight;
  logic background_open;
  logic window_open;
  logic take;
  logic pick_held;
  logic replay_active_r;
  logic replay_busy_r;
  seq_t replay_seq_r;
  seq_t replay_seq;
  logic [5:0] replay_row_r;
  logic [5:0] replay_row;
  slot_info_t replay_info;
  logic replay_start_ok;
  logic replay_issue;
  logic replay_done;
  logic new_busy_r;
  source_e new_source_r;
  vc_t new_vc_r;
  logic [5:0] new_row_r;
  logic [5:0] new_limit_r;
  logic new_issue;
  logic new_abort;
  logic background;
  logic [2:0] pending_r;
  logic [VCS-1:0] epoch_r;
  logic [2:0] hold_r;
  vc_t hold_vc_r;
  bc_msg_t bc_msg;
  bc_msg_t bc_msg_r;
  bc_msg_t p1_msg_r;
  bc_msg_t p2_msg_r;
  logic port_busy;

  // Return stage
  word_t [LANES-1:0] p2_data;
  logic [WORD_COUNT_BITS-1:0] p2_words;
  logic [1:0] p2_last_bytes_m1;
  logic p2_fail;
  // The replay fields of the last two stages are used at the return stage only
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t [LANES-1:0] s3_data_r;
  logic [WORD_COUNT_BITS-1:0] s3_words_r;
  logic [1:0] s3_last_bytes_m1_r;
  logic s3_fail_r;
  logic s3_user_error_r;
  logic s3_discard;
  logic s3_keep;
  logic s3_new;
  logic s3_frame_end;
  logic s3_first_of_packet;
  logic s3_bcast;
  vc_t s3_sof_vc;
  seq_t s3_seq;
  end_kind_e s3_end_kind;
  word_t s3_sof;
  logic [6:0] s3_frame_words;
  logic fail_event;
  seq_t current_seq_r;
  logic [6:0] frame_words_r;
  logic replay_fail_r;
  logic [VCS-1:0] mid_packet_r;
  logic [VCS-1:0] fail_active_r;
  logic [VCS-1:0] fail_epoch_r;
  slot_info_t slot_info_r[RETRY_SLOTS];
  logic refund_valid;
  logic [5:0] refund_rows;
  logic sent_valid_r;
  logic sent_bcast_r;
  vc_t sent_vc_r;
  logic [6:0] sent_words_r;

  // Packets lost to a link reset
  logic [RETRY_SLOTS-1:0] packet_end_r;
  logic [RETRY_SLOTS-1:0] window_mask;
  logic [3:0] flight_end;
  logic [DROP_COUNT_BITS-1:0] drop_count;
  logic [DROP_COUNT_BITS-1:0] drop_count_r;

  // Packet ends of the transmit buffer, retired as their frames are acknowledged
  logic [RETRY_SLOTS-1:0] held_end_r;
  logic s3_held_end_r;
  seq_t acked_from_r;
  logic [RETRY_SLOTS-1:0] retire_mask;
  logic [VCS-1:0][DROP_COUNT_BITS-1:0] ends_acked;
  logic [VCS-1:0][DROP_COUNT_BITS-1:0] ends_acked_r;

  ldg_link_tx_window u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_link_up(i_link_up),
      .i_auto_switched(i_auto_switched),
      .i_ack_timeout(i_ack_timeout),
      .i_rx_ack(i_rx_ack),
      .i_rx_nack(i_rx_nack),
      .i_number(number),
      .i_replay_busy(replay_active_r || soft_pending_r),
      .o_oldest(oldest),
      .o_next(next),
      .o_trigger(trigger),
      .o_soft_trigger(soft_trigger),
      .o_retry(o_retry)
  );

  ldg_link_tx_credit #(
      .VCS(VCS)
  ) u_credit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_frame_limit_rows(i_frame_limit_rows),
      .i_rx_fct(i_rx_fct),
      .i_reserve_valid(take && !i_pick_bcast),
      .i_reserve_vc(i_pick_vc),
      .i_reserve_rows(i_frame_limit_rows),
      .i_refund_valid(refund_valid),
      .i_refund_vc(s3_r.vc),
      .i_refund_rows(refund_rows),
      .o_credit_ok(o_credit_ok)
  );

  // Room downstream for every row in flight
  assign in_flight = 3'(p1_r.valid) + 3'(p2_r.valid) + 3'(s3_r.valid);
  assign room = (LEVEL_BITS + 1)'(level) + (LEVEL_BITS + 1)'(in_flight) <
      (LEVEL_BITS + 1)'(FIFO_DEPTH);

  // Rows of new frames still on their way into the retry buffer
  assign new_in_flight = (p1_r.valid && p1_r.source != SOURCE_RTB) ||
      (p2_r.valid && p2_r.source != SOURCE_RTB) || (s3_r.valid && s3_r.source != SOURCE_RTB);
  assign background_open = new_busy_r || new_in_flight;

  // The retry buffer port is taken by a write from the return stage
  assign port_busy = s3_r.valid && s3_r.source != SOURCE_RTB;

  // At most RETRY_SLOTS frames numbered or about to be
  assign window_open = (7'(seq_t'(next - oldest)) + 7'(pending_r)) < 7'(RETRY_SLOTS);

  // Skip frames acknowledged since the replay started
  assign replay_seq = (replay_busy_r ||
      (seq_t'(replay_seq_r - oldest) <= seq_t'(next - oldest))) ? replay_seq_r : oldest;

  // Frame header of the slot being replayed
  assign replay_info = slot_info_r[replay_seq[SLOT_BITS-1:0]];
  assign replay_row = replay_busy_r ? replay_row_r : '0;

  // A replayed frame that is still being written waits for its last row
  assign replay_start_ok = !i_replay_hold && !soft_pending_r && (replay_seq != next) &&
      !((replay_seq == seq_t'(next - seq_t'(1))) && background_open);
  assign replay_issue = replay_active_r && !trigger && room && !port_busy &&
      (replay_busy_r || replay_start_ok);
  assign replay_done = replay_active_r && !replay_busy_r && !soft_pending_r &&
      (replay_seq == next) && !background_open && (pending_r == '0);

  // Rows not yet handed to the multi-lane layer, for a switch that changes the frame limit
  assign o_tx_queued = new_busy_r || new_in_flight || (level != '0);

  // A timeout or lane switch replays from A once the frames already taken are complete
  assign soft_start = soft_pending_r && !replay_busy_r && !new_busy_r && !new_in_flight;

  // Transmit buffer failure seen at the return stage
  assign fail_event = s3_keep && (s3_r.source == SOURCE_TXB) && s3_fail_r;
  // The buffer cancels every later row of that VC, so a frame of it still being read stops here
  assign new_abort = fail_event && new_busy_r && (new_source_r == SOURCE_TXB) &&
      (new_vc_r == s3_r.vc);

  // A frame cut off by a NACK is still written in full, in the gaps of the replay
  assign background = replay_active_r || trigger;
  assign new_issue = new_busy_r && !new_abort && (background ? !replay_issue : room);

  // Start a new frame from the pick
  // The pick was formed from readiness one cycle old, which misses the last row
  // issued by the frame before. Check the buffer's readiness again here to avoid
  // starting a frame on rows that frame has already taken.
  assign pick_held = (hold_r != '0 && hold_vc_r == i_pick_vc) || (fail_event && s3_r.vc == i_pick_vc);
  assign pick_credit = vc_bit(
      o_credit_ok, i_pick_vc
  ) && vc_bit(
      i_vc_ready, i_pick_vc
  ) && !pick_held;
  assign take = !new_busy_r && !background && !soft_pending_r && i_link_up && !i_take_hold &&
      i_pick_valid && room && window_open &&
      (i_pick_bcast ? i_bc_msg_valid : pick_credit);

  assign o_pick_take = take;
  assign o_bc_msg_take = take && i_pick_bcast;
  assign o_txb_rd_en = (take && !i_pick_bcast) || (new_issue && new_source_r == SOURCE_TXB);
  assign o_txb_rd_vc = take ? i_pick_vc : new_vc_r;
  assign o_rtb_rd_en = replay_issue;
  assign o_rtb_rd_slot = replay_seq[SLOT_BITS-1:0];
  assign o_rtb_rd_row = replay_row;

  // Describe the row issued this cycle
  always_comb begin
    issue = '0;
    if (take) begin
      issue.valid = 1'b1;
      issue.source = i_pick_bcast ? SOURCE_BCAST : SOURCE_TXB;
      issue.send = 1'b1;
      issue.vc = i_pick_bcast ? '0 : i_pick_vc;
      issue.reserved = i_pick_bcast ? '0 : i_frame_limit_rows;
      issue.epoch = vc_bit(epoch_r, i_pick_vc);
      if (i_pick_bcast) begin
        issue.end_row = BCAST_ROWS == 1;
      end else begin
        issue.last_ahead = i_txb_rd_last_ahead;
        issue.end_row = i_txb_rd_last_ahead || (i_frame_limit_rows == 6'd1);
      end
    end else if (new_issue) begin
      issue.valid = 1'b1;
      issue.source = new_source_r;
      issue.send = !background;
      issue.vc = new_vc_r;
      issue.row = new_row_r;
      issue.reserved = new_source_r == SOURCE_BCAST ? '0 : new_limit_r;
      issue.epoch = vc_bit(epoch_r, new_vc_r);
      if (new_source_r == SOURCE_BCAST) begin
        issue.end_row = new_row_r == 6'(BCAST_ROWS - 1);
      end else begin
        issue.last_ahead = i_txb_rd_last_ahead;
        issue.end_row = i_txb_rd_last_ahead || (new_row_r == new_limit_r - 6'd1);
      end
    end else if (replay_issue) begin
      issue.valid = 1'b1;
      issue.source = SOURCE_RTB;
      issue.send = 1'b1;
      issue.vc = replay_info.vc;
      issue.row = replay_row;
      issue.end_row = replay_row == replay_info.rows - 6'd1;
      issue.seq = replay_seq;
      issue.bcast = replay_info.bcast;
      issue.first = replay_info.first;
      issue.end_kind = replay_info.end_kind;
      issue.last_words = replay_info.last_words;
      issue.last_bytes_m1 = replay_info.last_bytes_m1;
    end
  end

  // New frame context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      new_busy_r <= 1'b0;
      new_source_r <= SOURCE_TXB;
      new_vc_r <= '0;
      new_row_r <= '0;
      new_limit_r <= '0;
    end else begin
      if (take) begin
        new_busy_r <= !issue.end_row;
        new_source_r <= issue.source;
        new_vc_r <= issue.vc;
        new_row_r <= 6'd1;
        new_limit_r <= i_frame_limit_rows;
      end else if (new_abort) begin
        new_busy_r <= 1'b0;
      end else if (new_issue) begin
        new_busy_r <= !issue.end_row;
        new_row_r  <= new_row_r + 6'd1;
      end
    end
  end

  // Replay context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      replay_active_r <= 1'b0;
      replay_busy_r <= 1'b0;
      replay_seq_r <= '0;
      replay_row_r <= '0;
    end else if (trigger || soft_start) begin
      replay_active_r <= 1'b1;
      replay_busy_r <= 1'b0;
      replay_seq_r <= oldest;
      replay_row_r <= '0;
    end else if (replay_issue) begin
      replay_busy_r <= !issue.end_row;
      replay_row_r  <= replay_row + 6'd1;
      replay_seq_r  <= issue.end_row ? replay_seq + seq_t'(1) : replay_seq;
    end else if (replay_done) begin
      replay_active_r <= 1'b0;
    end
  end

  // Replay asked for at the next frame boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      soft_pending_r <= 1'b0;
    end else if (trigger || soft_start) begin
      soft_pending_r <= 1'b0;
    end else if (soft_trigger) begin
      soft_pending_r <= 1'b1;
    end
  end

  // Frames taken but not yet numbered, failure epochs and holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      pending_r <= '0;
      epoch_r <= '0;
      hold_r <= '0;
      hold_vc_r <= '0;
    end else begin
      pending_r <= pending_r + 3'(take) - 3'(s3_r.valid && s3_new && s3_r.row == '0);
      if (fail_event) begin
        for (int vc = 0; vc < VCS; vc++) begin
          if (s3_r.vc == vc_t'(vc)) begin
            epoch_r[vc] <= !epoch_r[vc];
          end
        end
        hold_r <= 3'(HOLD_CYCLES);
        hold_vc_r <= s3_r.vc;
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 3'd1;
      end
    end
  end

  // Carry the broadcast message down the read pipeline
  // A frame of one row can follow another at once, so each stage holds its own message.
  assign bc_msg = (take && i_pick_bcast) ? {i_bc_msg_data, i_bc_msg_channel} : bc_msg_r;

  always_ff @(posedge i_clk) begin
    bc_msg_r <= bc_msg;
    p1_msg_r <= bc_msg;
    p2_msg_r <= p1_msg_r;
  end

  // Pipeline through the read latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      p1_r <= '0;
      p2_r <= '0;
    end else begin
      p1_r <= issue;
      p2_r <= p1_r;
      p2_r.send <= p1_r.send && !trigger;
    end
  end

  // Select and mask the returning row
  always_comb begin
    logic [ROW_BYTES_BITS-1:0] bytes;
    p2_data = '0;
    p2_words = WORD_COUNT_BITS'(LANES);
    p2_last_bytes_m1 = 2'd3;
    p2_fail = 1'b0;
    bytes = i_txb_rd_bytes;
    unique case (p2_r.source)
      SOURCE_TXB: begin
        p2_fail = i_txb_rd_fail;
        if (!i_txb_rd_fail) begin
          p2_words = WORD_COUNT_BITS'((ROW_BYTES_BITS + 2)'(bytes) + (ROW_BYTES_BITS + 2)'(3) >> 2);
          p2_last_bytes_m1 = 2'(bytes - ROW_BYTES_BITS'(1));
        end
        for (int byte_index = 0; byte_index < LANES * BYTES_PER_WORD; byte_index++) begin
          if (i_txb_rd_fail || (ROW_BYTES_BITS'(byte_index) < bytes)) begin
            p2_data[byte_index/BYTES_PER_WORD][8*(byte_index%BYTES_PER_WORD)+:8] =
                i_txb_rd_data[byte_index/BYTES_PER_WORD][8*(byte_index%BYTES_PER_WORD)+:8];
          end
        end
      end
      SOURCE_RTB: begin
        p2_fail = i_rtb_rd_fail;
        p2_data = i_rtb_rd_data;
        p2_last_bytes_m1 = p2_r.last_bytes_m1;
        if (p2_r.end_row) begin
          p2_words = p2_r.last_words;
        end
      end
      default: begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (int'(p2_r.row) * LANES + lane == 0) begin
            p2_data[lane] = word_t'(p2_msg_r.channel);
          end else if (int'(p2_r.row) * LANES + lane == 1) begin
            p2_data[lane] = p2_msg_r.data[31:0];
          end else if (int'(p2_r.row) * LANES + lane == 2) begin
            p2_data[lane] = p2_msg_r.data[63:32];
          end
        end
        if (p2_r.end_row) begin
          p2_words = WORD_COUNT_BITS'(BCAST_LAST_WORDS);
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      s3_r <= '0;
    end else begin
      s3_r <= p2_r;
      s3_r.send <= p2_r.send && !trigger;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_r.valid) begin
      s3_data_r <= p2_data;
      s3_words_r <= p2_words;
      s3_last_bytes_m1_r <= p2_last_bytes_m1;
      s3_fail_r <= p2_fail;
      s3_user_error_r <= i_txb_rd_user_error;
      s3_held_end_r <= i_txb_rd_held_end;
    end
  end

  // Drop rows of the VC issued after a failed row and before the issue stage saw it
  assign s3_discard = (s3_r.source == SOURCE_TXB) && vc_bit(
      fail_active_r, s3_r.vc
  ) && (s3_r.epoch == vc_bit(
      fail_epoch_r, s3_r.vc
  ));
  assign s3_keep = s3_r.valid && !s3_discard;
  assign s3_new = s3_r.source != SOURCE_RTB;
  assign number = s3_keep && s3_new && (s3_r.row == '0);

  // Build the frame header and end
  always_comb begin
    s3_frame_end = s3_r.end_row;
    s3_seq = s3_r.seq;
    s3_bcast = s3_r.bcast;
    s3_first_of_packet = s3_r.first;
    s3_sof_vc = s3_r.vc;
    s3_end_kind = s3_r.end_kind;
    unique case (s3_r.source)
      SOURCE_TXB: begin
        s3_frame_end = s3_r.end_row || s3_fail_r;
        s3_seq = (s3_r.row == '0) ? next : current_seq_r;
        s3_bcast = 1'b0;
        s3_first_of_packet = !vc_bit(mid_packet_r, s3_r.vc);
        if (s3_fail_r || (s3_r.last_ahead && s3_user_error_r)) begin
          s3_end_kind = END_EEP;
        end else if (s3_r.last_ahead) begin
          s3_end_kind = END_EOP;
        end else begin
          s3_end_kind = END_EOF;
        end
      end
      SOURCE_BCAST: begin
        s3_seq = (s3_r.row == '0) ? next : current_seq_r;
        s3_bcast = 1'b1;
        s3_first_of_packet = 1'b1;
        s3_sof_vc = '0;
        s3_end_kind = END_EOP;
      end
      default: begin
        if (s3_fail_r || (replay_fail_r && s3_r.row != '0)) begin
          s3_end_kind = END_EEP;
        end
      end
    endcase
    s3_sof = make_sof(s3_bcast, s3_first_of_packet, s3_sof_vc, s3_seq);
    s3_frame_words = (s3_r.row == '0 ? 7'd0 : frame_words_r) + 7'(s3_words_r);
  end

  // Write new rows into the retry buffer
  assign o_rtb_wr_en   = s3_keep && s3_new;
  assign o_rtb_wr_slot = s3_seq[SLOT_BITS-1:0];
  assign o_rtb_wr_row  = s3_r.row;
  assign o_rtb_wr_data = s3_data_r;

  // Give back reserved credit the frame did not use
  always_comb begin
    refund_valid = 1'b0;
    refund_rows  = '0;
    if (s3_r.valid && s3_r.source == SOURCE_TXB) begin
      if (s3_discard && s3_r.row == '0) begin
        refund_valid = 1'b1;
        refund_rows  = s3_r.reserved;
      end else if (s3_keep && s3_frame_end) begin
        refund_valid = 1'b1;
        refund_rows  = s3_r.reserved - (s3_r.row + 6'd1);
      end
    end
  end

  // Frame bookkeeping at the return stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      current_seq_r <= '0;
      frame_words_r <= '0;
      replay_fail_r <= 1'b0;
      mid_packet_r <= '0;
      fail_active_r <= '0;
      fail_epoch_r <= '0;
      sent_valid_r <= 1'b0;
      sent_bcast_r <= 1'b0;
      sent_vc_r <= '0;
      sent_words_r <= '0;
      packet_end_r <= '0;
      held_end_r <= '0;
      for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
        slot_info_r[slot] <= '0;
      end
    end else begin
      sent_valid_r <= 1'b0;
      // Rows of a new frame written in the background interleave with replayed rows
      if (s3_keep && s3_new) begin
        current_seq_r <= s3_seq;
        frame_words_r <= s3_frame_words;
      end
      if (s3_keep && !s3_new) begin
        replay_fail_r <= (replay_fail_r && s3_r.row != '0) || s3_fail_r;
      end

      // Report a frame dropped before its first row as ended, so that the scheduler
      // releases the frame it holds for it
      if (s3_r.valid && s3_r.source == SOURCE_TXB && s3_discard && s3_r.row == '0) begin
        sent_valid_r <= 1'b1;
        sent_bcast_r <= 1'b0;
        sent_vc_r <= s3_r.vc;
        sent_words_r <= '0;
      end

      // Record the slot header and end of a new frame
      if (s3_keep && s3_new) begin
        if (s3_r.row == '0 || s3_frame_end) begin
          packet_end_r[s3_seq[SLOT_BITS-1:0]] <= s3_frame_end && !s3_bcast &&
              (s3_end_kind != END_EOF);
          held_end_r[s3_seq[SLOT_BITS-1:0]] <= s3_frame_end && (s3_r.source == SOURCE_TXB) &&
              s3_held_end_r;
        end
        if (s3_r.row == '0) begin
          slot_info_r[s3_seq[SLOT_BITS-1:0]].vc <= s3_sof_vc;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].bcast <= s3_bcast;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].first <= s3_first_of_packet;
        end
        if (s3_frame_end) begin
          slot_info_r[s3_seq[SLOT_BITS-1:0]].rows <= s3_r.row + 6'd1;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].last_words <= s3_words_r;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].end_kind <= s3_end_kind;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].last_bytes_m1 <= s3_last_bytes_m1_r;
          sent_valid_r <= 1'b1;
          sent_bcast_r <= s3_bcast;
          sent_vc_r <= s3_sof_vc;
          sent_words_r <= s3_frame_words;
          for (int vc = 0; vc < VCS; vc++) begin
            if (!s3_bcast && s3_r.vc == vc_t'(vc)) begin
              mid_packet_r[vc] <= s3_end_kind == END_EOF;
            end
          end
        end
      end

      // Track a failed row until rows issued after it have passed
      for (int vc = 0; vc < VCS; vc++) begin
        if (s3_r.vc == vc_t'(vc)) begin
          if (fail_event) begin
            fail_active_r[vc] <= 1'b1;
            fail_epoch_r[vc]  <= s3_r.epoch;
          end else if (s3_r.valid && s3_r.source == SOURCE_TXB && !s3_discard) begin
            fail_active_r[vc] <= 1'b0;
          end
        end
      end
    end
  end

  // Count packets whose end has left the transmit buffer but is not acknowledged
  // A packet with a frame still unacknowledged has its end frame unacknowledged too,
  // because ACKs are cumulative, so each lost packet shows as one end frame. Ends
  // of numbered frames sit in the slots of the window, and the rest are still in
  // the read pipeline. A packet whose end is still in the transmit buffer is
  // counted there.
  // Keep the slot distance unsigned. A signed one widens with its sign, which
  // would drop the slots 8 to 15 past A from the window.
  always_comb begin
    logic [SLOT_BITS-1:0] distance;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      distance = SLOT_BITS'(unsigned'(slot)) - oldest[SLOT_BITS-1:0];
      window_mask[slot] = 7'(distance) < 7'(seq_t'(next - oldest));
    end
  end

  always_comb begin
    flight_end[0] = issue.valid && issue.source == SOURCE_TXB && issue.last_ahead &&
        !(p2_r.valid && p2_r.source == SOURCE_TXB && i_txb_rd_fail && p2_r.vc == issue.vc);
    flight_end[1] = p1_r.valid && p1_r.source == SOURCE_TXB && p1_r.last_ahead &&
        !(p2_r.valid && p2_r.source == SOURCE_TXB && i_txb_rd_fail && p2_r.vc == p1_r.vc) &&
        !(fail_event && s3_r.vc == p1_r.vc) &&
        !(vc_bit(fail_active_r, p1_r.vc) && p1_r.epoch == vc_bit(fail_epoch_r, p1_r.vc));
    flight_end[2] = p2_r.valid && p2_r.source == SOURCE_TXB && (p2_r.last_ahead || i_txb_rd_fail) &&
        !(fail_event && s3_r.vc == p2_r.vc) &&
        !(vc_bit(fail_active_r, p2_r.vc) && p2_r.epoch == vc_bit(fail_epoch_r, p2_r.vc));
    flight_end[3] = s3_keep && s3_r.source == SOURCE_TXB && (s3_r.last_ahead || s3_fail_r);
    drop_count = DROP_COUNT_BITS'($countones(packet_end_r & window_mask)) +
        DROP_COUNT_BITS'($countones(flight_end));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r <= '0;
    end else begin
      drop_count_r <= i_link_reset ? drop_count : '0;
    end
  end

  assign o_drop_tx_reset = drop_count_r;

  // Retire buffer packet ends as A passes their frames
  // At a link-reset pulse every end in the window, and one at the return
  // stage, retires too, because the count above has taken it. Ends still in
  // the read pipeline are retired by the buffer itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      acked_from_r <= '0;
    end else begin
      acked_from_r <= oldest;
    end
  end

  always_comb begin
    logic [SLOT_BITS-1:0] distance;
    seq_t span;
    span = i_link_reset ? seq_t'(next - acked_from_r) : seq_t'(oldest - acked_from_r);
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      distance = SLOT_BITS'(unsigned'(slot)) - acked_from_r[SLOT_BITS-1:0];
      retire_mask[slot] = held_end_r[slot] && (7'(distance) < 7'(span));
    end
    for (int vc = 0; vc < VCS; vc++) begin
      ends_acked[vc] = DROP_COUNT_BITS'(i_link_reset && s3_keep && (s3_r.source == SOURCE_TXB) &&
                                        s3_held_end_r && (s3_r.vc == vc_t'(vc)));
      for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
        ends_acked[vc] = ends_acked[vc] +
            DROP_COUNT_BITS'(retire_mask[slot] && (slot_info_r[slot].vc == vc_t'(vc)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_acked_r <= '0;
    end else begin
      ends_acked_r <= ends_acked;
    end
  end

  assign o_txb_ends_acked = ends_acked_r;

  assign o_sent_valid = sent_valid_r;
  assign o_sent_bcast = sent_bcast_r;
  assign o_sent_vc = sent_vc_r;
  assign o_sent_words = sent_words_r;

  ldg_link_tx_out #(
      .LANES(LANES),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_link_up(i_link_up),
      .i_lset_up(i_lset_up),
      .i_flush(trigger),
      .i_row_valid(s3_keep && s3_r.send && !trigger),
      .i_row_first(s3_r.row == '0),
      .i_row_end(s3_frame_end),
      .i_row_sof(s3_sof),
      .i_row_data(s3_data_r),
      .i_row_words(s3_words_r),
      .i_row_end_kind(s3_end_kind),
      .i_row_last_bytes_m1(s3_last_bytes_m1_r),
      .o_level(level),
      .i_ack_request(i_ack_request),
      .i_ack_seq(i_ack_seq),
      .o_ack_taken(o_ack_taken),
      .i_nack_request(i_nack_request),
      .i_nack_seq(i_nack_seq),
      .i_nack_recovery(i_nack_recovery),
      .o_nack_taken(o_nack_taken),
      .i_fct_request(i_fct_request),
      .i_fct_vc(i_fct_vc),
      .i_fct_limit(i_fct_limit),
      .o_fct_taken(o_fct_taken),
      .i_lset_valid(i_lset_valid),
      .i_lset_words(i_lset_words),
      .o_lset_ready(o_lset_ready),
      .o_grp_valid(o_grp_valid),
      .i_grp_ready(i_grp_ready),
      .o_grp_count(o_grp_count),
      .o_grp_words(o_grp_words),
      .o_grp_control(o_grp_control),
      .o_grp_mode(o_grp_mode)
  );

`ifndef SYNTHESIS
  // Read data returns exactly two cycles after the read
  a_txb_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      (p2_r.valid && p2_r.source == SOURCE_TXB) == i_txb_rd_valid)
  else $error("transmit buffer row out of step with its read");

  a_rtb_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      (p2_r.valid && p2_r.source == SOURCE_RTB) == i_rtb_rd_valid)
  else $error("retry buffer row out of step with its read");

  // Row byte count in range
  a_txb_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_txb_rd_valid && !i_txb_rd_fail |->
      i_txb_rd_bytes != '0 && i_txb_rd_bytes <= ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("transmit buffer row with %0d bytes", i_txb_rd_bytes);

  // Only the last row of a packet is short
  a_txb_full_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_txb_rd_valid && !i_txb_rd_last && !i_txb_rd_fail |->
      i_txb_rd_bytes == ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("short transmit buffer row inside a packet");

  // The frame limit never exceeds the retry slot
  a_frame_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      take |-> i_frame_limit_rows != '0 && i_frame_limit_rows <= 6'(frame_rows(
      LANES
  )))
  else $error("frame limit of %0d rows", i_frame_limit_rows);

  // Never write a slot of an unacknowledged frame
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      number |-> seq_t'(next - oldest) < seq_t'(RETRY_SLOTS))
  else $error("new frame would overwrite an unacknowledged slot");

  // The drop mask covers exactly the frames from A to N
  // A retired end lies behind A, or in the window at a link-reset pulse
  a_retire_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_t'(oldest - acked_from_r) <= seq_t'(RETRY_SLOTS) &&
      (!i_link_reset || seq_t'(next - acked_from_r) <= seq_t'(RETRY_SLOTS)))
  else $error("retired span from %0d to A %0d and N %0d", acked_from_r, oldest, next);

  a_window_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset) $countones(
      window_mask
  ) == int'(seq_t'(next - oldest)))
  else
    $error(
        "window mask of %0d slots for %0d frames", $countones(window_mask), seq_t'(next - oldest)
    );

  // Replays only read slots inside the window
  a_replay_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      replay_issue && !replay_busy_r |-> seq_t'(replay_seq - oldest) < seq_t'(next - oldest))
  else $error("replay of frame %0d outside the window", replay_seq);

  // One retry buffer access per cycle
  a_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !(o_rtb_wr_en && o_rtb_rd_en))
  else $error("retry buffer read and write in the same cycle");

  // No new frame during a replay
  a_no_take_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      take |-> !replay_active_r)
  else $error("new frame started during a replay");
`endif

endmodule
