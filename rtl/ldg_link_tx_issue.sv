// Retry layer transmitter issue and replay

module ldg_link_tx_issue
  import ldg_pkg::*;
  import ldg_link_tx_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int FIFO_DEPTH = 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_link_reset,
    input  logic                              i_link_up,
    input  logic                              i_replay_hold,
    input  logic [                       5:0] i_frame_limit_rows,
    input  logic                              i_take_hold,
    input  logic [$clog2(FIFO_DEPTH + 3)-1:0] i_level,
    output logic                              o_tx_queued,

    // Retry window
    input  seq_t i_oldest,
    input  seq_t i_next,
    input  logic i_trigger,
    input  logic i_soft_trigger,
    output logic o_replay_busy,
    output logic o_retry,

    // Scheduler
    input  logic [VCS-1:0] i_vc_ready,
    input  logic [VCS-1:0] i_credit_ok,
    input  logic           i_pick_valid,
    input  logic           i_pick_bcast,
    input  vc_t            i_pick_vc,
    output logic           o_pick_take,

    // Transmit VC buffer read
    output logic o_txb_rd_en,
    output vc_t  o_txb_rd_vc,
    input  logic i_txb_rd_last_ahead,

    // Broadcast messages
    input  logic                          i_bc_msg_valid,
    input  logic [BCAST_CHANNEL_BITS-1:0] i_bc_msg_channel,
    input  logic [   BCAST_DATA_BITS-1:0] i_bc_msg_data,
    output logic                          o_bc_msg_take,

    // Retry buffer read
    output logic                       o_rtb_rd_en,
    output logic       [SLOT_BITS-1:0] o_rtb_rd_slot,
    output logic       [          5:0] o_rtb_rd_row,
    input  slot_info_t                 i_replay_info,

    // Return stage
    input issue_t i_s3,
    input logic   i_s3_keep,
    input logic   i_s3_frame_end,
    input logic   i_fail_event,

    // Rows on their way through the read latency
    output issue_t  o_issue,
    output issue_t  o_p1,
    output issue_t  o_p2,
    output bc_msg_t o_p2_msg
);

  localparam int LEVEL_BITS = $clog2(FIFO_DEPTH + 3);
  localparam int BCAST_ROWS = (BCAST_FRAME_WORDS + LANES - 1) / LANES;
  localparam int HOLD_CYCLES = 4;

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

  issue_t issue;
  issue_t p1_r;
  issue_t p2_r;
  // Row at the return stage
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s3_new;
  logic [2:0] in_flight;
  logic room;
  logic new_in_flight;
  logic background_open;
  logic window_open;
  logic take;
  logic pick_held;
  logic pick_credit;
  logic soft_pending_r;
  logic soft_start;
  logic replay_active_r;
  logic replay_busy_r;
  seq_t replay_seq_r;
  seq_t replay_seq;
  logic [5:0] replay_row_r;
  logic [5:0] replay_row;
  slot_info_t replay_info;
  logic replay_start_ok;
  logic replay_on_open;
  logic replay_row_ready;
  logic replay_engaged;
  logic handover;
  logic replay_issue;
  logic replay_done;
  logic replay_unsent_r;
  logic retry_r;
  logic new_busy_r;
  source_e new_source_r;
  vc_t new_vc_r;
  logic [5:0] new_row_r;
  logic [5:0] new_limit_r;
  logic new_issue;
  logic new_abort;
  logic background;
  logic [2:0] pending_r;
  logic open_frame_r;
  logic [5:0] open_rows_r;
  logic [VCS-1:0] epoch_r;
  logic [2:0] hold_r;
  vc_t hold_vc_r;
  bc_msg_t bc_msg;
  bc_msg_t bc_msg_r;
  bc_msg_t p1_msg_r;
  bc_msg_t p2_msg_r;
  logic port_busy;

  assign s3_r = i_s3;
  assign s3_new = s3_r.source != SOURCE_RTB;

  // Room downstream for every row in flight
  assign in_flight = 3'(p1_r.valid) + 3'(p2_r.valid) + 3'(s3_r.valid);
  assign room = (LEVEL_BITS + 1)'(i_level) + (LEVEL_BITS + 1)'(in_flight) <
      (LEVEL_BITS + 1)'(FIFO_DEPTH);

  // Rows of new frames still on their way into the retry buffer
  assign new_in_flight = (p1_r.valid && p1_r.source != SOURCE_RTB) ||
      (p2_r.valid && p2_r.source != SOURCE_RTB) || (s3_r.valid && s3_r.source != SOURCE_RTB);
  assign background_open = new_busy_r || new_in_flight;

  // The retry buffer port is taken by a write from the return stage
  assign port_busy = s3_r.valid && s3_r.source != SOURCE_RTB;

  // At most RETRY_SLOTS frames numbered or about to be
  assign window_open = (7'(seq_t'(i_next - i_oldest)) + 7'(pending_r)) < 7'(RETRY_SLOTS);

  // Skip frames acknowledged since the replay started
  assign replay_seq = (replay_busy_r ||
      (seq_t'(replay_seq_r - i_oldest) <= seq_t'(i_next - i_oldest))) ? replay_seq_r : i_oldest;

  // Frame header of the slot being replayed
  assign replay_info = i_replay_info;
  assign replay_row = replay_busy_r ? replay_row_r : '0;

  // Replay the frame that a NACK cut up to the rows already written, then go on sending it
  // from the transmit buffer. Its rows are read into the retry buffer in the gaps of the
  // replay until the replay reaches it, and not after, so that the replay catches up.
  assign replay_start_ok = !i_replay_hold && !soft_pending_r && (replay_seq != i_next);
  assign replay_on_open = open_frame_r && (replay_seq == seq_t'(i_next - seq_t'(1)));
  assign replay_row_ready = !replay_on_open || (replay_row < open_rows_r);
  assign replay_engaged = replay_active_r && replay_on_open && (replay_busy_r || replay_start_ok);
  assign handover = replay_active_r && replay_busy_r && !i_trigger && replay_on_open &&
      new_busy_r && (replay_row_r == new_row_r);
  assign replay_issue = replay_active_r && !i_trigger && room && !port_busy && replay_row_ready &&
      (replay_busy_r || replay_start_ok);
  assign replay_done = replay_active_r && !replay_busy_r && !soft_pending_r &&
      (replay_seq == i_next) && !background_open && (pending_r == '0);

  // Rows not yet handed to the multi-lane layer, for a switch that changes the frame limit
  assign o_tx_queued = new_busy_r || new_in_flight || (i_level != '0);

  // A timeout or lane switch replays from A once the frames already taken are complete
  assign soft_start = soft_pending_r && !replay_busy_r && !new_busy_r && !new_in_flight;

  // The buffer cancels every later row of that VC, so a frame of it still being read stops here
  assign new_abort = i_fail_event && new_busy_r && (new_source_r == SOURCE_TXB) &&
      (new_vc_r == s3_r.vc);

  // Write a frame cut off by a NACK in the gaps of the replay
  assign background = (replay_active_r && !handover) || i_trigger;
  assign new_issue = new_busy_r && !new_abort &&
      (background ? (!replay_issue && !replay_engaged) : room);

  // Start a new frame from the pick
  // The pick was formed from readiness one cycle old, which misses the last row
  // issued by the frame before. Check the buffer's readiness again here to avoid
  // starting a frame on rows that frame has already taken.
  assign pick_held = (hold_r != '0 && hold_vc_r == i_pick_vc) || (i_fail_event && s3_r.vc == i_pick_vc);
  assign pick_credit = vc_bit(
      i_credit_ok, i_pick_vc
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
  assign o_replay_busy = replay_active_r || soft_pending_r;
  assign o_retry = retry_r;

  // Describe the row issued this cycle
  always_comb begin
    issue = '0;
    if (take) begin
      issue.valid = 1'b1;
      issue.source = i_pick_bcast ? SOURCE_BCAST : SOURCE_TXB;
      issue.send = 1'b1;
      issue.vc = i_pick_bcast ? '0 : i_pick_vc;
      issue.reserved = i_pick_bcast ? '0 : i_frame_limit_rows + 6'd1;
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
      issue.reserved = new_source_r == SOURCE_BCAST ? '0 : new_limit_r + 6'd1;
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
      issue.end_row = !replay_on_open && (replay_row == replay_info.rows - 6'd1);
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
    end else if (i_trigger || soft_start) begin
      replay_active_r <= 1'b1;
      replay_busy_r <= 1'b0;
      replay_seq_r <= i_oldest;
      replay_row_r <= '0;
    end else if (handover) begin
      replay_active_r <= 1'b0;
      replay_busy_r   <= 1'b0;
    end else if (replay_issue) begin
      replay_busy_r <= !issue.end_row;
      replay_row_r  <= replay_row + 6'd1;
      replay_seq_r  <= issue.end_row ? replay_seq + seq_t'(1) : replay_seq;
    end else if (replay_done) begin
      replay_active_r <= 1'b0;
    end
  end

  // Count a replay at its first row
  // A NACK acted on before that row joins the replay, and a replay that finds nothing to send,
  // such as one after a lane switch with no frame outstanding, is not counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      replay_unsent_r <= 1'b0;
      retry_r <= 1'b0;
    end else begin
      retry_r <= replay_issue && replay_unsent_r;
      if (i_trigger || soft_start) begin
        replay_unsent_r <= 1'b1;
      end else if (replay_issue || replay_done) begin
        replay_unsent_r <= 1'b0;
      end
    end
  end

  // Replay asked for at the next frame boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      soft_pending_r <= 1'b0;
    end else if (i_trigger || soft_start) begin
      soft_pending_r <= 1'b0;
    end else if (i_soft_trigger) begin
      soft_pending_r <= 1'b1;
    end
  end

  // Track the frame numbered last while its rows are written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      open_frame_r <= 1'b0;
      open_rows_r  <= '0;
    end else if (i_s3_keep && s3_new) begin
      open_frame_r <= !i_s3_frame_end;
      open_rows_r  <= s3_r.row + 6'd1;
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
      if (i_fail_event) begin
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
      p2_r.send <= p1_r.send && !i_trigger;
    end
  end

  assign o_issue = issue;
  assign o_p1 = p1_r;
  assign o_p2 = p2_r;
  assign o_p2_msg = p2_msg_r;

`ifndef SYNTHESIS
  // The frame limit never exceeds the retry slot
  a_frame_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      take |-> i_frame_limit_rows != '0 && i_frame_limit_rows <= 6'(frame_rows(
      LANES
  )))
  else $error("frame limit of %0d rows", i_frame_limit_rows);

  // Replays only read slots inside the window
  a_replay_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      replay_issue && !replay_busy_r |-> seq_t'(replay_seq - i_oldest) < seq_t'(i_next - i_oldest))
  else $error("replay of frame %0d outside the window", replay_seq);

  // A replay is counted once, at its first row
  a_retry_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      replay_issue && replay_unsent_r |-> !replay_busy_r && replay_row == '0)
  else $error("replay counted at row %0d", replay_row);

  // A frame is open only while rows of it are still to come
  a_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      open_frame_r |-> background_open)
  else $error("frame %0d open with no row of it left", seq_t'(i_next - seq_t'(1)));

  // The replay reads a row of the open frame only once it is written
  a_open_row_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      replay_issue && replay_on_open |-> replay_row < open_rows_r && !issue.end_row)
  else $error("replay of row %0d before it was written", replay_row);

  // No new frame during a replay
  a_no_take_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      take |-> !replay_active_r)
  else $error("new frame started during a replay");
`endif

endmodule
