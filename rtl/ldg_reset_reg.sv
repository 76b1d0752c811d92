// Registered reset input

module ldg_reset_reg (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic rst_n_r;

  // Sample the port once, so the domain's reset tree and port closing start at a flop
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign o_rst_n = rst_n_r;

`ifndef SYNTHESIS
  // The internal reset follows the port one cycle later
  a_one_cycle :
  assert property (@(posedge i_clk) ##1 o_rst_n == $past(i_rst_n))
  else $error("internal reset does not follow the port by one cycle");
`endif

endmodule
