// Bundle and counter crossing unit test

`timescale 1ns / 1ps

module tb_cdc #(
    parameter int TRANSFERS  = 1500,
    parameter int COUNT_BITS = 6
);

  localparam int DATA_BITS = 32;
  localparam int CYCLE_LIMIT = 60 * TRANSFERS + 20000;

  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  logic src_clk = 1'b0;
  logic src_rst_n;
  logic src_valid;
  logic src_ready;
  data_t src_data;
  logic dst_clk = 1'b0;
  logic dst_rst_n;
  logic dst_valid;
  data_t dst_data;

  logic count_rst_n;
  count_t src_count;
  count_t dst_count;

  int src_period;
  int dst_period;
  int dst_cycles;
  int accepted;
  int delivered;
  int last_index;
  int lost;
  int lag_limit;
  bit may_lose[int];
  data_t sent_data[int];
  bit window_open;
  bit count_checking;
  bit stop_sending;

  ldg_cdc_bundle #(
      .WIDTH(DATA_BITS)
  ) u_bundle (
      .i_src_clk  (src_clk),
      .i_src_rst_n(src_rst_n),
      .i_src_valid(src_valid),
      .o_src_ready(src_ready),
      .i_src_data (src_data),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_valid(dst_valid),
      .o_dst_data (dst_data)
  );

  ldg_cdc_count #(
      .WIDTH(COUNT_BITS)
  ) u_count (
      .i_src_clk  (src_clk),
      .i_src_rst_n(count_rst_n),
      .i_src_count(src_count),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_count(dst_count)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Cycle watchdog
  always @(posedge dst_clk) begin
    dst_cycles++;
    if (dst_cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

  // Source: the bundle carries its own index, and the counter steps at random
  always @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      if (window_open) may_lose[accepted] = 1'b1;
      sent_data[accepted] = src_data;
      accepted++;
      src_valid <= 1'b0;
    end
    if (!src_rst_n && src_ready) fail("source ready in reset");
    if (!src_valid || !src_ready) begin
      if (!stop_sending && $urandom_range(3) == 0) begin
        src_valid <= 1'b1;
        src_data  <= {16'(accepted + (src_valid && src_ready)), 16'($urandom)};
      end
    end
    if (!count_rst_n) src_count <= '0;
    else if ($urandom_range(2) != 0) src_count <= src_count + 1'b1;
  end

  // Destination: each bundle once, in order, never one that was not sent
  always @(posedge dst_clk) begin
    if (!dst_rst_n && dst_valid) fail("destination valid in reset");
    if (dst_valid) begin
      automatic int index = int'(dst_data[31:16]);
      if (index <= last_index) fail($sformatf("bundle %0d repeated or out of order", index));
      if (index >= accepted) fail($sformatf("bundle %0d delivered before it was accepted", index));
      if (dst_data !== sent_data[index]) begin
        fail($sformatf("bundle %0d delivered as %h, sent as %h", index, dst_data, sent_data[index]
             ));
      end
      for (int skipped = last_index + 1; skipped < index; skipped++) begin
        if (!may_lose.exists(skipped)) fail($sformatf("bundle %0d lost outside a reset", skipped));
        lost++;
      end
      last_index = index;
      delivered++;
      if (delivered % 250 == 0) $display("cdc: %0d bundles delivered", delivered);
    end
  end

  // Counter: never ahead of the source and never too far behind
  always @(posedge dst_clk) begin
    if (count_checking && dst_rst_n) begin
      automatic count_t lag = src_count - dst_count;
      if (int'(lag) > lag_limit) begin
        fail($sformatf("count %0d lags source %0d by more than %0d", dst_count, src_count, lag_limit
             ));
      end
    end
  end

  // Reset a side and mark what may be lost around it
  task automatic reset_source(int cycles);
    @(negedge src_clk);
    window_open = 1'b1;
    if (accepted > 0) may_lose[accepted-1] = 1'b1;
    src_rst_n = 1'b0;
    repeat (cycles) @(negedge src_clk);
    src_rst_n   = 1'b1;
    window_open = 1'b0;
  endtask

  task automatic reset_destination(int cycles);
    @(negedge dst_clk);
    window_open = 1'b1;
    if (accepted > 0) may_lose[accepted-1] = 1'b1;
    count_checking = 1'b0;
    dst_rst_n = 1'b0;
    repeat (cycles) @(negedge dst_clk);
    dst_rst_n = 1'b1;
    // The source learns of the reset through its acknowledge synchronizer
    repeat (4) @(negedge dst_clk);
    repeat (4) @(negedge src_clk);
    window_open = 1'b0;
    count_checking = 1'b1;
  endtask

  task automatic run_until(int count);
    while (delivered < count) @(posedge dst_clk);
  endtask

  initial begin
    int seed = 1;
    int slow;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    src_period = 2 * $urandom_range(1500, 6000);
    dst_period = 2 * $urandom_range(1500, 6000);
    slow = (src_period > dst_period) ? src_period : dst_period;
    // Output register, two synchronizer stages, Gray register and sampling
    lag_limit = 3 + (5 * dst_period + src_period - 1) / src_period;
    $display("cdc: source %0d ps, destination %0d ps, seed=%0d", src_period, dst_period, seed);
    fork
      forever #(src_period * 1ps / 2) src_clk = !src_clk;
      forever #(dst_period * 1ps / 2) dst_clk = !dst_clk;
    join_none

    last_index = -1;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    count_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    src_count = '0;
    #(slow * 8ps);
    src_rst_n   = 1'b1;
    dst_rst_n   = 1'b1;
    count_rst_n = 1'b1;
    #(slow * 6ps);
    count_checking = 1'b1;

    run_until(TRANSFERS / 3);

    // Source resets alone, a few cycles after an acceptance
    for (int k = 0; k < 40; k++) begin
      do @(posedge src_clk); while (!(src_valid && src_ready));
      repeat ($urandom_range(0, 6)) @(posedge src_clk);
      reset_source($urandom_range(1, 4));
      run_until(delivered + 10);
    end
    $display("cdc: source resets done, %0d delivered, %0d lost", delivered, lost);

    // Destination resets alone, a few cycles after a delivery; the counter's
    // source side stays out of reset
    for (int k = 0; k < 40; k++) begin
      do @(posedge dst_clk); while (!dst_valid);
      repeat ($urandom_range(0, 4)) @(posedge dst_clk);
      reset_destination($urandom_range(1, 4));
      run_until(delivered + 10);
    end
    $display("cdc: destination resets done, %0d delivered, %0d lost", delivered, lost);

    run_until(TRANSFERS);
    stop_sending = 1'b1;
    #(slow * 40ps);
    if (last_index != accepted - 1 && !may_lose.exists(accepted - 1)) begin
      fail($sformatf("last bundle %0d never delivered", accepted - 1));
    end
    $display("cdc: %0d accepted, %0d delivered, %0d lost in reset windows", accepted, delivered,
             lost);
    $display("TEST PASSED");
    $finish;
  end

endmodule
