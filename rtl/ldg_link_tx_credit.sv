// Transmit credit per VC

module ldg_link_tx_credit
  import ldg_pkg::*;
#(
    parameter int VCS = 4
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_link_reset,
    input  logic [    5:0] i_frame_charge_rows,
    input  fct_t [VCS-1:0] i_rx_fct,
    input  logic           i_reserve_valid,
    input  vc_t            i_reserve_vc,
    input  logic [    5:0] i_reserve_rows,
    input  logic           i_refund_valid,
    input  vc_t            i_refund_vc,
    input  logic [    5:0] i_refund_rows,
    output logic [VCS-1:0] o_credit_ok
);

  credit_t [VCS-1:0] limit_r;
  credit_t [VCS-1:0] charged_r;
  credit_t [VCS-1:0] available;
  logic [VCS-1:0] ok_r;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
    credit_t add;
    credit_t sub;

    // Reserve a full frame at its start and give back the unused rows at its end
    assign add = (i_reserve_valid && (i_reserve_vc == vc_t'(vc))) ? credit_t'(i_reserve_rows) : '0;
    assign sub = (i_refund_valid && (i_refund_vc == vc_t'(vc))) ? credit_t'(i_refund_rows) : '0;
    assign available[vc] = limit_r[vc] - charged_r[vc];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_link_reset) begin
        limit_r[vc] <= '0;
        charged_r[vc] <= '0;
        ok_r[vc] <= 1'b0;
      end else begin
        if (i_rx_fct[vc].valid) begin
          limit_r[vc] <= i_rx_fct[vc].limit;
        end
        charged_r[vc] <= charged_r[vc] + add - sub;
        // Count this cycle's reservation, so that a VC can be taken again in the next cycle
        ok_r[vc] <= available[vc] >= add + credit_t'(i_frame_charge_rows);
      end
    end
  end

  assign o_credit_ok = ok_r;

`ifndef SYNTHESIS
  // Keep the frame charge that the credit flags were formed with
  logic [5:0] frame_charge_last_r;

  always_ff @(posedge i_clk) begin
    frame_charge_last_r <= i_frame_charge_rows;
  end

  // Charges never pass the advertised limit
  for (genvar vc = 0; vc < VCS; vc++) begin : g_check
    a_credit_positive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
        available[vc] < credit_t'(1 << (CREDIT_BITS - 1)))
    else $error("VC %0d charged past its credit limit", vc);

    // A VC that may start a frame has room for its whole charge
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
        !ok_r[vc] || available[vc] >= credit_t'(frame_charge_last_r))
    else $error("VC %0d may start a frame with %0d rows of credit", vc, available[vc]);
  end
`endif

endmodule
