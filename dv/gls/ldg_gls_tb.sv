// Netlist test bench

`timescale 1ns / 1ps

module ldg_gls_tb #(
    parameter int LANES = 1,
    parameter int VCS = 1,
    parameter int SEED = 1,
    parameter int PACKETS = 24,
    parameter int WATCHDOG_CYCLES = 40000
);

  localparam real LINK_PERIOD = 12.8;
  localparam real LINK_B_PHASE = 3.1;
  localparam real USER_A_PERIOD = 10.417;
  localparam real USER_B_PERIOD = 10.38;
  localparam int CHANNEL_DELAY = 40;

  // Clocks: one link frequency with a phase offset, user clocks 0.35% apart
  logic link_clk_a = 1'b0;
  logic link_clk_b = 1'b0;
  logic user_clk_a = 1'b0;
  logic user_clk_b = 1'b0;

  always #(LINK_PERIOD / 2) link_clk_a = !link_clk_a;
  always #(USER_A_PERIOD / 2) user_clk_a = !user_clk_a;
  always #(USER_B_PERIOD / 2) user_clk_b = !user_clk_b;

  initial begin
    #(LINK_B_PHASE);
    forever #(LINK_PERIOD / 2) link_clk_b = !link_clk_b;
  end

  // Resets are asserted from time zero
  logic link_rst_n_a = 1'b0;
  logic link_rst_n_b = 1'b0;
  logic user_rst_n_a = 1'b0;
  logic user_rst_n_b = 1'b0;
  logic traffic = 1'b0;

  wire [LANES*32-1:0] tx_data_a;
  wire [LANES*32-1:0] tx_data_b;
  wire [LANES*4-1:0] tx_k_a;
  wire [LANES*4-1:0] tx_k_b;
  wire [LANES-1:0] tx_quiet_a;
  wire [LANES-1:0] tx_quiet_b;
  wire [LANES-1:0] pd_a;
  wire [LANES-1:0] pd_b;
  wire [LANES*32-1:0] rx_data_a;
  wire [LANES*32-1:0] rx_data_b;
  wire [LANES*4-1:0] rx_k_a;
  wire [LANES*4-1:0] rx_k_b;
  wire [LANES*4-1:0] rx_cv_a;
  wire [LANES*4-1:0] rx_cv_b;
  wire [LANES-1:0] rx_lol_a;
  wire [LANES-1:0] rx_lol_b;

  ldg_gls_end #(
      .LANES  (LANES),
      .VCS    (VCS),
      .END_ID (0),
      .FAR_ID (1),
      .SEED   (SEED),
      .PACKETS(PACKETS)
  ) u_end_a (
      .i_link_clk    (link_clk_a),
      .i_link_rst_n  (link_rst_n_a),
      .i_user_clk    (user_clk_a),
      .i_user_rst_n  (user_rst_n_a),
      .o_phy_tx_data (tx_data_a),
      .o_phy_tx_k    (tx_k_a),
      .o_phy_tx_quiet(tx_quiet_a),
      .o_phy_pd      (pd_a),
      .i_phy_rx_data (rx_data_a),
      .i_phy_rx_k    (rx_k_a),
      .i_phy_rx_cv   (rx_cv_a),
      .i_phy_rx_lol  (rx_lol_a),
      .i_traffic     (traffic)
  );

  ldg_gls_end #(
      .LANES  (LANES),
      .VCS    (VCS),
      .END_ID (1),
      .FAR_ID (0),
      .SEED   (SEED),
      .PACKETS(PACKETS)
  ) u_end_b (
      .i_link_clk    (link_clk_b),
      .i_link_rst_n  (link_rst_n_b),
      .i_user_clk    (user_clk_b),
      .i_user_rst_n  (user_rst_n_b),
      .o_phy_tx_data (tx_data_b),
      .o_phy_tx_k    (tx_k_b),
      .o_phy_tx_quiet(tx_quiet_b),
      .o_phy_pd      (pd_b),
      .i_phy_rx_data (rx_data_b),
      .i_phy_rx_k    (rx_k_b),
      .i_phy_rx_cv   (rx_cv_b),
      .i_phy_rx_lol  (rx_lol_b),
      .i_traffic     (traffic)
  );

  // Lane channels, a delay line each way
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ldg_gls_line #(
        .DELAY(CHANNEL_DELAY),
        .SEED (SEED + 2 * l + 1)
    ) u_a_to_b (
        .i_tx_clk  (link_clk_a),
        .i_tx_data (tx_data_a[32*l+:32]),
        .i_tx_k    (tx_k_a[4*l+:4]),
        .i_tx_quiet(tx_quiet_a[l]),
        .i_tx_pd   (pd_a[l]),
        .i_rx_clk  (link_clk_b),
        .i_rx_pd   (pd_b[l]),
        .o_rx_data (rx_data_b[32*l+:32]),
        .o_rx_k    (rx_k_b[4*l+:4]),
        .o_rx_cv   (rx_cv_b[4*l+:4]),
        .o_rx_lol  (rx_lol_b[l])
    );

    ldg_gls_line #(
        .DELAY(CHANNEL_DELAY),
        .SEED (SEED + 2 * l + 2)
    ) u_b_to_a (
        .i_tx_clk  (link_clk_b),
        .i_tx_data (tx_data_b[32*l+:32]),
        .i_tx_k    (tx_k_b[4*l+:4]),
        .i_tx_quiet(tx_quiet_b[l]),
        .i_tx_pd   (pd_b[l]),
        .i_rx_clk  (link_clk_a),
        .i_rx_pd   (pd_a[l]),
        .o_rx_data (rx_data_a[32*l+:32]),
        .o_rx_k    (rx_k_a[4*l+:4]),
        .o_rx_cv   (rx_cv_a[4*l+:4]),
        .o_rx_lol  (rx_lol_a[l])
    );
  end

  // Stop a run that hangs
  int link_cycles = 0;

  always @(posedge link_clk_a) begin
    link_cycles++;
    if (link_cycles == WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d link cycles, %0d of %0d packets delivered at A, %0d at B",
               link_cycles, u_end_a.delivered, VCS * PACKETS, u_end_b.delivered, VCS * PACKETS);
      finish(1);
    end
  end

  task automatic finish(input bit watchdog);
    int errors;
    u_end_a.report_outputs();
    u_end_b.report_outputs();
    errors = u_end_a.errors + u_end_b.errors + int'(watchdog);
    if (errors == 0) begin
      $display("%0d link cycles", link_cycles);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors after %0d link cycles", errors, link_cycles);
      $fatal(1);
    end
  endtask

  int last_report;

  initial begin
    $timeformat(-9, 1, " ns", 0);
    $display("netlist test: %0d lane(s), %0d VC(s), %0d packets each way per VC, seed %0d", LANES,
             VCS, PACKETS, SEED);

    // Release the four resets after different holds
    fork
      begin
        repeat (16) @(posedge link_clk_a);
        @(negedge link_clk_a) link_rst_n_a = 1'b1;
      end
      begin
        repeat (24) @(posedge link_clk_b);
        @(negedge link_clk_b) link_rst_n_b = 1'b1;
      end
      begin
        repeat (20) @(posedge user_clk_a);
        @(negedge user_clk_a) user_rst_n_a = 1'b1;
      end
      begin
        repeat (12) @(posedge user_clk_b);
        @(negedge user_clk_b) user_rst_n_b = 1'b1;
      end
    join
    $display("resets released at link cycle %0d, control outputs checked since reset edge 4",
             link_cycles);
    $fflush();

    // Configure both ends and bring the link up
    fork
      u_end_a.configure(1'b1);
      u_end_b.configure(1'b0);
    join
    fork
      u_end_a.wait_link_up(400);
      u_end_b.wait_link_up(400);
    join
    fork
      u_end_a.wait_commit(100);
      u_end_b.wait_commit(100);
    join
    fork
      begin
        u_end_a.check_interrupt();
        u_end_a.check_lanes();
      end
      begin
        u_end_b.check_interrupt();
        u_end_b.check_lanes();
      end
    join
    $display("link configured at link cycle %0d", link_cycles);
    $fflush();

    // Send packets both ways with backpressure at the sinks
    traffic = 1'b1;
    last_report = 0;
    while (u_end_a.delivered + u_end_b.delivered < 2 * VCS * PACKETS) begin
      @(posedge link_clk_a);
      if (u_end_a.delivered + u_end_b.delivered >= last_report + 8) begin
        last_report = u_end_a.delivered + u_end_b.delivered;
        $display("link cycle %0d: %0d packets delivered at A, %0d at B", link_cycles,
                 u_end_a.delivered, u_end_b.delivered);
        $fflush();
      end
    end
    $display("all %0d packets delivered at link cycle %0d", 2 * VCS * PACKETS, link_cycles);

    // Wait for stray beats, then read the statistics
    repeat (500) @(posedge link_clk_a);
    fork
      u_end_a.check_counters();
      u_end_b.check_counters();
    join
    finish(1'b0);
  end

`ifndef LDG_GLS_NETLIST
  // Hold the design's assertions off until each domain has left reset, or has been held in it
  // for 16 cycles of its clock, because the flops start from random values
  initial begin
    $assertoff;
    fork
      for (int n = 0; n < 16 && link_rst_n_a !== 1'b1; n++) @(posedge link_clk_a);
      for (int n = 0; n < 16 && link_rst_n_b !== 1'b1; n++) @(posedge link_clk_b);
      for (int n = 0; n < 16 && user_rst_n_a !== 1'b1; n++) @(posedge user_clk_a);
      for (int n = 0; n < 16 && user_rst_n_b !== 1'b1; n++) @(posedge user_clk_b);
    join
    @(posedge link_clk_a);
    $asserton;
  end
`endif

endmodule
