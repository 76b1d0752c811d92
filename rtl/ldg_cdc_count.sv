// Counter crossing

module ldg_cdc_count #(
    parameter int WIDTH = 12
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic [WIDTH-1:0] i_src_count,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic [WIDTH-1:0] o_dst_count
);

  logic [WIDTH-1:0] src_gray_r;
  logic [WIDTH-1:0] dst_gray;
  logic [WIDTH-1:0] dst_binary;
  logic [WIDTH-1:0] dst_count_r;

  // Register the Gray code in the source domain
  // The Gray register follows i_src_count every cycle and goes to zero with
  // i_src_rst_n. A caller whose pointer must not move on a reset of its
  // domain keeps both its counter and this i_src_rst_n out of that reset.
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_gray_r <= '0;
    end else begin
      src_gray_r <= i_src_count ^ (i_src_count >> 1);
    end
  end

  // Synchronize
  ldg_sync #(
      .WIDTH(WIDTH),
      .STAGES(2),
      .RESET_VALUE('0)
  ) u_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_data (src_gray_r),
      .o_data (dst_gray)
  );

  // Convert back to binary
  always_comb begin
    dst_binary[WIDTH-1] = dst_gray[WIDTH-1];
    for (int b = WIDTH - 2; b >= 0; b--) begin
      dst_binary[b] = dst_binary[b+1] ^ dst_gray[b];
    end
  end

  // Register the result
  // After a destination reset the output restarts at zero and then jumps to
  // the source count once the synchronizer has filled.
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_count_r <= '0;
    end else begin
      dst_count_r <= dst_binary;
    end
  end

  assign o_dst_count = dst_count_r;

`ifndef SYNTHESIS
  // Caller moves the counter by at most one per cycle
  a_count_step :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) (i_src_count == $past(
      i_src_count
  )) || (i_src_count == $past(
      i_src_count
  ) + 1'b1))
  else $error("source count moved by more than one");

  // Gray register changes one bit at a time
  a_gray_one_bit :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) $past(
      i_src_rst_n
  ) |-> $countones(
      src_gray_r ^ $past(src_gray_r)
  ) <= 1)
  else $error("Gray register moved by more than one bit");
`endif

endmodule
