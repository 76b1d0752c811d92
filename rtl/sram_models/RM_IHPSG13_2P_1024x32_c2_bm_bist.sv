// Simulation model of RM_IHPSG13_2P_1024x32_c2_bm_bist

// Simulation only, written for this project. Synthesis and layout use the
// PDK's macro. The array is named memory so that testbenches can flip bits
// in it. Timing and the BIST port are not modelled.

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 9:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 9:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  logic [31:0] memory[1024];

  logic [31:0] a_dout_r;

  // Port A: masked write, read, or write-through
  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN) begin
        a_dout_r <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end
    end else if (A_MEN && A_REN) begin
      a_dout_r <= memory[A_ADDR];
    end
  end

  assign A_DOUT = a_dout_r;

  // Port A: BIST is not modelled
  always @(posedge A_CLK) begin
    if (A_BIST_EN) begin
      $error("%m: BIST mode is not modelled");
    end
  end

  logic [31:0] b_dout_r;

  // Port B: masked write, read, or write-through
  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      if (B_REN) begin
        b_dout_r <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      end
    end else if (B_MEN && B_REN) begin
      b_dout_r <= memory[B_ADDR];
    end
  end

  assign B_DOUT = b_dout_r;

  // Port B: BIST is not modelled
  always @(posedge B_CLK) begin
    if (B_BIST_EN) begin
      $error("%m: BIST mode is not modelled");
    end
  end

endmodule
