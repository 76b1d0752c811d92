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

  localparam int OPEN_FRAMES = 3;
  localparam int COUNT_BITS = $clog2(OPEN_FRAMES + 1);

  logic    [VCS-1:0]                           credit_ok;
  logic                                        started_r = 1'b0;
  logic    [    5:0]                           frame_charge_r;
  logic                                        in_reset;
  logic    [VCS-1:0][ COUNT_BITS-1:0]          open_count_r;
  logic    [VCS-1:0][OPEN_FRAMES-1:0][    5:0] open_queue_r;
  logic    [VCS-1:0][OPEN_FRAMES-1:0][    5:0] open_queue_nxt;
  logic    [VCS-1:0][            7:0]          open_rows_r;
  credit_t [VCS-1:0]                           charged_r;
  credit_t [VCS-1:0]                           limit_r;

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

  // Queue each VC's open frames until their refunds
  // A VC's frames end in order, so a refund closes its oldest open frame.
  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      logic reserve;
      logic refund;
      logic [COUNT_BITS-1:0] kept;
      reserve = i_reserve_valid && i_reserve_vc == vc_t'(vc);
      refund = i_refund_valid && i_refund_vc == vc_t'(vc);
      kept = open_count_r[vc] - COUNT_BITS'(refund);
      for (int slot = 0; slot < OPEN_FRAMES; slot++) begin
        // Move up behind a closed frame and add a new one at the back
        if (refund && slot < OPEN_FRAMES - 1) begin
          open_queue_nxt[vc][slot] = open_queue_r[vc][slot+1];
        end else begin
          open_queue_nxt[vc][slot] = open_queue_r[vc][slot];
        end
        if (reserve && kept == COUNT_BITS'(slot)) begin
          open_queue_nxt[vc][slot] = i_reserve_rows;
        end
      end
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
        open_queue_r[vc] <= '0;
        open_rows_r[vc] <= '0;
        charged_r[vc] <= '0;
        limit_r[vc] <= '0;
      end else begin
        if (i_rx_fct[vc].valid) begin
          limit_r[vc] <= i_rx_fct[vc].limit;
        end
        charged_r[vc] <= charged_r[vc] + (reserve ? credit_t'(i_reserve_rows) : '0) -
            (refund ? credit_t'(i_refund_rows) : '0);
        open_count_r[vc] <= open_count_r[vc] + COUNT_BITS'(reserve) - COUNT_BITS'(refund);
        open_queue_r[vc] <= open_queue_nxt[vc];
        open_rows_r[vc] <= open_rows_r[vc] + (reserve ? 8'(i_reserve_rows) : '0) -
            (refund ? 8'(open_queue_r[vc][0]) : '0);
      end
    end
  end

  // The scheduler takes a VC only with credit, and the return stage refunds
  // the oldest open frame of a VC, from nothing up to its whole reservation. A
  // frame is refunded three cycles after the issue of its last row, or of its
  // first row when that row is dropped, and one row issues per cycle, so a VC
  // has at most three frames open and takes a fourth only in the cycle of a
  // refund. A frame reserves the frame limit and one row for the error end of
  // its packet, so the charge is at least two rows. The receiver's limit only
  // moves forward, never more than its region ahead of the rows sent.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_frame_charge_rows == (started_r ? frame_charge_r : i_frame_charge_rows));
    assume (i_frame_charge_rows >= 6'd2);
    assume (int'(i_reserve_vc) < VCS);
    assume (int'(i_refund_vc) < VCS);
    if (i_reserve_valid) begin
      assume (credit_ok[i_reserve_vc]);
      assume (open_count_r[i_reserve_vc] != COUNT_BITS'(OPEN_FRAMES) ||
              (i_refund_valid && i_refund_vc == i_reserve_vc));
      assume (i_reserve_rows != '0 && i_reserve_rows <= i_frame_charge_rows);
    end
    if (i_refund_valid) begin
      assume (open_count_r[i_refund_vc] != '0);
      assume (i_refund_rows <= open_queue_r[i_refund_vc][0]);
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
        assert (open_rows_r[vc] ==
                (open_count_r[vc] > 2'd0 ? 8'(open_queue_r[vc][0]) : '0) +
                (open_count_r[vc] > 2'd1 ? 8'(open_queue_r[vc][1]) : '0) +
                (open_count_r[vc] > 2'd2 ? 8'(open_queue_r[vc][2]) : '0));
        a_charged : assert (u_dut.charged_r[vc] == charged_r[vc]);
        a_limit : assert (u_dut.limit_r[vc] == limit_r[vc]);
        a_in_region : assert (available <= held && held <= credit_t'(REGION_ROWS));
        a_room : assert (!credit_ok[vc] || available >= credit_t'(i_frame_charge_rows));
      end
    end
  end

endmodule
