// Receiver sequence acceptance proof harness

module ldg_link_rx_seq_fv
  import ldg_pkg::*;
#(
    parameter int LANES = 4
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

    // Any stream of checked rows
    input logic                              i_valid,
    input logic                              i_sof_valid,
    input vc_t                               i_sof_vc,
    input logic                              i_sof_first,
    input logic                              i_sof_bcast,
    input seq_t                              i_sof_seq,
    input logic                              i_sof_good,
    input logic      [$clog2(LANES + 1)-1:0] i_count,
    input word_t     [            LANES-1:0] i_data,
    input logic                              i_end_valid,
    input end_kind_e                         i_end_kind,
    input logic                              i_crc_good,
    input logic                              i_damaged,

    // Store unit and transmitter
    input logic    i_resetting,
    input logic    i_start_blocked,
    input logic    i_ack_taken,
    input logic    i_nack_taken,
    input logic    i_fct_taken,
    input credit_t i_credit_limit
);

  logic      storing;
  logic      cut;
  logic      start;
  logic      row;
  logic      drop;
  logic      accept;
  logic      bcast;
  seq_t      expected;
  logic      ack_due;
  logic      recovering;
  logic      recovery_start;
  recovery_t recovery;
  logic      recovery_timeout;
  logic      ack_request;
  seq_t      ack_seq;
  logic      nack_request;
  seq_t      nack_seq;
  logic      started_r = 1'b0;
  logic      delivered;
  logic      sof_in;
  logic      end_in;
  seq_t      handed_r;
  seq_t      sof_seq_r;
  logic      taken_r;
  seq_t      frame_seq;
  logic      taken;

  /* verilator lint_off PINCONNECTEMPTY */
  ldg_link_rx_seq #(
      .LANES(LANES)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_valid(i_valid),
      .i_sof_valid(i_sof_valid),
      .i_sof_vc(i_sof_vc),
      .i_sof_first(i_sof_first),
      .i_sof_bcast(i_sof_bcast),
      .i_sof_seq(i_sof_seq),
      .i_sof_good(i_sof_good),
      .i_count(i_count),
      .i_data(i_data),
      .i_end_valid(i_end_valid),
      .i_end_kind(i_end_kind),
      .i_crc_good(i_crc_good),
      .i_damaged(i_damaged),
      .i_resetting(i_resetting),
      .i_start_blocked(i_start_blocked),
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
      .o_bc_valid(),
      .o_bc_channel(),
      .o_bc_data(),
      .o_crc8_error(),
      .o_crc16_error()
  );

  // Request unit, which turns E into the ACK and NACK numbers
  // The proof script reads it alone at VCS=1 with SYNTHESIS defined, because its
  // handshake assertions use |=>, which Yosys does not read.
  ldg_link_rx_request u_request (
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
      .o_ack_request(ack_request),
      .o_ack_seq(ack_seq),
      .i_ack_taken(i_ack_taken),
      .o_nack_request(nack_request),
      .o_nack_seq(nack_seq),
      .o_nack_recovery(),
      .i_nack_taken(i_nack_taken),
      .o_fct_request(),
      .o_fct_vc(),
      .o_fct_limit(),
      .i_fct_taken(i_fct_taken),
      .i_credit_limit(i_credit_limit)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset, and take nothing that was not requested
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_ack_taken || ack_request);
    assume (!i_nack_taken || nack_request);
  end

  // A row reaches the unit unless a link reset is under way
  assign delivered = i_valid && !i_resetting && !i_link_reset;
  assign sof_in = delivered && i_sof_valid;
  assign end_in = delivered && i_end_valid;

  // The frame being received, and whether the unit took it for storing
  assign frame_seq = sof_in ? i_sof_seq : sof_seq_r;
  assign taken = sof_in ? start : taken_r;

  // Shadow of the frames handed on since the last reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      handed_r  <= '0;
      sof_seq_r <= '0;
      taken_r   <= 1'b0;
    end else begin
      if (accept) begin
        handed_r <= handed_r + seq_t'(1);
      end
      sof_seq_r <= frame_seq;
      taken_r   <= taken && !drop && !end_in;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // A frame is handed on once, at its own END, and only as the next number
      a_whole_frame : assert (!accept || (taken && end_in));
      a_next_in_sequence : assert (!accept || frame_seq == handed_r);

      // ACK and NACK never name a number past the frames handed on
      a_ack_covered : assert (!ack_request || ack_seq == handed_r);
      a_nack_covered : assert (!nack_request || nack_seq == handed_r);

      // Rows go to the store only for a frame taken as the next number
      a_start_in_sequence : assert (!start || (sof_in && i_sof_seq == handed_r));
      a_rows_in_frame : assert (!(row || drop) || taken);
      a_cut_in_frame : assert (!cut || (sof_in && taken_r));
    end
  end

endmodule
