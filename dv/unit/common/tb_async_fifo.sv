// Asynchronous FIFO unit test

`timescale 1ns / 1ps

module tb_async_fifo #(
    parameter int WIDTH = 24,
    parameter int DEPTH_LOG2 = 2,
    parameter int TRANSFERS = 4000
);

  localparam int CYCLE_LIMIT = 40 * TRANSFERS + 10000;

  // Open state codes of the two sides of ldg_async_fifo
  localparam logic [1:0] WR_OPEN = 2'd2;
  localparam logic [1:0] RD_OPEN = 2'b11;

  typedef logic [WIDTH-1:0] data_t;

  logic  wr_clk = 1'b0;
  logic  wr_rst_n;
  logic  wr_valid;
  logic  wr_ready;
  data_t wr_data;
  logic  rd_clk = 1'b0;
  logic  rd_rst_n;
  logic  rd_valid;
  logic  rd_ready;
  data_t rd_data;

  data_t expected   [$];
  int    wr_period;
  int    rd_period;
  int    sent;
  int    received;
  int    flushed;
  int    rd_cycles;
  int    wr_busy_percent;
  int    rd_busy_percent;
  int    resets;
  int    opens;
  int    longest_closed;

  ldg_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data (rd_data)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Cycle watchdog
  always @(posedge rd_clk) begin
    rd_cycles++;
    if (rd_cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

  // Writer: random valid, new data after each transfer
  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      expected.push_back(wr_data);
      sent++;
      wr_data <= data_t'({$urandom, $urandom});
    end
    if (!wr_rst_n && wr_ready) fail("write side ready in reset");
    if (!(wr_valid && !wr_ready)) wr_valid <= ($urandom_range(99) < wr_busy_percent);
  end

  // Reader: random ready, order and data checked
  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      if (expected.size() == 0) fail("read with nothing written");
      if (rd_data !== expected[0]) begin
        fail($sformatf("read %h, expected %h", rd_data, expected[0]));
      end
      void'(expected.pop_front());
      received++;
      if (received % 1000 == 0) $display("async_fifo: %0d transfers", received);
    end
    if (!rd_rst_n && rd_valid) fail("read side valid in reset");
    rd_ready <= ($urandom_range(99) < rd_busy_percent);
  end

  // Empty the model once both sides are closed after a reset
  // Nothing is read after that until the pointers are re-based, so whatever
  // is still expected then was discarded.
  bit flush_pending;
  int closed_cycles;

  always @(posedge rd_clk) begin
    if (!wr_rst_n || !rd_rst_n) flush_pending = 1'b1;
    if (flush_pending && u_dut.wr_state_r != WR_OPEN && u_dut.rd_state_r != RD_OPEN &&
        wr_rst_n && rd_rst_n) begin
      flushed += expected.size();
      expected.delete();
      flush_pending = 1'b0;
    end
  end

  // Measure how long the read port stays closed once both resets are over
  always @(posedge rd_clk) begin
    if (!wr_rst_n || !rd_rst_n) begin
      closed_cycles = 0;
    end else if (u_dut.rd_state_r != RD_OPEN) begin
      closed_cycles++;
    end else if (closed_cycles != 0) begin
      if (closed_cycles > longest_closed) longest_closed = closed_cycles;
      closed_cycles = 0;
      opens++;
    end
  end

  // Reset one side for a random number of its own cycles
  task automatic reset_write(int cycles);
    @(negedge wr_clk);
    wr_rst_n = 1'b0;
    repeat (cycles) @(negedge wr_clk);
    wr_rst_n = 1'b1;
    resets++;
  endtask

  task automatic reset_read(int cycles);
    @(negedge rd_clk);
    rd_rst_n = 1'b0;
    repeat (cycles) @(negedge rd_clk);
    rd_rst_n = 1'b1;
    resets++;
  endtask

  task automatic run_until(int count);
    while (received < count) @(posedge rd_clk);
  endtask

  initial begin
    int seed = 1;
    int slow;
    int offset;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wr_period = 2 * $urandom_range(1500, 8000);
    rd_period = 2 * $urandom_range(1500, 8000);
    slow = (wr_period > rd_period) ? wr_period : rd_period;
    $display("async_fifo: WIDTH=%0d DEPTH_LOG2=%0d write %0d ps, read %0d ps, seed=%0d", WIDTH,
             DEPTH_LOG2, wr_period, rd_period, seed);
    fork
      forever #(wr_period * 1ps / 2) wr_clk = !wr_clk;
      forever #(rd_period * 1ps / 2) rd_clk = !rd_clk;
    join_none

    // Power-up with both sides in reset
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    wr_data = '0;
    wr_busy_percent = 70;
    rd_busy_percent = 70;
    resets = 0;
    opens = 0;
    longest_closed = 0;
    flushed = 0;
    #(slow * 8ps);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;

    // Random traffic with both sides stalling
    run_until(TRANSFERS / 4);

    // Full FIFO: slow reader, then empty FIFO: slow writer
    rd_busy_percent = 10;
    run_until(TRANSFERS / 4 + 200);
    rd_busy_percent = 90;
    wr_busy_percent = 10;
    run_until(TRANSFERS / 4 + 400);
    wr_busy_percent = 90;
    rd_busy_percent = 60;

    // Write side reset alone empties the FIFO
    for (int k = 0; k < 10; k++) begin
      reset_write($urandom_range(1, 8));
      run_until(received + 50);
    end
    $display("async_fifo: write resets done at %0d transfers, %0d emptied", received, flushed);

    // Read side reset alone empties the FIFO
    for (int k = 0; k < 10; k++) begin
      reset_read($urandom_range(1, 8));
      run_until(received + 50);
    end
    $display("async_fifo: read resets done at %0d transfers, %0d emptied", received, flushed);

    // Both sides reset with any overlap, from none to complete
    for (int k = 0; k < 12; k++) begin
      offset = $urandom_range(0, 12);
      fork
        reset_write($urandom_range(1, 10));
        begin
          repeat (offset) @(negedge wr_clk);
          reset_read($urandom_range(1, 10));
        end
      join
      run_until(received + 50);
    end
    $display("async_fifo: overlapping resets done at %0d transfers, %0d emptied", received,
             flushed);

    run_until(TRANSFERS);
    wr_busy_percent = 0;
    rd_busy_percent = 100;
    #(slow * 20ps);
    if (expected.size() != 0) fail($sformatf("%0d entries never read", expected.size()));
    if (sent != received + flushed) fail("transfers lost outside a reset");
    if (opens < 33) fail($sformatf("read side opened only %0d times after %0d resets", opens, resets));
    if (longest_closed * rd_period > 40 * slow) fail("ports closed for over 40 cycles of the slower clock");
    $display("async_fifo: %0d sent, %0d received, %0d emptied by resets", sent, received, flushed);
    $display("async_fifo: %0d reopenings, longest closed time %0d read cycles", opens,
             longest_closed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
