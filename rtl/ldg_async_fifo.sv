// Asynchronous FIFO

// Pointers are Gray-coded and cross through ldg_sync. The pointer registers
// are cleared only while both sides are in reset, so a reset of one side
// alone keeps the contents: the reset side refuses transfers while in reset
// and carries on from the same pointers afterwards, and the other side goes
// on as before. Both resets must overlap by at least STAGES + 2 cycles of
// the slower clock to empty the FIFO, as they do at power-up. A reset that
// starts or ends while the other side is in reset, with a shorter overlap,
// can clear one pointer only and corrupt the FIFO, so the reset controller
// must avoid it.

module ldg_async_fifo #(
    parameter int WIDTH = 72,
    parameter int DEPTH_LOG2 = 2
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data
);

  localparam int STAGES = 2;
  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int POINTER_BITS = DEPTH_LOG2 + 1;

  typedef logic [POINTER_BITS-1:0] pointer_t;

  logic     [WIDTH-1:0] memory            [DEPTH];

  logic                 wr_other_in_reset;
  logic                 wr_clear;
  pointer_t             wr_binary_r;
  pointer_t             wr_binary_nxt;
  pointer_t             wr_gray_r;
  pointer_t             wr_rd_gray;
  logic                 wr_full;
  logic                 wr_push;

  logic                 rd_other_in_reset;
  logic                 rd_clear;
  pointer_t             rd_binary_r;
  pointer_t             rd_binary_nxt;
  pointer_t             rd_gray_r;
  pointer_t             rd_wr_gray;
  logic                 rd_empty;
  logic                 rd_pop;

  // Write side

  // See whether the read side is in reset
  ldg_sync #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(1'b0)
  ) u_wr_reset_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(1'b1),
      .i_data (!i_rd_rst_n),
      .o_data (wr_other_in_reset)
  );

  assign wr_clear = !i_wr_rst_n && wr_other_in_reset;

  ldg_sync #(
      .WIDTH(POINTER_BITS),
      .STAGES(STAGES),
      .RESET_VALUE('0)
  ) u_rd_pointer_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(!wr_clear),
      .i_data (rd_gray_r),
      .o_data (wr_rd_gray)
  );

  // Full when the pointers differ in the top two Gray bits only
  assign wr_full = (wr_gray_r == {~wr_rd_gray[POINTER_BITS-1-:2], wr_rd_gray[POINTER_BITS-3:0]});
  assign o_wr_ready = i_wr_rst_n && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_binary_nxt = wr_binary_r + pointer_t'(wr_push);

  // Advance the write pointer
  always_ff @(posedge i_wr_clk) begin
    if (wr_clear) begin
      wr_binary_r <= '0;
      wr_gray_r   <= '0;
    end else begin
      wr_binary_r <= wr_binary_nxt;
      wr_gray_r   <= wr_binary_nxt ^ (wr_binary_nxt >> 1);
    end
  end

  // Write the entry
  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      memory[wr_binary_r[DEPTH_LOG2-1:0]] <= i_wr_data;
    end
  end

  // Read side

  // See whether the write side is in reset
  ldg_sync #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(1'b0)
  ) u_rd_reset_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(1'b1),
      .i_data (!i_wr_rst_n),
      .o_data (rd_other_in_reset)
  );

  assign rd_clear = !i_rd_rst_n && rd_other_in_reset;

  ldg_sync #(
      .WIDTH(POINTER_BITS),
      .STAGES(STAGES),
      .RESET_VALUE('0)
  ) u_wr_pointer_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(!rd_clear),
      .i_data (wr_gray_r),
      .o_data (rd_wr_gray)
  );

  assign rd_empty = (rd_gray_r == rd_wr_gray);
  assign o_rd_valid = i_rd_rst_n && !rd_empty;
  assign o_rd_data = memory[rd_binary_r[DEPTH_LOG2-1:0]];
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign rd_binary_nxt = rd_binary_r + pointer_t'(rd_pop);

  // Advance the read pointer
  always_ff @(posedge i_rd_clk) begin
    if (rd_clear) begin
      rd_binary_r <= '0;
      rd_gray_r   <= '0;
    end else begin
      rd_binary_r <= rd_binary_nxt;
      rd_gray_r   <= rd_binary_nxt ^ (rd_binary_nxt >> 1);
    end
  end

  // Parameter checks
  if (DEPTH_LOG2 < 1) begin : g_depth_check
    $error("ldg_async_fifo needs DEPTH_LOG2 of at least 1");
  end

`ifndef SYNTHESIS
  // Write pointer moves one Gray bit at a time
  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (wr_clear) $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1)
  else $error("write Gray pointer moved by more than one bit");

  // Read pointer moves one Gray bit at a time
  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (rd_clear) $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1)
  else $error("read Gray pointer moved by more than one bit");

  // Presented entry holds until taken
  a_rd_hold :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ))
  else $error("read entry changed before it was taken");

  // No transfer while in reset
  a_wr_reset_closed :
  assert property (@(posedge i_wr_clk) !i_wr_rst_n |-> !o_wr_ready)
  else $error("write side ready in reset");

  a_rd_reset_closed :
  assert property (@(posedge i_rd_clk) !i_rd_rst_n |-> !o_rd_valid)
  else $error("read side valid in reset");
`endif

endmodule
