// Receive output FIFO

module ldg_vc_rx_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH_LOG2 = 2
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic                i_push,
    input  logic [   WIDTH-1:0] i_data,
    output logic [DEPTH_LOG2:0] o_count,
    output logic                o_valid,
    input  logic                i_pop,
    output logic [   WIDTH-1:0] o_data
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [DEPTH_LOG2-1:0] write_r;
  logic [DEPTH_LOG2-1:0] read_r;
  logic [DEPTH_LOG2:0] count_r;

  // Store the entry
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_r] <= i_data;
    end
  end

  // Move the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_r <= '0;
      read_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        write_r <= write_r + 1'b1;
      end
      if (i_pop) begin
        read_r <= read_r + 1'b1;
      end
      count_r <= count_r + (DEPTH_LOG2 + 1)'(i_push) - (DEPTH_LOG2 + 1)'(i_pop);
    end
  end

  assign o_count = count_r;
  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[read_r];

`ifndef SYNTHESIS
  // No push when full, no pop when empty
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_push |-> (count_r != (DEPTH_LOG2 + 1)'(DEPTH)) || i_pop)
  else $error("push into a full output FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> o_valid)
  else $error("pop from an empty output FIFO");
`endif

endmodule
