// Asynchronous FIFO proof harness

module ldg_async_fifo_fv #(
    parameter int WIDTH = 4,
    parameter int DEPTH_LOG2 = 2,
    parameter bit LATE_RESETS = 1'b0
) (
    input logic i_wr_clk,
    input logic i_wr_rst_n,
    input logic i_wr_valid,
    input logic i_rd_clk,
    input logic i_rd_rst_n,
    input logic i_rd_ready
);

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [      1:0] wr_edges_r = '0;
  logic [      1:0] rd_edges_r = '0;
  logic             started;
  logic [WIDTH-1:0] written_r = '0;
  logic [WIDTH-1:0] read_r = '0;
  logic [WIDTH-1:0] last_read_r = '1;

  // Each write carries its own sequence number
  ldg_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (written_r),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data)
  );

  // Hold both resets over two edges of each clock at power-up
  always_ff @(posedge i_wr_clk) begin
    if (!wr_edges_r[1]) begin
      wr_edges_r <= wr_edges_r + 2'd1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!rd_edges_r[1]) begin
      rd_edges_r <= rd_edges_r + 2'd1;
    end
  end

  assign started = wr_edges_r[1] && rd_edges_r[1];

  // Allow a reset of either side at any time later, or none
  always_comb begin
    if (!started) begin
      assume (!i_wr_rst_n && !i_rd_rst_n);
    end else if (!LATE_RESETS) begin
      assume (i_wr_rst_n && i_rd_rst_n);
    end
  end

  // Count what goes in and what comes out
  always_ff @(posedge i_wr_clk) begin
    if (i_wr_valid && wr_ready) begin
      written_r <= written_r + 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (rd_valid && i_rd_ready) begin
      read_r <= read_r + 1'b1;
      last_read_r <= rd_data;
    end
  end

  always_comb begin
    if (started && !LATE_RESETS) begin
      // Entries leave in order, none lost and none twice
      if (rd_valid) begin
        a_in_order : assert (rd_data == read_r);
      end
      a_depth : assert (WIDTH'(written_r - read_r) <= WIDTH'(2 ** DEPTH_LOG2));
    end

    // Entries leave in order and none twice, across resets of either side
    if (rd_valid) begin
      a_newer : assert (WIDTH'(rd_data - last_read_r - 1'b1) < WIDTH'(2 ** (WIDTH - 1)));
      a_written : assert (WIDTH'(written_r - rd_data - 1'b1) < WIDTH'(2 ** (WIDTH - 1)));
    end

    // No transfer while in reset
    if (!i_wr_rst_n) begin
      a_write_closed : assert (!wr_ready);
    end
    if (!i_rd_rst_n) begin
      a_read_closed : assert (!rd_valid);
    end
  end

endmodule
