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

    // User reset alone in mid-traffic
    $display("bcast: user reset alone");
    repeat (300) @(posedge user_clk);
    @(posedge user_clk);
    user_rst_n <= 1'b0;
    repeat (6) @(posedge user_clk);
    user_rst_n <= 1'b1;
    repeat (500) @(posedge user_clk);
    drain();

    // Link reset alone in mid-traffic
    $display("bcast: link reset alone");
    repeat (300) @(posedge link_clk);
    @(posedge link_clk);
    link_rst_n <= 1'b0;
    repeat (6) @(posedge link_clk);
    link_rst_n <= 1'b1;
    repeat (500) @(posedge link_clk);
    drain();

    $display("bcast: %0d transmit messages in total", tx_sent);
    $display("TEST PASSED");
    $finish;
  end

endmodule
