// Flop synchronizer

module ldg_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage_r[STAGES];

  // Shift through the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        stage_r[s] <= RESET_VALUE;
      end
    end else begin
      stage_r[0] <= i_data;
      for (int s = 1; s < STAGES; s++) begin
        stage_r[s] <= stage_r[s-1];
      end
    end
  end

  assign o_data = stage_r[STAGES-1];

  // Parameter checks
  if (STAGES < 2) begin : g_stages_check
    $error("ldg_sync needs at least two stages");
  end

endmodule
