// Receive buffer write queue

module ldg_link_rx_queue #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 4
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_flush,
    input  logic [                  1:0]            i_push,
    input  logic [                  1:0][WIDTH-1:0] i_push_data,
    output logic                                    o_valid,
    output logic [            WIDTH-1:0]            o_data,
    output logic [$clog2(DEPTH + 1)-1:0]            o_fill
);

  localparam int POINTER_BITS = $clog2(DEPTH);
  localparam int FILL_BITS = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [POINTER_BITS-1:0] write_pointer_r;
  logic [POINTER_BITS-1:0] read_pointer_r;
  logic [FILL_BITS-1:0] fill_r;
  logic pop;

  // Drain one entry every cycle
  assign pop = fill_r != '0;

  // Store up to two entries, the first at the write pointer
  always_ff @(posedge i_clk) begin
    if (i_push[0]) begin
      memory[write_pointer_r] <= i_push_data[0];
    end
    if (i_push[1]) begin
      memory[write_pointer_r+POINTER_BITS'(i_push[0])] <= i_push_data[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      fill_r <= '0;
    end else begin
      write_pointer_r <= write_pointer_r + POINTER_BITS'(i_push[0]) + POINTER_BITS'(i_push[1]);
      if (pop) begin
        read_pointer_r <= read_pointer_r + POINTER_BITS'(1);
      end
      fill_r <= fill_r + FILL_BITS'(i_push[0]) + FILL_BITS'(i_push[1]) - FILL_BITS'(pop);
    end
  end

  assign o_valid = pop;
  assign o_data  = memory[read_pointer_r];
  assign o_fill  = fill_r;

`ifndef SYNTHESIS
  // The second entry comes only with the first
  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push[1] |-> i_push[0])
  else $error("second queue entry without the first");

  // Never overflow
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      32'(fill_r) + 32'(i_push[0]) + 32'(i_push[1]) - 32'(pop) <= DEPTH)
  else $error("receive write queue overflow");
`endif

endmodule
