// Retry layer transmitter

module ldg_link_tx
  import ldg_pkg::*;
  import ldg_link_tx_pkg::*;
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
    output logic                          o_grp_flush,
    output logic                          o_grp_valid,
    input  logic                          i_grp_ready,
    output logic  [$clog2(LANES + 3)-1:0] o_grp_count,
    output word_t [            LANES+1:0] o_grp_words,
    output logic  [            LANES+1:0] o_grp_control,
    output logic  [                  1:0] o_grp_mode,

    // Control requests from the receive side
    input  logic                       i_ack_request,
    input  seq_t                       i_ack_seq,
    output logic                       o_ack_taken,
    input  logic                       i_nack_request,
    input  seq_t                       i_nack_seq,
    input  recovery_t                  i_nack_recovery,
    output logic                       o_nack_taken,
    input  logic                       i_fct_request,
    input  vc_t                        i_fct_vc,
    input  credit_t                    i_fct_limit,
    output logic                       o_fct_taken,
    input  logic                       i_lset_valid,
    input  word_t     [LSET_WORDS-1:0] i_lset_words,
    output logic                       o_lset_ready,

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

  localparam int FIFO_DEPTH = 8;
  localparam int LEVEL_BITS = $clog2(FIFO_DEPTH + 3);

  // Retry window
  seq_t oldest;
  seq_t next;
  logic trigger;
  logic soft_trigger;
  logic replay_busy;
  logic number;

  // Rows in flight
  issue_t issue;
  issue_t p1;
  issue_t p2;
  bc_msg_t p2_msg;
  logic take;
  logic [LEVEL_BITS-1:0] level;
  slot_info_t replay_info;

  // Return stage
  issue_t s3;
  logic s3_keep;
  logic s3_frame_end;
  logic fail_event;
  logic [SLOT_BITS-1:0] s3_slot;
  logic s3_bcast;
  end_kind_e s3_end_kind;
  logic s3_fail;
  logic s3_held_end;
  logic [VCS-1:0] fail_active;
  logic [VCS-1:0] fail_epoch;
  vc_t [RETRY_SLOTS-1:0] slot_vc;
  logic refund_valid;
  vc_t refund_vc;
  logic [5:0] refund_rows;
  logic [5:0] frame_charge_rows;

  // Rows to the output stage
  logic row_valid;
  logic row_first;
  logic row_end;
  word_t row_sof;
  word_t [LANES-1:0] row_data;
  logic [$clog2(LANES + 1)-1:0] row_words;
  end_kind_e row_end_kind;
  logic [1:0] row_last_bytes_m1;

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
      .i_replay_busy(replay_busy),
      .o_oldest(oldest),
      .o_next(next),
      .o_trigger(trigger),
      .o_soft_trigger(soft_trigger)
  );

  // Reserve a full frame and the error end row that a first frame pays for
  assign frame_charge_rows = i_frame_limit_rows + 6'd1;

  ldg_link_tx_credit #(
      .VCS(VCS)
  ) u_credit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_frame_charge_rows(frame_charge_rows),
      .i_rx_fct(i_rx_fct),
      .i_reserve_valid(take && !i_pick_bcast),
      .i_reserve_vc(i_pick_vc),
      .i_reserve_rows(frame_charge_rows),
      .i_refund_valid(refund_valid),
      .i_refund_vc(refund_vc),
      .i_refund_rows(refund_rows),
      .o_credit_ok(o_credit_ok)
  );

  ldg_link_tx_issue #(
      .LANES(LANES),
      .VCS(VCS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_issue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_link_up(i_link_up),
      .i_replay_hold(i_replay_hold),
      .i_frame_limit_rows(i_frame_limit_rows),
      .i_take_hold(i_take_hold),
      .i_level(level),
      .o_tx_queued(o_tx_queued),
      .i_oldest(oldest),
      .i_next(next),
      .i_trigger(trigger),
      .i_soft_trigger(soft_trigger),
      .o_replay_busy(replay_busy),
      .o_retry(o_retry),
      .i_vc_ready(i_vc_ready),
      .i_credit_ok(o_credit_ok),
      .i_pick_valid(i_pick_valid),
      .i_pick_bcast(i_pick_bcast),
      .i_pick_vc(i_pick_vc),
      .o_pick_take(take),
      .o_txb_rd_en(o_txb_rd_en),
      .o_txb_rd_vc(o_txb_rd_vc),
      .i_txb_rd_last_ahead(i_txb_rd_last_ahead),
      .i_bc_msg_valid(i_bc_msg_valid),
      .i_bc_msg_channel(i_bc_msg_channel),
      .i_bc_msg_data(i_bc_msg_data),
      .o_bc_msg_take(o_bc_msg_take),
      .o_rtb_rd_en(o_rtb_rd_en),
      .o_rtb_rd_slot(o_rtb_rd_slot),
      .o_rtb_rd_row(o_rtb_rd_row),
      .i_replay_info(replay_info),
      .i_s3(s3),
      .i_s3_keep(s3_keep),
      .i_s3_frame_end(s3_frame_end),
      .i_fail_event(fail_event),
      .o_issue(issue),
      .o_p1(p1),
      .o_p2(p2),
      .o_p2_msg(p2_msg)
  );

  ldg_link_tx_return #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_return (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_next(next),
      .i_trigger(trigger),
      .i_p2(p2),
      .i_p2_msg(p2_msg),
      .i_txb_rd_valid(i_txb_rd_valid),
      .i_txb_rd_data(i_txb_rd_data),
      .i_txb_rd_last(i_txb_rd_last),
      .i_txb_rd_bytes(i_txb_rd_bytes),
      .i_txb_rd_user_error(i_txb_rd_user_error),
      .i_txb_rd_fail(i_txb_rd_fail),
      .i_txb_rd_held_end(i_txb_rd_held_end),
      .o_rtb_wr_en(o_rtb_wr_en),
      .o_rtb_wr_slot(o_rtb_wr_slot),
      .o_rtb_wr_row(o_rtb_wr_row),
      .o_rtb_wr_data(o_rtb_wr_data),
      .i_rtb_rd_valid(i_rtb_rd_valid),
      .i_rtb_rd_data(i_rtb_rd_data),
      .i_rtb_rd_fail(i_rtb_rd_fail),
      .i_replay_slot(o_rtb_rd_slot),
      .o_replay_info(replay_info),
      .o_refund_valid(refund_valid),
      .o_refund_vc(refund_vc),
      .o_refund_rows(refund_rows),
      .o_sent_valid(o_sent_valid),
      .o_sent_bcast(o_sent_bcast),
      .o_sent_vc(o_sent_vc),
      .o_sent_words(o_sent_words),
      .o_row_valid(row_valid),
      .o_row_first(row_first),
      .o_row_end(row_end),
      .o_row_sof(row_sof),
      .o_row_data(row_data),
      .o_row_words(row_words),
      .o_row_end_kind(row_end_kind),
      .o_row_last_bytes_m1(row_last_bytes_m1),
      .o_s3(s3),
      .o_s3_keep(s3_keep),
      .o_s3_frame_end(s3_frame_end),
      .o_number(number),
      .o_fail_event(fail_event),
      .o_s3_slot(s3_slot),
      .o_s3_bcast(s3_bcast),
      .o_s3_end_kind(s3_end_kind),
      .o_s3_fail(s3_fail),
      .o_s3_held_end(s3_held_end),
      .o_fail_active(fail_active),
      .o_fail_epoch(fail_epoch),
      .o_slot_vc(slot_vc)
  );

  ldg_link_tx_loss #(
      .VCS(VCS)
  ) u_loss (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_oldest(oldest),
      .i_next(next),
      .i_issue(issue),
      .i_p1(p1),
      .i_p2(p2),
      .i_txb_rd_fail(i_txb_rd_fail),
      .i_s3(s3),
      .i_s3_keep(s3_keep),
      .i_fail_event(fail_event),
      .i_s3_slot(s3_slot),
      .i_s3_frame_end(s3_frame_end),
      .i_s3_bcast(s3_bcast),
      .i_s3_end_kind(s3_end_kind),
      .i_s3_fail(s3_fail),
      .i_s3_held_end(s3_held_end),
      .i_fail_active(fail_active),
      .i_fail_epoch(fail_epoch),
      .i_slot_vc(slot_vc),
      .o_txb_ends_acked(o_txb_ends_acked),
      .o_drop_tx_reset(o_drop_tx_reset)
  );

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
      .i_row_valid(row_valid),
      .i_row_first(row_first),
      .i_row_end(row_end),
      .i_row_sof(row_sof),
      .i_row_data(row_data),
      .i_row_words(row_words),
      .i_row_end_kind(row_end_kind),
      .i_row_last_bytes_m1(row_last_bytes_m1),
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

  assign o_pick_take = take;
  assign o_grp_flush = trigger;

`ifndef SYNTHESIS
  // Never write a slot of an unacknowledged frame
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      number |-> seq_t'(next - oldest) < seq_t'(RETRY_SLOTS))
  else $error("new frame would overwrite an unacknowledged slot");

  // One retry buffer access per cycle
  a_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !(o_rtb_wr_en && o_rtb_rd_en))
  else $error("retry buffer read and write in the same cycle");
`endif

endmodule
