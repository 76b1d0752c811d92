// Broadcast channel unit test

`timescale 1ps / 1ps

module tb_bcast
  import ldg_pkg::*;
#(
    parameter int MESSAGES = 4000
);

  localparam int USER_HALF = 5208;
  localparam int LINK_HALF = 6400;
  localparam int FIFO_MESSAGES = 4;
  localparam int CYCLE_LIMIT = 60 * MESSAGES + 20000;

  typedef logic [BCAST_CHANNEL_BITS+BCAST_DATA_BITS-1:0] message_t;

  logic user_clk = 1'b0;
  logic link_clk = 1'b0;
  logic user_rst_n;
  logic link_rst_n;

  logic bc_tx_valid;
  logic bc_tx_ready;
  logic [BCAST_CHANNEL_BITS-1:0] bc_tx_channel;
  logic [BCAST_DATA_BITS-1:0] bc_tx_data;
  logic bc_rx_valid;
  logic bc_rx_ready;
  logic [BCAST_CHANNEL_BITS-1:0] bc_rx_channel;
  logic [BCAST_DATA_BITS-1:0] bc_rx_data;
  logic tx_msg_valid;
  logic [BCAST_CHANNEL_BITS-1:0] tx_msg_channel;
  logic [BCAST_DATA_BITS-1:0] tx_msg_data;
  logic tx_msg_take;
  logic rx_msg_valid;
  logic [BCAST_CHANNEL_BITS-1:0] rx_msg_channel;
  logic [BCAST_DATA_BITS-1:0] rx_msg_data;
  logic rx_drop;

  ldg_bcast u_dut (
      .i_user_clk(user_clk),
      .i_user_rst_n(user_rst_n),
      .i_link_clk(link_clk),
      .i_link_rst_n(link_rst_n),
      .i_bc_tx_valid(bc_tx_valid),
      .o_bc_tx_ready(bc_tx_ready),
      .i_bc_tx_channel(bc_tx_channel),
      .i_bc_tx_data(bc_tx_data),
      .o_bc_rx_valid(bc_rx_valid),
      .i_bc_rx_ready(bc_rx_ready),
      .o_bc_rx_channel(bc_rx_channel),
      .o_bc_rx_data(bc_rx_data),
      .o_tx_msg_valid(tx_msg_valid),
      .o_tx_msg_channel(tx_msg_channel),
      .o_tx_msg_data(tx_msg_data),
      .i_tx_msg_take(tx_msg_take),
      .i_rx_msg_valid(rx_msg_valid),
      .i_rx_msg_channel(rx_msg_channel),
      .i_rx_msg_data(rx_msg_data),
      .o_rx_drop(rx_drop)
  );

  always #(USER_HALF) user_clk = !user_clk;
  always #(LINK_HALF) link_clk = !link_clk;

  // Scoreboards
  message_t tx_expected[$];
  message_t rx_offered[$];
  int rx_offered_cycle[$];
  message_t rx_expected[$];
  int tx_sent;
  int tx_taken;
  int rx_sent;
  int rx_delivered;
  int rx_dropped;
  int user_cycles;
  int link_cycles;
  int tx_valid_percent;
  int take_percent;
  int rx_valid_percent;
  int rx_ready_percent;
  bit traffic_on;
  int tx_flushed;
  int rx_flushed;
  bit tx_flush_pending;
  bit rx_flush_pending;
  int user_closed;
  int longest_closed;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic message_t random_message();
    return {8'($urandom), $urandom, $urandom};
  endfunction

  // User side: send and receive
  always @(posedge user_clk) begin
    user_cycles++;
    if (!user_rst_n) begin
      if (bc_tx_ready) fail("transmit port ready in user reset");
      if (bc_rx_valid) fail("receive port valid in user reset");
    end
    if (bc_tx_valid && bc_tx_ready) begin
      tx_expected.push_back({bc_tx_channel, bc_tx_data});
      tx_sent++;
    end
    if (bc_rx_valid && bc_rx_ready) begin
      if (rx_expected.size() == 0) fail("received message nobody sent");
      if ({bc_rx_channel, bc_rx_data} !== rx_expected[0]) begin
        fail($sformatf("received %h, expected %h", {bc_rx_channel, bc_rx_data}, rx_expected[0]));
      end
      void'(rx_expected.pop_front());
      rx_delivered++;
    end
    #1;
    if (!(bc_tx_valid && !bc_tx_ready)) begin
      bc_tx_valid <= traffic_on && $urandom_range(99) < tx_valid_percent;
      {bc_tx_channel, bc_tx_data} <= random_message();
    end
    bc_rx_ready <= $urandom_range(99) < rx_ready_percent;
  end

  // Empty a FIFO's model once both its sides are closed after a reset
  // Nothing leaves a FIFO after that until its pointers are re-based, so
  // whatever is still expected then was discarded.
  function automatic bit fifo_closed(bit tx);
    if (tx) begin
      return u_dut.u_tx_fifo.wr_state_r != u_dut.u_tx_fifo.WR_OPEN &&
          u_dut.u_tx_fifo.rd_state_r != u_dut.u_tx_fifo.RD_OPEN;
    end
    return u_dut.u_rx_fifo.wr_state_r != u_dut.u_rx_fifo.WR_OPEN &&
        u_dut.u_rx_fifo.rd_state_r != u_dut.u_rx_fifo.RD_OPEN;
  endfunction

  always @(posedge link_clk) begin
    if (!user_rst_n || !link_rst_n) begin
      tx_flush_pending = 1'b1;
      rx_flush_pending = 1'b1;
    end else begin
      if (tx_flush_pending && fifo_closed(1)) begin
        tx_flushed += tx_expected.size();
        tx_expected.delete();
        tx_flush_pending = 1'b0;
      end
      if (rx_flush_pending && fifo_closed(0)) begin
        rx_flushed += rx_expected.size();
        rx_expected.delete();
        rx_flush_pending = 1'b0;
      end
    end
  end

  // Measure how long the user ports stay closed once both resets are over
  always @(posedge user_clk) begin
    if (!user_rst_n || !link_rst_n) begin
      user_closed = 0;
    end else if (u_dut.u_tx_fifo.wr_state_r != u_dut.u_tx_fifo.WR_OPEN ||
                 u_dut.u_rx_fifo.rd_state_r != u_dut.u_rx_fifo.RD_OPEN) begin
      user_closed++;
    end else if (user_closed != 0) begin
      if (user_closed > longest_closed) longest_closed = user_closed;
      user_closed = 0;
    end
  end

  // Link side: take transmit messages, offer received ones
  always @(posedge link_clk) begin
    // Cycle watchdog
    link_cycles++;
    if (link_cycles > CYCLE_LIMIT) fail("watchdog expired");

    if (!link_rst_n && tx_msg_valid) fail("link side valid in link reset");
    if (tx_msg_take) begin
      if (tx_expected.size() == 0) fail("link took a message nobody sent");
      if ({tx_msg_channel, tx_msg_data} !== tx_expected[0]) begin
        fail($sformatf("link took %h, expected %h", {tx_msg_channel, tx_msg_data}, tx_expected[0]));
      end
      void'(tx_expected.pop_front());
      tx_taken++;
    end
    // The drop flag of a message offered two edges ago is visible now
    if (rx_offered.size() > 0 && rx_offered_cycle[0] == link_cycles - 2) begin
      void'(rx_offered_cycle.pop_front());
      if (rx_drop) begin
        void'(rx_offered.pop_front());
        rx_dropped++;
      end else begin
        rx_expected.push_back(rx_offered.pop_front());
      end
    end else if (rx_drop) begin
      fail("drop without an offered message");
    end
    if (rx_expected.size() > FIFO_MESSAGES) fail("receive FIFO holds more than four messages");
    #1;
    tx_msg_take  <= tx_msg_valid && link_rst_n && $urandom_range(99) < take_percent;
    rx_msg_valid <= 1'b0;
    if (traffic_on && link_rst_n && $urandom_range(99) < rx_valid_percent) begin
      message_t message = random_message();
      rx_msg_valid <= 1'b1;
      {rx_msg_channel, rx_msg_data} <= message;
      rx_offered.push_back(message);
      rx_offered_cycle.push_back(link_cycles);
      rx_sent++;
    end
  end

  // Reset the user domain, then offer a message in the first cycle after
  task automatic reset_user(int cycles);
    @(posedge user_clk);
    #1;
    user_rst_n = 1'b0;
    repeat (cycles) @(posedge user_clk);
    #1;
    user_rst_n = 1'b1;
  endtask

  task automatic reset_link(int cycles);
    @(posedge link_clk);
    #1;
    link_rst_n = 1'b0;
    repeat (cycles) @(posedge link_clk);
    #1;
    link_rst_n = 1'b1;
  endtask

  // A message held on the transmit port from the first cycle after a reset
  // goes through once the ports open, and a message arriving from the link in
  // the first cycle after a link reset finds the FIFO closed and is counted
  task automatic first_cycle_access();
    int drops;
    int wait_cycles;
    $display("bcast: access in the first cycle after each reset");
    traffic_on = 1'b0;
    take_percent = 100;
    rx_ready_percent = 100;
    repeat (40) @(posedge user_clk);
    for (int which = 0; which < 2; which++) begin
      if (which == 0) reset_user(5);
      else reset_link(5);
      force bc_tx_valid = 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge user_clk);
        wait_cycles++;
      end while (!bc_tx_ready);
      #1;
      release bc_tx_valid;
      bc_tx_valid = 1'b0;
      repeat (40) @(posedge link_clk);
      if (tx_expected.size() != 0) fail("message offered at reset end not taken by the link");
      $display("bcast: %s reset, held message accepted after %0d user cycles",
               which == 0 ? "user" : "link", wait_cycles);
    end

    drops = rx_dropped;
    reset_link(5);
    #1;
    rx_msg_valid = 1'b1;
    {rx_msg_channel, rx_msg_data} = random_message();
    rx_offered.push_back({rx_msg_channel, rx_msg_data});
    rx_offered_cycle.push_back(link_cycles);
    rx_sent++;
    repeat (4) @(posedge link_clk);
    if (rx_dropped != drops + 1) fail("message in the first cycle after a link reset not dropped");
    repeat (60) @(posedge link_clk);
    traffic_on = 1'b1;
    drain();
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    take_percent = 100;
    rx_ready_percent = 100;
    repeat (60) @(posedge user_clk);
    if (tx_expected.size() != 0) fail("transmit messages left behind");
    if (rx_expected.size() != 0) fail("received messages left behind");
    traffic_on = 1'b1;
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("bcast: seed=%0d", seed);
    user_rst_n = 1'b0;
    link_rst_n = 1'b0;
    bc_tx_valid = 1'b0;
    bc_rx_ready = 1'b0;
    tx_msg_take = 1'b0;
    rx_msg_valid = 1'b0;
    traffic_on = 1'b0;
    tx_valid_percent = 50;
    take_percent = 50;
    rx_valid_percent = 10;
    rx_ready_percent = 50;
    repeat (8) @(posedge link_clk);
    user_rst_n = 1'b1;
    link_rst_n = 1'b1;
    traffic_on = 1'b1;

    // Random traffic with backpressure both ways
    $display("bcast: random traffic");
    while (tx_sent < MESSAGES) @(posedge user_clk);
    drain();
    $display("bcast: %0d sent and taken, %0d received, %0d delivered, %0d dropped", tx_sent,
             rx_sent, rx_delivered, rx_dropped);
    if (tx_taken != tx_sent) fail("transmit count mismatch");
    if (rx_delivered + rx_dropped != rx_sent) fail("receive count mismatch");

    // A stalled user keeps four and drops the rest
    $display("bcast: stalled receiver");
    rx_ready_percent = 0;
    rx_valid_percent = 50;
    rx_dropped = 0;
    rx_delivered = 0;
    rx_sent = 0;
    repeat (200) @(posedge link_clk);
    traffic_on = 1'b0;
    repeat (10) @(posedge link_clk);
    if (rx_expected.size() != FIFO_MESSAGES) fail("stalled FIFO does not hold four messages");
    if (rx_dropped != rx_sent - FIFO_MESSAGES) fail("drops do not match the messages offered");
    $display("bcast: %0d offered, %0d dropped", rx_sent, rx_dropped);
    drain();
    rx_valid_percent = 10;
    rx_ready_percent = 50;

    // Each reset alone in mid-traffic, then both with small offsets
    for (int round = 0; round < 8; round++) begin
      $display("bcast: user reset alone, round %0d", round);
      repeat ($urandom_range(100, 300)) @(posedge user_clk);
      reset_user($urandom_range(4, 10));
      repeat (200) @(posedge user_clk);
      drain();

      $display("bcast: link reset alone, round %0d", round);
      repeat ($urandom_range(100, 300)) @(posedge link_clk);
      reset_link($urandom_range(4, 10));
      repeat (200) @(posedge link_clk);
      drain();

      $display("bcast: overlapping resets, round %0d", round);
      repeat ($urandom_range(100, 300)) @(posedge link_clk);
      fork
        reset_user($urandom_range(4, 8));
        begin
          repeat ($urandom_range(0, 12)) @(posedge link_clk);
          reset_link($urandom_range(4, 8));
        end
      join
      repeat (200) @(posedge user_clk);
      drain();
    end
    $display("bcast: %0d transmit and %0d receive messages emptied by resets", tx_flushed,
             rx_flushed);
    $display("bcast: user ports closed for at most %0d user cycles after a reset",
             longest_closed);
    if (tx_flushed == 0 || rx_flushed == 0) fail("resets in mid-traffic emptied nothing");
    if (longest_closed > 40) fail("user ports closed for more than 40 cycles after a reset");

    // Transfers offered in the first cycle after each reset ends
    first_cycle_access();

    $display("bcast: %0d transmit messages in total", tx_sent);
    $display("TEST PASSED");
    $finish;
  end

endmodule
