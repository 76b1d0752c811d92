// Transmit credit proof harness

module ldg_link_tx_credit_fv
  import ldg_pkg::*;
#(
    parameter int VCS = 2,
    parameter int REGION_ROWS = 1024
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_link_reset,
    input logic [    5:0] i_frame_charge_rows,
    input fct_t [VCS-1:0] i_rx_fct,
    input logic           i_reserve_valid,
    input vc_t            i_reserve_vc,
    input logic [    5:0] i_reserve_rows,
    input logic           i_refund_valid,
    input vc_t            i_refund_vc,
    input logic [    5:0] i_refund_rows
);

  logic    [VCS-1:0] credit_ok;
  logic              started_r = 1'b0;
  logic    [    5:0] frame_charge_r;
  logic              in_reset;
  logic    [    1:0] open_count_r     [VCS];
  logic    [    5:0] oldest_rows_r    [VCS];
  logic    [    5:0] newest_rows_r    [VCS];
  logic    [    6:0] open_rows_r      [VCS];
  credit_t           charged_r        [VCS];
  credit_t           limit_r          [VCS];

  ldg_link_tx_credit #(
      .VCS(VCS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_link_reset      (i_link_reset),
      .i_frame_charge_rows(i_frame_charge_rows),
      .i_rx_fct          (i_rx_fct),
      .i_reserve_valid   (i_reserve_valid),
      .i_reserve_vc      (i_reserve_vc),
      .i_reserve_rows    (i_reserve_rows),
      .i_refund_valid    (i_refund_valid),
      .i_refund_vc       (i_refund_vc),
      .i_refund_rows     (i_refund_rows),
      .o_credit_ok       (credit_ok)
  );

  assign in_reset = !i_rst_n || i_link_reset;

  // Start in reset, with one frame charge chosen at the start
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      frame_charge_r <= i_frame_charge_rows;
    end
  end

  // Track each VC's open frames, its charges and the advertised limit
  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      logic reserve;
      logic refund;
      reserve = i_reserve_valid && i_reserve_vc == vc_t'(vc);
      refund  = i_refund_valid && i_refund_vc == vc_t'(vc);
      if (in_reset) begin
        open_count_r[vc] <= '0;
        oldest_rows_r[vc] <= '0;
        newest_rows_r[vc] <= '0;
        open_rows_r[vc] <= '0;
        charged_r[vc] <= '0;
        limit_r[vc] <= '0;
      end else begin
        if (i_rx_fct[vc].valid) begin
          limit_r[vc] <= i_rx_fct[vc].limit;
        end
        charged_r[vc] <= charged_r[vc] + (reserve ? credit_t'(i_reserve_rows) : '0) -
            (refund ? credit_t'(i_refund_rows) : '0);
        open_count_r[vc] <= open_count_r[vc] + 2'(reserve) - 2'(refund);
        open_rows_r[vc] <= open_rows_r[vc] + (reserve ? 7'(i_reserve_rows) : '0) -
            (refund ? 7'(oldest_rows_r[vc]) : '0);

        // Keep the rows of the oldest open frame and of the newest
        if (reserve) begin
          newest_rows_r[vc] <= i_reserve_rows;
        end
        if (refund && open_count_r[vc] == 2'd2) begin
          oldest_rows_r[vc] <= newest_rows_r[vc];
        end else if (reserve && (open_count_r[vc] == 2'd0 || (refund && open_count_r[vc] == 2'd1))) begin
          oldest_rows_r[vc] <= i_reserve_rows;
        end
      end
    end
  end

  // The scheduler takes a VC only with credit, with at most two frames of a
  // VC open, and refunds part of the oldest open frame at its end. A frame
  // reserves the frame limit and one row for the error end of its packet, so
  // the charge is at least two rows. The receiver's limit only moves forward,
  // never more than its region ahead of the rows sent.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_frame_charge_rows == (started_r ? frame_charge_r : i_frame_charge_rows));
    assume (i_frame_charge_rows >= 6'd2);
    assume (int'(i_reserve_vc) < VCS);
    assume (int'(i_refund_vc) < VCS);
    if (i_reserve_valid) begin
      assume (credit_ok[i_reserve_vc] && open_count_r[i_reserve_vc] != 2'd2);
      assume (i_reserve_rows != '0 && i_reserve_rows <= i_frame_charge_rows);
    end
    if (i_refund_valid) begin
      assume (open_count_r[i_refund_vc] != 2'd0);
      assume (i_refund_rows < oldest_rows_r[i_refund_vc]);
    end
    for (int vc = 0; vc < VCS; vc++) begin
      if (i_rx_fct[vc].valid) begin
        assume (credit_t'(i_rx_fct[vc].limit - limit_r[vc]) <= credit_t'(REGION_ROWS));
        assume (credit_t'(i_rx_fct[vc].limit - charged_r[vc] + credit_t'(open_rows_r[vc])) <=
                credit_t'(REGION_ROWS));
        assume (credit_t'(i_rx_fct[vc].limit - charged_r[vc]) <= credit_t'(REGION_ROWS));
      end
    end
  end

  // Credit never goes negative or past the region, and a VC that may start a
  // frame has room for a full one
  for (genvar vc = 0; vc < VCS; vc++) begin : g_check
    credit_t available;
    credit_t held;

    assign available = limit_r[vc] - charged_r[vc];
    assign held = available + credit_t'(open_rows_r[vc]);

    always_comb begin
      if (started_r && !in_reset) begin
        a_open :
        assert (open_count_r[vc] != 2'd3 && open_rows_r[vc] ==
                         (open_count_r[vc] != 2'd0 ? 7'(oldest_rows_r[vc]) : '0) +
                         (open_count_r[vc] == 2'd2 ? 7'(newest_rows_r[vc]) : '0));
        a_charged : assert (u_dut.charged_r[vc] == charged_r[vc]);
        a_limit : assert (u_dut.limit_r[vc] == limit_r[vc]);
        a_in_region : assert (available <= held && held <= credit_t'(REGION_ROWS));
        a_room : assert (!credit_ok[vc] || available >= credit_t'(i_frame_charge_rows));
      end
    end
  end

endmodule
