// Retry layer receiver

module ldg_link_rx
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,
    input logic i_link_up,
    input logic [7:0] i_ack_gap,
    input logic [7:0] i_nack_repeat,
    input logic [11:0] i_recovery_timeout,
    input logic [11:0] i_fct_refresh,
    input logic [5:0] i_frame_rows,

    // Rows from the multi-lane layer
    input logic                          i_row_valid,
    input logic                          i_row_sof_valid,
    input word_t                         i_row_sof,
    input logic  [$clog2(LANES + 1)-1:0] i_row_count,
    input word_t [            LANES-1:0] i_row_data,
    input logic                          i_row_end_valid,
    input word_t                         i_row_end,
    input logic                          i_row_damaged,

    // Requests to the transmitter
    output logic      o_ack_request,
    output seq_t      o_ack_seq,
    input  logic      i_ack_taken,
    output logic      o_nack_request,
    output seq_t      o_nack_seq,
    output recovery_t o_nack_recovery,
    input  logic      i_nack_taken,
    output logic      o_fct_request,
    output vc_t       o_fct_vc,
    output credit_t   o_fct_limit,
    input  logic      i_fct_taken,

    // Receive VC buffer
    output logic                                o_wr_valid,
    output vc_t                                 o_wr_vc,
    output word_t   [                LANES-1:0] o_wr_data,
    output logic                                o_wr_last,
    output logic    [$clog2(LANES * 4 + 1)-1:0] o_wr_bytes,
    output logic                                o_wr_error,
    output logic                                o_commit,
    output logic                                o_rewind,
    output vc_t                                 o_frame_vc,
    output logic                                o_free_valid,
    output vc_t                                 o_free_vc,
    output logic    [                      5:0] o_free_rows,
    input  credit_t [                  VCS-1:0] i_credit_limit,
    input  logic    [                  VCS-1:0] i_emptied,

    // Broadcast messages
    output logic                          o_bc_valid,
    output logic [BCAST_CHANNEL_BITS-1:0] o_bc_channel,
    output logic [   BCAST_DATA_BITS-1:0] o_bc_data,

    // Statistics
    output logic o_crc8_error,
    output logic o_crc16_error,
    output logic o_drop_continuation,
    output logic o_drop_rx_reset
);

  localparam int COUNT_BITS = $clog2(LANES + 1);

  // Checked rows
  logic check_valid;
  logic check_sof_valid;
  vc_t check_sof_vc;
  logic check_sof_first;
  logic check_sof_bcast;
  seq_t check_sof_seq;
  logic check_sof_good;
  logic [COUNT_BITS-1:0] check_count;
  word_t [LANES-1:0] check_data;
  logic check_end_valid;
  end_kind_e check_end_kind;
  logic [1:0] check_end_last_bytes_m1;
  logic check_crc_good;
  logic check_damaged;

  // Frame events
  logic resetting;
  logic start_blocked;
  logic storing;
  logic cut;
  logic start;
  logic row;
  logic drop;
  logic accept;
  logic bcast;

  // ACK and NACK state
  seq_t expected;
  logic ack_due;
  logic recovering;
  logic recovery_start;
  recovery_t recovery;
  logic recovery_timeout;

  ldg_link_rx_check #(
      .LANES(LANES)
  ) u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_row_valid(i_row_valid),
      .i_row_sof_valid(i_row_sof_valid),
      .i_row_sof(i_row_sof),
      .i_row_count(i_row_count),
      .i_row_data(i_row_data),
      .i_row_end_valid(i_row_end_valid),
      .i_row_end(i_row_end),
      .i_row_damaged(i_row_damaged),
      .o_valid(check_valid),
      .o_sof_valid(check_sof_valid),
      .o_sof_vc(check_sof_vc),
      .o_sof_first(check_sof_first),
      .o_sof_bcast(check_sof_bcast),
      .o_sof_seq(check_sof_seq),
      .o_sof_good(check_sof_good),
      .o_count(check_count),
      .o_data(check_data),
      .o_end_valid(check_end_valid),
      .o_end_kind(check_end_kind),
      .o_end_last_bytes_m1(check_end_last_bytes_m1),
      .o_crc_good(check_crc_good),
      .o_damaged(check_damaged)
  );

  ldg_link_rx_seq #(
      .LANES(LANES)
  ) u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_valid(check_valid),
      .i_sof_valid(check_sof_valid),
      .i_sof_vc(check_sof_vc),
      .i_sof_first(check_sof_first),
      .i_sof_bcast(check_sof_bcast),
      .i_sof_seq(check_sof_seq),
      .i_sof_good(check_sof_good),
      .i_count(check_count),
      .i_data(check_data),
      .i_end_valid(check_end_valid),
      .i_end_kind(check_end_kind),
      .i_crc_good(check_crc_good),
      .i_damaged(check_damaged),
      .i_resetting(resetting),
      .i_start_blocked(start_blocked),
      .o_storing(storing),
      .o_cut(cut),
      .o_start(start),
      .o_row(row),
      .o_drop(drop),
      .o_accept(accept),
      .o_bcast(bcast),
      .o_expected(expected),
      .o_ack_due(ack_due),
      .o_recovering(recovering),
      .o_recovery_start(recovery_start),
      .o_recovery(recovery),
      .i_recovery_timeout(recovery_timeout),
      .o_bc_valid(o_bc_valid),
      .o_bc_channel(o_bc_channel),
      .o_bc_data(o_bc_data),
      .o_crc8_error(o_crc8_error),
      .o_crc16_error(o_crc16_error)
  );

  ldg_link_rx_store #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_sof_vc(check_sof_vc),
      .i_sof_first(check_sof_first),
      .i_sof_bcast(check_sof_bcast),
      .i_count(check_count),
      .i_data(check_data),
      .i_end_kind(check_end_kind),
      .i_end_last_bytes_m1(check_end_last_bytes_m1),
      .o_resetting(resetting),
      .o_start_blocked(start_blocked),
      .i_storing(storing),
      .i_cut(cut),
      .i_start(start),
      .i_row(row),
      .i_drop(drop),
      .i_accept(accept),
      .i_bcast(bcast),
      .o_wr_valid(o_wr_valid),
      .o_wr_vc(o_wr_vc),
      .o_wr_data(o_wr_data),
      .o_wr_last(o_wr_last),
      .o_wr_bytes(o_wr_bytes),
      .o_wr_error(o_wr_error),
      .o_commit(o_commit),
      .o_rewind(o_rewind),
      .o_frame_vc(o_frame_vc),
      .o_free_valid(o_free_valid),
      .o_free_vc(o_free_vc),
      .o_free_rows(o_free_rows),
      .i_emptied(i_emptied),
      .o_drop_continuation(o_drop_continuation),
      .o_drop_rx_reset(o_drop_rx_reset)
  );

  ldg_link_rx_request #(
      .VCS(VCS)
  ) u_request (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_link_up(i_link_up),
      .i_ack_gap(i_ack_gap),
      .i_nack_repeat(i_nack_repeat),
      .i_recovery_timeout(i_recovery_timeout),
      .i_fct_refresh(i_fct_refresh),
      .i_frame_rows(i_frame_rows),
      .i_expected(expected),
      .i_ack_due(ack_due),
      .i_recovering(recovering),
      .i_recovery_start(recovery_start),
      .i_recovery(recovery),
      .i_storing(storing),
      .o_recovery_timeout(recovery_timeout),
      .o_ack_request(o_ack_request),
      .o_ack_seq(o_ack_seq),
      .i_ack_taken(i_ack_taken),
      .o_nack_request(o_nack_request),
      .o_nack_seq(o_nack_seq),
      .o_nack_recovery(o_nack_recovery),
      .i_nack_taken(i_nack_taken),
      .o_fct_request(o_fct_request),
      .o_fct_vc(o_fct_vc),
      .o_fct_limit(o_fct_limit),
      .i_fct_taken(i_fct_taken),
      .i_credit_limit(i_credit_limit)
  );

`ifndef SYNTHESIS
  // No frame is written while the link reset ends open packets
  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resetting |-> !check_valid)
  else $error("row received while the link reset is in progress");
`endif

endmodule
