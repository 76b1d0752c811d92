// Multi-lane word gearbox FIFO

module ldg_mlane_gearbox #(
    parameter int WIDTH = 35,
    parameter int DEPTH = 32,
    parameter int IN_WORDS = 6,
    parameter int OUT_WORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [$clog2(IN_WORDS+1)-1:0] i_push_count,
    input logic [IN_WORDS-1:0][WIDTH-1:0] i_push_words,

    input logic [$clog2(OUT_WORDS+1)-1:0] i_pop_count,
    output logic [OUT_WORDS-1:0][WIDTH-1:0] o_head_words,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int PUSH_BITS = $clog2(IN_WORDS + 1);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [PTR_BITS-1:0] wr_ptr_r;
  logic [PTR_BITS-1:0] rd_ptr_r;
  logic [COUNT_BITS-1:0] count_r;

  // Write several words at the tail
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int slot = 0; slot < IN_WORDS; slot++) begin
        if (PUSH_BITS'(slot) < i_push_count && PTR_BITS'(wr_ptr_r + PTR_BITS'(slot)) == PTR_BITS'(entry)) begin
          memory[entry] <= i_push_words[slot];
        end
      end
    end
  end

  // Read a window at the head
  always_comb begin
    for (int slot = 0; slot < OUT_WORDS; slot++) begin
      o_head_words[slot] = memory[PTR_BITS'(rd_ptr_r+PTR_BITS'(slot))];
    end
  end

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= PTR_BITS'(wr_ptr_r + PTR_BITS'(i_push_count));
      rd_ptr_r <= PTR_BITS'(rd_ptr_r + PTR_BITS'(i_pop_count));
      count_r  <= COUNT_BITS'(count_r + COUNT_BITS'(i_push_count) - COUNT_BITS'(i_pop_count));
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (DEPTH == (1 << PTR_BITS))
    else $error("gearbox depth must be a power of two");
    assert (DEPTH >= IN_WORDS + OUT_WORDS)
    else $error("gearbox too shallow");
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_BITS'(i_pop_count) <= count_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + COUNT_BITS'(i_push_count) - COUNT_BITS'(i_pop_count) <= COUNT_BITS'(DEPTH));
`endif

endmodule
