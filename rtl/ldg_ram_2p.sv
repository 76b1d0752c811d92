// Two-port RAM

// Up to FLOP_LIMIT_BITS the storage is a flop array named memory, written in
// the write clock domain and read into a register in the read clock domain.
// Above it the storage is a grid of IHP SG13G2 two-port macros, port A writing
// and port B reading, at g_macro.g_row[r].g_column[c].g_shape.u_macro, each
// with its array named memory in the simulation model. Word address a sits in
// row a / MACRO_DEPTH at macro address a % MACRO_DEPTH, and bit b in column b
// / MACRO_WIDTH at macro bit b % MACRO_WIDTH. Testbenches inject errors
// through these paths. A read of a word in the same cycle as its write returns
// an undefined value.

module ldg_ram_2p #(
    parameter int WORDS = 1024,
    parameter int WIDTH = 39
) (
    input  logic                     i_wr_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(WORDS)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_clk,
    input  logic                     i_rd_en,
    input  logic [$clog2(WORDS)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int ADDR_BITS = $clog2(WORDS);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (WORDS * WIDTH > FLOP_LIMIT_BITS);

  // Macro shape
  localparam int MACRO_WIDTH = 32;
  localparam int MACRO_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
  localparam int MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flop

    logic [WIDTH-1:0] memory[WORDS];
    logic [WIDTH-1:0] rd_data_r;

    // Write
    always_ff @(posedge i_wr_clk) begin
      if (i_wr_en) begin
        memory[i_wr_addr] <= i_wr_data;
      end
    end

    // Read and hold
    always_ff @(posedge i_rd_clk) begin
      if (i_rd_en) begin
        rd_data_r <= memory[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro

    logic [MACRO_ADDR_BITS-1:0] write_addr;
    logic [MACRO_ADDR_BITS-1:0] read_addr;
    logic [       ROW_BITS-1:0] write_row;
    logic [       ROW_BITS-1:0] read_row;
    logic [       ROW_BITS-1:0] read_row_r;
    logic [   PADDED_WIDTH-1:0] padded_wr_data;
    logic [   PADDED_WIDTH-1:0] row_rd_data    [ROWS];

    // Split the addresses
    if (ROWS > 1) begin : g_rows
      assign write_addr = i_wr_addr[MACRO_ADDR_BITS-1:0];
      assign read_addr  = i_rd_addr[MACRO_ADDR_BITS-1:0];
      assign write_row  = i_wr_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      assign read_row   = i_rd_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
    end else begin : g_one_row
      assign write_addr = MACRO_ADDR_BITS'(i_wr_addr);
      assign read_addr  = MACRO_ADDR_BITS'(i_rd_addr);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign padded_wr_data = PADDED_WIDTH'(i_wr_data);

    // Remember the row of the last read for the output mux
    always_ff @(posedge i_rd_clk) begin
      if (i_rd_en) begin
        read_row_r <= read_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = i_wr_en && (write_row == ROW_BITS'(r));
      assign read_enable  = i_rd_en && (read_row == ROW_BITS'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;

        assign din = padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        // Instantiate the macro of this depth
        if (MACRO_DEPTH == 256) begin : g_shape
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (i_wr_clk),
              .A_MEN      (write_enable),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (write_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_rd_clk),
              .B_MEN      (read_enable),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (read_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512) begin : g_shape
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (i_wr_clk),
              .A_MEN      (write_enable),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (write_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_rd_clk),
              .B_MEN      (read_enable),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (read_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_shape
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (i_wr_clk),
              .A_MEN      (write_enable),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (write_addr),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_rd_clk),
              .B_MEN      (read_enable),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (read_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end

    // Select the row that was read
    assign o_rd_data = row_rd_data[read_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Addresses inside the array
  a_wr_addr_range :
  assert property (@(posedge i_wr_clk) i_wr_en |-> 32'(i_wr_addr) < WORDS)
  else $error("write address %0d past the last word", i_wr_addr);

  a_rd_addr_range :
  assert property (@(posedge i_rd_clk) i_rd_en |-> 32'(i_rd_addr) < WORDS)
  else $error("read address %0d past the last word", i_rd_addr);
`endif

endmodule
