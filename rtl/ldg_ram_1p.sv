// One-port RAM

// Up to FLOP_LIMIT_BITS the storage is a flop array named memory. Above it the
// storage is a grid of IHP SG13G2 one-port macros at
// g_macro.g_row[r].g_column[c].g_shape.u_macro, each with its array named
// memory in the simulation model. Word address a sits in row a / MACRO_DEPTH
// at macro address a % MACRO_DEPTH, and bit b in column b / MACRO_WIDTH at
// macro bit b % MACRO_WIDTH. Testbenches inject errors through these paths.

module ldg_ram_1p #(
    parameter int WORDS = 256,
    parameter int WIDTH = 39
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(WORDS)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_BITS = $clog2(WORDS);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (WORDS * WIDTH > FLOP_LIMIT_BITS);

  // Macro shape
  localparam int MACRO_WIDTH = (WIDTH <= 32) ? 32 : 64;
  localparam int MACRO_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
  localparam int MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flop

    logic [WIDTH-1:0] memory  [WORDS];
    logic [WIDTH-1:0] rdata_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        memory[i_addr] <= i_wdata;
      end
    end

    // Read and hold
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= memory[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    logic [MACRO_ADDR_BITS-1:0] macro_addr;
    logic [       ROW_BITS-1:0] row_select;
    logic [       ROW_BITS-1:0] read_row_r;
    logic [   PADDED_WIDTH-1:0] padded_wdata;
    logic [   PADDED_WIDTH-1:0] row_rdata    [ROWS];

    // Split the address
    if (ROWS > 1) begin : g_rows
      assign macro_addr = i_addr[MACRO_ADDR_BITS-1:0];
      assign row_select = i_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_BITS'(i_addr);
      assign row_select = '0;
    end

    assign padded_wdata = PADDED_WIDTH'(i_wdata);

    // Remember the row of the last read for the output mux
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row_select;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = i_en && (row_select == ROW_BITS'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;

        assign din = padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        // Instantiate the macro of this shape
        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_shape
          RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_enable),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 256) begin : g_shape
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_enable),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_shape
          RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_enable),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512) begin : g_shape
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_enable),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WIDTH == 32) begin : g_shape
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_enable),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_shape
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_enable),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end

    // Select the row that was read
    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Address inside the array
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < WORDS)
  else $error("address %0d past the last word", i_addr);
`endif

endmodule
