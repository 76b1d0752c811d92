// Retry buffer

module ldg_retry_buf
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_en,
    input  logic  [SLOT_BITS-1:0] i_wr_slot,
    input  logic  [          5:0] i_wr_row,
    input  word_t [    LANES-1:0] i_wr_data,
    input  logic                  i_rd_en,
    input  logic  [SLOT_BITS-1:0] i_rd_slot,
    input  logic  [          5:0] i_rd_row,
    output logic                  o_rd_valid,
    output word_t [    LANES-1:0] o_rd_data,
    output logic                  o_rd_corrected,
    output logic                  o_rd_fail
);

  localparam int FRAME_ROWS = frame_rows(LANES);
  localparam int ROW_BITS = $clog2(FRAME_ROWS);
  localparam int ADDR_BITS = SLOT_BITS + ROW_BITS;
  localparam int WORDS = 1 << ADDR_BITS;
  localparam int CODE_BITS = secded_width(WORD_BITS);
  localparam int WIDTH = LANES * CODE_BITS;

  logic [ADDR_BITS-1:0] address;
  logic [WIDTH-1:0] write_code;
  logic [WIDTH-1:0] read_code;
  logic read_pending_r;
  logic [WIDTH-1:0] read_code_r;
  logic [LANES-1:0] word_corrected;
  logic [LANES-1:0] word_fail;
  word_t [LANES-1:0] decoded;
  logic valid_r;

  // Slots sit at a power-of-two row stride
  assign address = i_wr_en ? {i_wr_slot, i_wr_row[ROW_BITS-1:0]} : {i_rd_slot, i_rd_row[ROW_BITS-1:0]};

  // Encode each word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_encode
    ldg_secded_enc #(
        .DATA_BITS(WORD_BITS)
    ) u_enc (
        .i_data(i_wr_data[lane]),
        .o_code(write_code[lane*CODE_BITS+:CODE_BITS])
    );
  end

  ldg_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_wr_en || i_rd_en),
      .i_we   (i_wr_en),
      .i_addr (address),
      .i_wdata(write_code),
      .o_rdata(read_code)
  );

  // Register the RAM word ahead of the decoder
  // The macro's read access takes most of the cycle, so the decode runs in the
  // next one and feeds the transmitter's return stage directly.
  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      read_code_r <= read_code;
    end
  end

  // Decode each word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_decode
    ldg_secded_dec #(
        .DATA_BITS(WORD_BITS)
    ) u_dec (
        .i_code(read_code_r[lane*CODE_BITS+:CODE_BITS]),
        .o_data(decoded[lane]),
        .o_corrected(word_corrected[lane]),
        .o_uncorrectable(word_fail[lane])
    );
  end

  // Track the read through the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      read_pending_r <= i_rd_en && !i_wr_en;
      valid_r <= read_pending_r;
    end
  end

  assign o_rd_valid = valid_r;
  assign o_rd_data = decoded;
  assign o_rd_corrected = valid_r && (|word_corrected);
  assign o_rd_fail = valid_r && (|word_fail);

`ifndef SYNTHESIS
  // One access per cycle on the single port
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_rd_en))
  else $error("retry buffer read and write in the same cycle");

  a_write_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_row) < FRAME_ROWS)
  else $error("retry buffer write past the last row of a slot");

  a_read_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> 32'(i_rd_row) < FRAME_ROWS)
  else $error("retry buffer read past the last row of a slot");
`endif

endmodule
