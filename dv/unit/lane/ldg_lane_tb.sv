// Lane layer unit test

module ldg_lane_tb;
  import ldg_pkg::*;

  parameter int LANE_INDEX = 0;

  localparam int CROSSED_INDEX = (LANE_INDEX + 1) % MAX_LANES;
  localparam int CHANNEL_LATENCY = 40;
  localparam int REINIT_LIMIT = 2343;
  localparam int INIT_TIMEOUT = 4096;
  localparam int RUN_LENGTH = 8;
  localparam longint unsigned MAX_CYCLES = 600_000;

  // Stuck-lane bound from the word that sticks to the disconnect pulse: the
  // run, the channel word ahead of the lane, the input and classify stages
  localparam int STUCK_LIMIT = 16 + 6;

  // Cycles from a word at the PHY port to the disconnect pulse that it causes: the input,
  // rotation and classify stages and the disconnect register
  localparam int DISCONNECT_STAGES = 6;

  // Constant payload words sent in the constant-payload case
  localparam int CONSTANT_WORDS = 600;

  logic clk;
  longint unsigned cycle;
  int unsigned seed;
  string failure;

  // Configuration shared by every lane
  logic [7:0] align_interval;

  // Interval that end A sends at, and the intervals by tag that B's lane receiver is given
  logic [7:0] send_interval_a;
  logic [7:0] b_rx_interval;
  logic b_rx_new_valid;
  logic [3:0] b_rx_tag_new;
  logic [7:0] b_rx_interval_new;
  logic [15:0] error_window;
  logic [7:0] error_threshold;
  logic [11:0] quiet_time;

  // End controls
  logic rst_a_n;
  logic rst_b_n;
  logic rst_cross_n;
  logic [1:0] role_a;
  logic [1:0] role_b;
  logic [1:0] dir_a = DIR_BOTH;
  logic [1:0] dir_b = DIR_BOTH;
  logic standby_a;
  logic standby_b;

  // End A
  logic [31:0] a_tx_data;
  logic [3:0] a_tx_k;
  logic a_tx_quiet;
  logic a_pd;
  logic [31:0] a_rx_data;
  logic [3:0] a_rx_k;
  logic [3:0] a_rx_cv;
  logic a_rx_lol;
  logic [31:0] a_tx_word;
  logic [3:0] a_tx_word_k;
  logic a_rx_valid;
  logic [31:0] a_rx_word;
  logic [3:0] a_rx_word_k;
  logic a_rx_damaged;
  logic [2:0] a_state;
  logic a_active;
  logic a_far_reset;
  logic a_rx_error;
  logic a_disconnect;

  // End B
  logic [31:0] b_tx_data;
  logic [3:0] b_tx_k;
  logic b_tx_quiet;
  logic b_pd;
  logic [31:0] b_rx_data;
  logic [3:0] b_rx_k;
  logic [3:0] b_rx_cv;
  logic b_rx_lol;
  logic [31:0] b_tx_word;
  logic [3:0] b_tx_word_k;
  logic b_rx_valid;
  logic [31:0] b_rx_word;
  logic [3:0] b_rx_word_k;
  logic b_rx_damaged;
  logic [2:0] b_state;
  logic b_active;
  logic b_far_reset;
  logic b_rx_error;
  logic b_disconnect;
  logic b_deskew_error;

  // Channel records
  logic ab_record_valid;
  logic [31:0] ab_record_data;
  logic [3:0] ab_record_k;
  logic ab_record_damaged;
  logic ba_record_valid;
  logic [31:0] ba_record_data;
  logic [3:0] ba_record_k;
  logic ba_record_damaged;

  // Crossed pair
  logic [31:0] c_tx_data;
  logic [3:0] c_tx_k;
  logic c_tx_quiet;
  logic c_pd;
  logic [31:0] c_rx_data;
  logic [3:0] c_rx_k;
  logic [3:0] c_rx_cv;
  logic c_rx_lol;
  logic [2:0] c_state;
  logic [31:0] d_tx_data;
  logic [3:0] d_tx_k;
  logic d_tx_quiet;
  logic d_pd;
  logic [31:0] d_rx_data;
  logic [3:0] d_rx_k;
  logic [3:0] d_rx_cv;
  logic d_rx_lol;
  logic [2:0] d_state;

  // B state history
  logic [2:0] b_state_last;
  longint unsigned b_state_entry;
  longint unsigned b_state_dwell;
  logic [2:0] b_state_left;
  bit a_seen_standby;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Lanes under test
  ldg_lane #(
      .LANE_INDEX(LANE_INDEX)
  ) u_lane_a (
      .i_clk(clk),
      .i_rst_n(rst_a_n),
      .o_phy_tx_data(a_tx_data),
      .o_phy_tx_k(a_tx_k),
      .o_phy_tx_quiet(a_tx_quiet),
      .o_phy_pd(a_pd),
      .i_phy_rx_data(a_rx_data),
      .i_phy_rx_k(a_rx_k),
      .i_phy_rx_cv(a_rx_cv),
      .i_phy_rx_lol(a_rx_lol),
      .i_role(role_a),
      .i_dir(dir_a),
      .i_standby(standby_a),
      .i_rx_interval(align_interval),
      .i_rx_new_valid(1'b0),
      .i_rx_tag_new(4'h0),
      .i_rx_interval_new(align_interval),
      .i_error_window(error_window),
      .i_error_threshold(error_threshold),
      .i_quiet_time(quiet_time),
      .i_tx_word(a_tx_word),
      .i_tx_k(a_tx_word_k),
      .o_rx_valid(a_rx_valid),
      .o_rx_word(a_rx_word),
      .o_rx_k(a_rx_word_k),
      .o_rx_damaged(a_rx_damaged),
      .i_deskew_error(1'b0),
      .o_state(a_state),
      .o_active(a_active),
      .o_far_link_reset(a_far_reset),
      .o_rx_error(a_rx_error),
      .o_disconnect(a_disconnect)
  );

  ldg_lane #(
      .LANE_INDEX(LANE_INDEX)
  ) u_lane_b (
      .i_clk(clk),
      .i_rst_n(rst_b_n),
      .o_phy_tx_data(b_tx_data),
      .o_phy_tx_k(b_tx_k),
      .o_phy_tx_quiet(b_tx_quiet),
      .o_phy_pd(b_pd),
      .i_phy_rx_data(b_rx_data),
      .i_phy_rx_k(b_rx_k),
      .i_phy_rx_cv(b_rx_cv),
      .i_phy_rx_lol(b_rx_lol),
      .i_role(role_b),
      .i_dir(dir_b),
      .i_standby(standby_b),
      .i_rx_interval(b_rx_interval),
      .i_rx_new_valid(b_rx_new_valid),
      .i_rx_tag_new(b_rx_tag_new),
      .i_rx_interval_new(b_rx_interval_new),
      .i_error_window(error_window),
      .i_error_threshold(error_threshold),
      .i_quiet_time(quiet_time),
      .i_tx_word(b_tx_word),
      .i_tx_k(b_tx_word_k),
      .o_rx_valid(b_rx_valid),
      .o_rx_word(b_rx_word),
      .o_rx_k(b_rx_word_k),
      .o_rx_damaged(b_rx_damaged),
      .i_deskew_error(b_deskew_error),
      .o_state(b_state),
      .o_active(b_active),
      .o_far_link_reset(b_far_reset),
      .o_rx_error(b_rx_error),
      .o_disconnect(b_disconnect)
  );

  // Channels
  ldg_lane_tb_channel #(
      .LATENCY(CHANNEL_LATENCY)
  ) u_channel_ab (
      .i_clk(clk),
      .i_seed(seed * 4 + 1),
      .i_tx_data(a_tx_data),
      .i_tx_k(a_tx_k),
      .i_tx_quiet(a_tx_quiet),
      .i_tx_pd(a_pd),
      .i_rx_pd(b_pd),
      .o_rx_data(b_rx_data),
      .o_rx_k(b_rx_k),
      .o_rx_cv(b_rx_cv),
      .o_rx_lol(b_rx_lol),
      .o_record_valid(ab_record_valid),
      .o_record_data(ab_record_data),
      .o_record_k(ab_record_k),
      .o_record_damaged(ab_record_damaged)
  );

  ldg_lane_tb_channel #(
      .LATENCY(CHANNEL_LATENCY)
  ) u_channel_ba (
      .i_clk(clk),
      .i_seed(seed * 4 + 2),
      .i_tx_data(b_tx_data),
      .i_tx_k(b_tx_k),
      .i_tx_quiet(b_tx_quiet),
      .i_tx_pd(b_pd),
      .i_rx_pd(a_pd),
      .o_rx_data(a_rx_data),
      .o_rx_k(a_rx_k),
      .o_rx_cv(a_rx_cv),
      .o_rx_lol(a_rx_lol),
      .o_record_valid(ba_record_valid),
      .o_record_data(ba_record_data),
      .o_record_k(ba_record_k),
      .o_record_damaged(ba_record_damaged)
  );

  // Word sources acting as the multi-lane layer
  ldg_lane_tb_source #(
      .LANE_INDEX(LANE_INDEX)
  ) u_source_a (
      .i_clk(clk),
      .i_rst_n(rst_a_n),
      .i_seed(seed * 4 + 3),
      .i_align_interval(send_interval_a),
      .i_quiet_time(quiet_time),
      .i_state(a_state),
      .i_active(a_active),
      .o_tx_word(a_tx_word),
      .o_tx_k(a_tx_word_k),
      .i_phy_tx_data(a_tx_data),
      .i_phy_tx_k(a_tx_k),
      .i_phy_tx_quiet(a_tx_quiet),
      .i_phy_pd(a_pd)
  );

  ldg_lane_tb_source #(
      .LANE_INDEX(LANE_INDEX)
  ) u_source_b (
      .i_clk(clk),
      .i_rst_n(rst_b_n),
      .i_seed(seed * 4 + 4),
      .i_align_interval(align_interval),
      .i_quiet_time(quiet_time),
      .i_state(b_state),
      .i_active(b_active),
      .o_tx_word(b_tx_word),
      .o_tx_k(b_tx_word_k),
      .i_phy_tx_data(b_tx_data),
      .i_phy_tx_k(b_tx_k),
      .i_phy_tx_quiet(b_tx_quiet),
      .i_phy_pd(b_pd)
  );

  // Receive monitors
  ldg_lane_tb_monitor #(
      .NAME("B"),
      .LANE_INDEX(LANE_INDEX)
  ) u_monitor_b (
      .i_clk(clk),
      .i_rst_n(rst_b_n),
      .i_cycle(cycle),
      .i_rx_interval(b_rx_interval),
      .i_rx_new_valid(b_rx_new_valid),
      .i_rx_tag_new(b_rx_tag_new),
      .i_rx_interval_new(b_rx_interval_new),
      .i_error_window(error_window),
      .i_error_threshold(error_threshold),
      .i_phy_rx_lol(b_rx_lol),
      .i_record_valid(ab_record_valid),
      .i_record_data(ab_record_data),
      .i_record_k(ab_record_k),
      .i_record_damaged(ab_record_damaged),
      .i_rx_valid(b_rx_valid),
      .i_rx_word(b_rx_word),
      .i_rx_k(b_rx_word_k),
      .i_rx_damaged(b_rx_damaged),
      .i_deskew_error(b_deskew_error),
      .i_state(b_state),
      .i_active(b_active),
      .i_far_link_reset(b_far_reset),
      .i_rx_error(b_rx_error),
      .i_disconnect(b_disconnect)
  );

  ldg_lane_tb_monitor #(
      .NAME("A"),
      .LANE_INDEX(LANE_INDEX)
  ) u_monitor_a (
      .i_clk(clk),
      .i_rst_n(rst_a_n),
      .i_cycle(cycle),
      .i_rx_interval(align_interval),
      .i_rx_new_valid(1'b0),
      .i_rx_tag_new(4'h0),
      .i_rx_interval_new(align_interval),
      .i_error_window(error_window),
      .i_error_threshold(error_threshold),
      .i_phy_rx_lol(a_rx_lol),
      .i_record_valid(ba_record_valid),
      .i_record_data(ba_record_data),
      .i_record_k(ba_record_k),
      .i_record_damaged(ba_record_damaged),
      .i_rx_valid(a_rx_valid),
      .i_rx_word(a_rx_word),
      .i_rx_k(a_rx_word_k),
      .i_rx_damaged(a_rx_damaged),
      .i_deskew_error(1'b0),
      .i_state(a_state),
      .i_active(a_active),
      .i_far_link_reset(a_far_reset),
      .i_rx_error(a_rx_error),
      .i_disconnect(a_disconnect)
  );

  // Crossed pair, lane numbers differ
  ldg_lane #(
      .LANE_INDEX(LANE_INDEX)
  ) u_lane_c (
      .i_clk(clk),
      .i_rst_n(rst_cross_n),
      .o_phy_tx_data(c_tx_data),
      .o_phy_tx_k(c_tx_k),
      .o_phy_tx_quiet(c_tx_quiet),
      .o_phy_pd(c_pd),
      .i_phy_rx_data(c_rx_data),
      .i_phy_rx_k(c_rx_k),
      .i_phy_rx_cv(c_rx_cv),
      .i_phy_rx_lol(c_rx_lol),
      .i_role(ROLE_ACTIVE),
      .i_dir(DIR_BOTH),
      .i_standby(1'b0),
      .i_rx_interval(align_interval),
      .i_rx_new_valid(1'b0),
      .i_rx_tag_new(4'h0),
      .i_rx_interval_new(align_interval),
      .i_error_window(error_window),
      .i_error_threshold(error_threshold),
      .i_quiet_time(quiet_time),
      .i_tx_word(WORD_IDLE),
      .i_tx_k(K_CONTROL),
      .o_rx_valid(),
      .o_rx_word(),
      .o_rx_k(),
      .o_rx_damaged(),
      .i_deskew_error(1'b0),
      .o_state(c_state),
      .o_active(),
      .o_far_link_reset(),
      .o_rx_error(),
      .o_disconnect()
  );

  ldg_lane #(
      .LANE_INDEX(CROSSED_INDEX)
  ) u_lane_d (
      .i_clk(clk),
      .i_rst_n(rst_cross_n),
      .o_phy_tx_data(d_tx_data),
      .o_phy_tx_k(d_tx_k),
      .o_phy_tx_quiet(d_tx_quiet),
      .o_phy_pd(d_pd),
      .i_phy_rx_data(d_rx_data),
      .i_phy_rx_k(d_rx_k),
      .i_phy_rx_cv(d_rx_cv),
      .i_phy_rx_lol(d_rx_lol),
      .i_role(ROLE_ACTIVE),
      .i_dir(DIR_BOTH),
      .i_standby(1'b0),
      .i_rx_interval(align_interval),
      .i_rx_new_valid(1'b0),
      .i_rx_tag_new(4'h0),
      .i_rx_interval_new(align_interval),
      .i_error_window(error_window),
      .i_error_threshold(error_threshold),
      .i_quiet_time(quiet_time),
      .i_tx_word(WORD_IDLE),
      .i_tx_k(K_CONTROL),
      .o_rx_valid(),
      .o_rx_word(),
      .o_rx_k(),
      .o_rx_damaged(),
      .i_deskew_error(1'b0),
      .o_state(d_state),
      .o_active(),
      .o_far_link_reset(),
      .o_rx_error(),
      .o_disconnect()
  );

  ldg_lane_tb_channel #(
      .LATENCY(CHANNEL_LATENCY)
  ) u_channel_cd (
      .i_clk(clk),
      .i_seed(seed * 4 + 5),
      .i_tx_data(c_tx_data),
      .i_tx_k(c_tx_k),
      .i_tx_quiet(c_tx_quiet),
      .i_tx_pd(c_pd),
      .i_rx_pd(d_pd),
      .o_rx_data(d_rx_data),
      .o_rx_k(d_rx_k),
      .o_rx_cv(d_rx_cv),
      .o_rx_lol(d_rx_lol),
      .o_record_valid(),
      .o_record_data(),
      .o_record_k(),
      .o_record_damaged()
  );

  ldg_lane_tb_channel #(
      .LATENCY(CHANNEL_LATENCY)
  ) u_channel_dc (
      .i_clk(clk),
      .i_seed(seed * 4 + 6),
      .i_tx_data(d_tx_data),
      .i_tx_k(d_tx_k),
      .i_tx_quiet(d_tx_quiet),
      .i_tx_pd(d_pd),
      .i_rx_pd(c_pd),
      .o_rx_data(c_rx_data),
      .o_rx_k(c_rx_k),
      .o_rx_cv(c_rx_cv),
      .o_rx_lol(c_rx_lol),
      .o_record_valid(),
      .o_record_data(),
      .o_record_k(),
      .o_record_damaged()
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  // Crossed lanes must never pass INIT1
  always @(posedge clk) begin
    if (rst_cross_n && (cycle > 4)) begin
      if (c_state inside {3'(LANE_INIT2), 3'(LANE_INIT3), 3'(LANE_ACTIVE)} ||
          d_state inside {3'(LANE_INIT2), 3'(LANE_INIT3), 3'(LANE_ACTIVE)}) begin
        fail("crossed lanes left INIT1");
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) fail("cycle watchdog");
  end

  // Record how long B stays in each state
  always @(posedge clk) begin
    if (b_state != b_state_last) begin
      b_state_dwell = cycle - b_state_entry;
      b_state_left  = b_state_last;
      b_state_entry = cycle;
    end
    b_state_last = b_state;
    if (a_state == 3'(LANE_STANDBY)) a_seen_standby = 1'b1;
  end

  task automatic step(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_active(int limit, string what);
    int waited;
    waited = 0;
    while (!(a_active && b_active && u_monitor_a.synced && u_monitor_b.synced)) begin
      if (waited >= limit) fail($sformatf("%s: link not up after %0d cycles", what, limit));
      step(1);
      waited++;
    end
  endtask

  task automatic reset_all();
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    step(8);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
  endtask

  task automatic check_equal(string what, int seen, int expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
    $display("[%0d]   %s: %0d", cycle, what, seen);
  endtask

  // Damage words on A to B and wait for them to pass
  task automatic inject_ab(int words, bit at_align);
    u_channel_ab.damage_at_align = at_align;
    u_channel_ab.damage_left = words;
    while (u_channel_ab.damage_left > 0) step(1);
    step(20);
  endtask

  task automatic inject_ba(int words);
    u_channel_ba.damage_left = words;
    while (u_channel_ba.damage_left > 0) step(1);
    step(20);
  endtask

  task automatic wait_disconnect_b(int count_before, int limit, string what);
    int waited;
    waited = 0;
    while (u_monitor_b.disconnects == count_before) begin
      if (waited >= limit) fail($sformatf("%s: no disconnect after %0d cycles", what, limit));
      step(1);
      waited++;
    end
  endtask

  task automatic check_reinit(string what);
    if (u_monitor_b.reinit_cycles_last >= REINIT_LIMIT) begin
      fail($sformatf("%s: reinitialization took %0d cycles", what, u_monitor_b.reinit_cycles_last));
    end
  endtask

  // Case: both ends started out of reset
  task automatic case_both_started();
    $display("[%0d] case: both ends started", cycle);
    standby_a = 1'b0;
    standby_b = 1'b0;
    reset_all();
    wait_active(3000, "both started");
    $display("[%0d]   link up", cycle);
    step(4000);
    check_equal("far link resets at A", u_monitor_a.far_resets, 1);
    check_equal("far link resets at B", u_monitor_b.far_resets, 1);
    check_equal("lane errors at B", u_monitor_b.errors_seen, 0);
    check_equal("lane errors at A", u_monitor_a.errors_seen, 0);
  endtask

  // Case: the PHY drops and repeats single ALIGN words
  task automatic case_elastic();
    int drops;
    int repeats;
    int errors_a;
    int errors_b;
    $display("[%0d] case: ALIGN word dropped or repeated", cycle);
    drops = u_channel_ab.drops + u_channel_ba.drops;
    repeats = u_channel_ab.repeats + u_channel_ba.repeats;
    errors_a = u_monitor_a.errors_seen;
    errors_b = u_monitor_b.errors_seen;
    u_channel_ab.elastic_percent = 60;
    u_channel_ba.elastic_percent = 60;
    step(6000);

    // Switching pairs as well, which the far end steps its scrambler over
    for (int i = 0; i < 40; i++) begin
      u_source_a.switch_tag = 4'($urandom);
      u_source_a.switch_interval = 0;
      u_source_a.switch_request = 1'b1;
      step(150);
    end
    u_channel_ab.elastic_percent = 10;
    u_channel_ba.elastic_percent = 10;
    drops = u_channel_ab.drops + u_channel_ba.drops - drops;
    repeats = u_channel_ab.repeats + u_channel_ba.repeats - repeats;
    $display("[%0d]   %0d drops, %0d repeats", cycle, drops, repeats);
    if (drops < 10 || repeats < 10) fail("too few ALIGN drops or repeats");
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors_b, 0);
    check_equal("lane errors at A", u_monitor_a.errors_seen - errors_a, 0);
  endtask

  // Case: single errors and bursts within the threshold
  task automatic case_bursts_pass();
    int errors;
    int disconnects;
    int injected;
    $display("[%0d] case: bursts of 4, 1 and 3 words pass", cycle);
    wait_active(3000, "bursts");
    errors = u_monitor_b.errors_seen;
    disconnects = u_monitor_b.disconnects + u_monitor_a.disconnects;
    injected = u_channel_ab.injected;
    inject_ab(4, 1'b0);
    check_equal("lane errors at B after a burst of 4", u_monitor_b.errors_seen - errors, 4);
    step(500);
    inject_ab(1, 1'b0);
    step(500);
    inject_ab(3, 1'b0);
    step(500);
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 8);
    check_equal("injected words", u_channel_ab.injected - injected, 8);
    check_equal("disconnects", u_monitor_b.disconnects + u_monitor_a.disconnects - disconnects, 0);
    errors = u_monitor_a.errors_seen;
    inject_ba(4);
    step(500);
    check_equal("lane errors at A after a burst of 4", u_monitor_a.errors_seen - errors, 4);
    check_equal("disconnects", u_monitor_b.disconnects + u_monitor_a.disconnects - disconnects, 0);
  endtask

  // Case: a long burst disconnects
  task automatic case_long_burst();
    int disconnects;
    int far_resets;
    $display("[%0d] case: long burst disconnects", cycle);
    wait_active(3000, "long burst");
    disconnects = u_monitor_b.disconnects;
    far_resets = u_monitor_a.far_resets + u_monitor_b.far_resets;
    u_channel_ab.damage_left = 16;
    wait_disconnect_b(disconnects, 200, "long burst");
    u_channel_ab.damage_left = 0;
    wait_active(REINIT_LIMIT + 500, "after long burst");
    check_reinit("long burst");
    check_equal("far link resets after a disconnect",
                u_monitor_a.far_resets + u_monitor_b.far_resets - far_resets, 0);
  endtask

  // Case: both ALIGN words of a pair damaged
  task automatic case_align_pair_lost();
    int errors;
    int missing;
    $display("[%0d] case: damaged ALIGN pair is missing", cycle);
    wait_active(3000, "ALIGN pair");
    u_channel_ab.elastic_percent = 0;
    step(300);
    errors  = u_monitor_b.errors_seen;
    missing = u_monitor_b.missing_pairs;
    inject_ab(2, 1'b1);
    step(2 * int'(align_interval) + 100);
    check_equal("missing pairs", u_monitor_b.missing_pairs - missing, 1);
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 3);
    u_channel_ab.elastic_percent = 10;
  endtask

  // Case: damage from the second ALIGN word of a pair, which the descrambler
  // must take as the pair's end
  task automatic case_second_align_damaged(int words);
    int errors;
    int checked;
    $display("[%0d] case: %0d words damaged from the second ALIGN word", cycle, words);
    wait_active(3000, "second ALIGN word");
    u_channel_ab.elastic_percent = 0;
    step(300);
    errors = u_monitor_b.errors_seen;
    checked = u_monitor_b.words_checked;
    u_channel_ab.damage_align_skip = 1;
    inject_ab(words, 1'b1);
    step(int'(align_interval) + 100);
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, words);
    if (u_monitor_b.words_checked - checked < int'(align_interval)) fail("too few words checked");
    u_channel_ab.elastic_percent = 10;
  endtask

  // Case: one damaged word that reads K28.1, from four words before a pair's
  // first word to the first word itself, and on a data word. The lane passes
  // it up as K28.1 only where it stands in for an ALIGN word, which the
  // monitor checks on every damaged word.
  task automatic case_align_code_damage();
    int errors;
    int disconnects;
    int slots;
    int outside;
    logic [7:0] saved_threshold;
    $display("[%0d] case: damaged words that read K28.1", cycle);
    wait_active(3000, "K28.1 damage");
    saved_threshold = error_threshold;
    error_threshold = 8'd255;
    u_channel_ab.elastic_percent = 0;
    step(3 * int'(align_interval) + 100);
    errors = u_monitor_b.errors_seen;
    disconnects = u_monitor_b.disconnects;
    slots = u_monitor_b.slots_damaged;
    outside = u_monitor_b.align_codes_outside;
    u_channel_ab.damage_align_code = 1'b1;
    for (int lead = 4; lead >= 0; lead--) begin
      u_channel_ab.damage_lead = lead;
      inject_ab(1, lead == 0);
      step(int'(align_interval) + 100);
      $display("[%0d]   %0d words before the pair: %0d lane errors so far", cycle, lead,
               u_monitor_b.errors_seen - errors);
    end
    u_channel_ab.damage_lead = 0;
    for (int i = 0; i < 4; i++) begin
      step(int'($urandom_range(int'(align_interval))));
      inject_ab(1, 1'b0);
    end
    step(int'(align_interval) + 100);
    u_channel_ab.damage_align_code = 1'b0;
    error_threshold = saved_threshold;
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 9);
    check_equal("disconnects at B", u_monitor_b.disconnects - disconnects, 0);
    check_equal("damaged words taken as ALIGN words", u_monitor_b.slots_damaged - slots, 1);
    if (u_monitor_b.align_codes_outside - outside < 4) fail("too few K28.1 words outside a pair");
    u_channel_ab.elastic_percent = 10;
  endtask

  // Lose the next regular pair from A to B and check the lane errors that it gives
  task automatic lose_regular_pair(string what);
    int errors;
    int missing;
    errors = u_monitor_b.errors_seen;
    missing = u_monitor_b.missing_pairs;
    u_channel_ab.target_regular = 1'b1;
    inject_ab(2, 1'b1);
    u_channel_ab.target_regular = 1'b0;
    step(2 * 256);
    check_equal($sformatf("lane errors at B, %s", what), u_monitor_b.errors_seen - errors, 3);
    check_equal($sformatf("missing pairs, %s", what), u_monitor_b.missing_pairs - missing, 1);
  endtask

  // Ask A for a switching pair a few rows after a regular pair, and wait until it is sent
  task automatic switch_a(logic [3:0] tag, int interval);
    int sent;
    while (u_source_a.rows != 5) step(1);
    sent = u_source_a.switches_sent + u_source_a.switches_taken_by_regular;
    u_source_a.switch_tag = tag;
    u_source_a.switch_interval = interval;
    u_source_a.switch_request = 1'b1;
    while (u_source_a.switches_sent + u_source_a.switches_taken_by_regular == sent) step(1);
  endtask

  // Case: B takes the interval of each gap from the tag of the pair before it
  // A's tag 3 is in force at B. Tag 4 is agreed and awaited, at another interval, and A
  // switches to it. Lost regular pairs are placed at the interval of the newest tag seen,
  // before the switch, after it, and once B has put tag 4 in force. A damaged switching
  // pair leaves the data right.
  task automatic case_interval_by_tag();
    int errors;
    int missing;
    int disconnects;
    int new_interval;
    logic [7:0] saved_threshold;
    new_interval = (align_interval >= 8'd150) ? 48 : int'(align_interval) + 90;
    $display("[%0d] case: ALIGN interval by tag, %0d then %0d", cycle, align_interval,
             new_interval);
    wait_active(3000, "interval by tag");
    saved_threshold = error_threshold;
    error_threshold = 8'd255;
    u_channel_ab.elastic_percent = 0;
    disconnects = u_monitor_b.disconnects;
    u_source_a.tag_now = 4'd3;
    u_source_a.interval_now = int'(align_interval);
    u_source_a.fixed_tag = 1'b1;
    step(3 * 256);
    lose_regular_pair("old tag in force");

    b_rx_tag_new = 4'd4;
    b_rx_interval_new = 8'(new_interval);
    b_rx_new_valid = 1'b1;
    step(100);
    errors = u_monitor_b.errors_seen;
    switch_a(4'd4, new_interval);
    $display("[%0d]   A switched to tag 4", cycle);
    lose_regular_pair("first regular pair of the new tag");
    step(3 * 256);
    check_equal("gap of the new tag at B", u_monitor_b.gap_interval, new_interval);

    b_rx_interval = 8'(new_interval);
    b_rx_new_valid = 1'b0;
    step(3 * 256);
    lose_regular_pair("new tag in force");

    // Switch back with a damaged switching pair
    b_rx_tag_new = 4'd5;
    b_rx_interval_new = align_interval;
    b_rx_new_valid = 1'b1;
    step(100);
    errors = u_monitor_b.errors_seen;
    missing = u_monitor_b.missing_pairs;
    u_channel_ab.target_switching = 1'b1;
    u_channel_ab.damage_at_align = 1'b1;
    u_channel_ab.damage_left = 2;
    switch_a(4'd5, int'(align_interval));
    while (u_channel_ab.damage_left > 0) step(1);
    u_channel_ab.target_switching = 1'b0;
    step(3 * 256);
    check_equal("lane errors at B for a damaged switching pair", u_monitor_b.errors_seen - errors,
                2);
    check_equal("missing pairs for a damaged switching pair", u_monitor_b.missing_pairs - missing,
                0);
    check_equal("gap of the tag after the damaged switch", u_monitor_b.gap_interval,
                int'(align_interval));
    b_rx_interval = align_interval;
    b_rx_new_valid = 1'b0;
    step(3 * 256);
    lose_regular_pair("back at the first interval");

    check_equal("disconnects at B", u_monitor_b.disconnects - disconnects, 0);
    u_source_a.fixed_tag = 1'b0;
    u_source_a.interval_now = 0;
    u_channel_ab.elastic_percent = 10;
    error_threshold = saved_threshold;
  endtask

  // Case: bursts of 2 to 4 words at every offset around a regular or a switching pair
  task automatic case_burst_offsets(bit switching);
    int errors;
    int disconnects;
    logic [7:0] saved_threshold;
    $display("[%0d] case: bursts around a %s pair", cycle, switching ? "switching" : "regular");
    wait_active(3000, "burst offsets");
    saved_threshold = error_threshold;
    error_threshold = 8'd255;
    u_channel_ab.elastic_percent = 0;
    disconnects = u_monitor_b.disconnects;
    step(3 * 256);
    for (int words = 2; words <= 4; words++) begin
      for (int start = -words; start <= 1; start++) begin
        errors = u_monitor_b.errors_seen;
        u_channel_ab.target_regular = !switching;
        u_channel_ab.target_switching = switching;
        if (start < 0) begin
          u_channel_ab.damage_lead = -start;
          u_channel_ab.damage_at_align = 1'b0;
        end else begin
          u_channel_ab.damage_lead = 0;
          u_channel_ab.damage_align_skip = start;
          u_channel_ab.damage_at_align = 1'b1;
        end
        u_channel_ab.damage_left = words;
        if (switching) switch_a(4'($urandom), 0);
        while (u_channel_ab.damage_left > 0) step(1);
        step(2 * 256);
        $display("[%0d]   %0d words from word %0d of the pair: %0d lane errors", cycle, words,
                 start, u_monitor_b.errors_seen - errors);
        if (u_monitor_b.errors_seen - errors < words) fail("burst not counted in full");
      end
    end
    u_channel_ab.target_regular = 1'b0;
    u_channel_ab.target_switching = 1'b0;
    u_channel_ab.damage_lead = 0;
    check_equal("disconnects at B", u_monitor_b.disconnects - disconnects, 0);
    u_channel_ab.elastic_percent = 10;
    error_threshold = saved_threshold;
  endtask

  // Case: the words of two regular ALIGN pairs in a row replaced, found as two
  // missing pairs within 2 * ALIGN_INTERVAL + 9 words of the first
  task automatic case_missing_pairs(logic [3:0] damaged_words, string what);
    int errors;
    int missing;
    int disconnects;
    int limit;
    longint unsigned start;
    $display("[%0d] case: words of two ALIGN pairs replaced by %s words", cycle, what);
    wait_active(3000, what);
    u_channel_ab.elastic_percent = 0;
    step(3 * 256);
    errors = u_monitor_b.errors_seen;
    missing = u_monitor_b.missing_pairs;
    disconnects = u_monitor_b.disconnects;
    u_channel_ab.target_regular = 1'b1;
    u_channel_ab.replace_index = 0;
    u_channel_ab.replace_damaged = damaged_words;
    u_channel_ab.replace_left = 4;
    while (u_channel_ab.replace_index == 0) step(1);
    start = cycle;
    limit = 2 * int'(align_interval) + 9 + DISCONNECT_STAGES;
    wait_disconnect_b(disconnects, limit, what);
    $display("[%0d]   disconnected %0d cycles after the first replaced word (limit %0d)", cycle,
             cycle - start, limit);
    u_channel_ab.replace_left = 0;
    u_channel_ab.target_regular = 1'b0;
    check_equal("missing pairs", u_monitor_b.missing_pairs - missing, 2);
    if (damaged_words == 4'b0000) check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 2);
    u_channel_ab.elastic_percent = 10;
    wait_active(REINIT_LIMIT + 500, "after two missing pairs");
    check_reinit(what);
  endtask

  // Case: a regular pair lost right after the lane comes up is placed at word P
  task automatic case_lost_after_lock();
    int errors;
    int missing;
    logic [7:0] saved_threshold;
    $display("[%0d] case: pair lost right after lock", cycle);
    wait_active(3000, "lost after lock");
    saved_threshold = error_threshold;
    error_threshold = 8'd255;
    u_channel_ab.elastic_percent = 0;
    u_channel_ab.lol_force = 1'b1;
    step(10);
    u_channel_ab.lol_force = 1'b0;
    while (b_active) step(1);
    while (!b_active) step(1);
    errors = u_monitor_b.errors_seen;
    missing = u_monitor_b.missing_pairs;
    u_channel_ab.target_regular = 1'b1;
    u_channel_ab.damage_align_skip = 2;
    inject_ab(2, 1'b1);
    u_channel_ab.target_regular = 1'b0;
    step(3 * 256);
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 3);
    check_equal("missing pairs", u_monitor_b.missing_pairs - missing, 1);
    u_channel_ab.elastic_percent = 10;
    error_threshold = saved_threshold;
  endtask

  // Case: loss of lock disconnects
  task automatic case_loss_of_lock();
    int disconnects;
    int far_resets;
    $display("[%0d] case: loss of lock", cycle);
    wait_active(3000, "loss of lock");
    step(200);
    disconnects = u_monitor_b.disconnects;
    far_resets = u_monitor_a.far_resets + u_monitor_b.far_resets;
    u_channel_ab.lol_force = 1'b1;
    step(10);
    u_channel_ab.lol_force = 1'b0;
    check_equal("disconnects at B", u_monitor_b.disconnects - disconnects, 1);
    wait_active(REINIT_LIMIT + 500, "after loss of lock");
    check_reinit("loss of lock");
    check_equal("far link resets after a disconnect",
                u_monitor_a.far_resets + u_monitor_b.far_resets - far_resets, 0);
  endtask

  // Word kinds a stuck lane can freeze on
  typedef enum int {
    STUCK_ON_DATA,
    STUCK_ON_CONTROL,
    STUCK_ON_ALIGN,
    STUCK_ON_IDLE
  } stuck_kind_e;

  function automatic bit word_is(stuck_kind_e kind, logic [31:0] data, logic [3:0] k);
    unique case (kind)
      STUCK_ON_DATA: return k == K_DATA;
      STUCK_ON_ALIGN: return k == K_CONTROL && data[7:0] == CODE_ALIGN;
      STUCK_ON_IDLE: return k == K_CONTROL && (data == WORD_IDLE || data == WORD_IDLE_ALTERNATE);
      default: return k == K_CONTROL && data[7:0] != CODE_ALIGN && data[7:0] != CODE_IDLE_INIT;
    endcase
  endfunction

  // Freeze the A to B channel on the next word of a kind
  task automatic stick_ab(stuck_kind_e kind);
    int waited;
    waited = 0;
    while (!word_is(
        kind, u_channel_ab.stuck_word.data, u_channel_ab.stuck_word.k
    )) begin
      if (waited > 20000) fail($sformatf("no word of kind %0d to stick on", kind));
      step(1);
      waited++;
    end
    u_channel_ab.stuck = 1'b1;
  endtask

  // A lane that fails with a changing pattern is found at its second missing pair
  function automatic int stuck_pairs_limit();
    return 2 * int'(align_interval) + 9 + DISCONNECT_STAGES;
  endfunction

  // Case: stuck lane that flips one data bit every word, so that it makes no
  // run and is found by its missing ALIGN pairs
  task automatic case_stuck();
    int errors;
    int missing;
    longint unsigned start;
    $display("[%0d] case: stuck lane toggling a data word, found by missing ALIGN pairs", cycle);
    wait_active(3000, "stuck lane");
    step(300);
    errors = u_monitor_b.errors_seen;
    missing = u_monitor_b.missing_pairs;
    u_channel_ab.stuck_toggle = 1'b1;
    stick_ab(STUCK_ON_DATA);
    start = cycle;
    wait_disconnect_b(u_monitor_b.disconnects, stuck_pairs_limit(), "stuck lane");
    u_channel_ab.stuck = 1'b0;
    u_channel_ab.stuck_toggle = 1'b0;
    $display("[%0d]   disconnected %0d cycles after the lane stuck", cycle, cycle - start);
    check_equal("missing pairs", u_monitor_b.missing_pairs - missing, 2);
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 2);
    wait_active(REINIT_LIMIT + 500, "after stuck lane");
    check_reinit("stuck lane");
  endtask

  // Case: stuck lane found by its run of equal words, within a bound that does
  // not depend on the ALIGN interval
  task automatic case_stuck_run(stuck_kind_e kind, int limit, string what);
    int repeats;
    longint unsigned start;
    $display("[%0d] case: stuck lane on %s", cycle, what);
    wait_active(3000, what);
    step(300);
    repeats = u_monitor_b.repeats;
    stick_ab(kind);
    start = cycle;
    wait_disconnect_b(u_monitor_b.disconnects, limit, what);
    u_channel_ab.stuck = 1'b0;
    $display("[%0d]   disconnected %0d cycles after the lane stuck, %0d repeats damaged", cycle,
             cycle - start, u_monitor_b.repeats - repeats);
    if (kind == STUCK_ON_CONTROL && u_monitor_b.repeats == repeats) begin
      fail("no repeat of the stuck control word was damaged");
    end
    wait_active(REINIT_LIMIT + 500, $sformatf("after %s", what));
    check_reinit(what);
  endtask

  // Case: a control word received twice in a row is damaged, and the lane stays up
  task automatic case_repeat();
    int repeats;
    int disconnects;
    $display("[%0d] case: control word repeated for two cycles", cycle);
    wait_active(3000, "repeat");
    step(300);
    repeats = u_monitor_b.repeats;
    disconnects = u_monitor_b.disconnects;
    stick_ab(STUCK_ON_CONTROL);
    step(2);
    u_channel_ab.stuck = 1'b0;
    step(60);
    check_equal("repeats damaged", u_monitor_b.repeats - repeats, 2);
    check_equal("disconnects", u_monitor_b.disconnects - disconnects, 0);
  endtask

  // Case: a constant payload makes no run on the line and does not disconnect
  task automatic case_constant_payload(logic [31:0] word);
    int disconnects;
    int errors;
    int sent;
    $display("[%0d] case: constant payload %08h for %0d words", cycle, word, CONSTANT_WORDS);
    wait_active(3000, "constant payload");
    step(300);
    disconnects = u_monitor_b.disconnects + u_monitor_a.disconnects;
    errors = u_monitor_b.errors_seen;
    u_monitor_b.longest_run = 0;
    sent = u_source_a.scrambled_sent;
    u_source_a.constant_word = word;
    u_source_a.constant_payload = 1'b1;
    step(CONSTANT_WORDS);
    u_source_a.constant_payload = 1'b0;
    step(CHANNEL_LATENCY + 20);
    $display("[%0d]   %0d data words scrambled, longest run on the line %0d", cycle,
             u_source_a.scrambled_sent - sent, u_monitor_b.longest_run);
    if (u_source_a.scrambled_sent - sent < CONSTANT_WORDS / 2) fail("too few payload words sent");
    if (u_monitor_b.longest_run > 2) fail("run of more than two equal words on a healthy lane");
    check_equal("lane errors at B", u_monitor_b.errors_seen - errors, 0);
    check_equal("disconnects", u_monitor_b.disconnects + u_monitor_a.disconnects - disconnects, 0);
  endtask

  // Case: role changes
  task automatic case_roles();
    int disconnects_a;
    int disconnects_b;
    $display("[%0d] case: cold spare and hot spare roles", cycle);
    wait_active(3000, "roles");
    step(200);
    disconnects_a = u_monitor_a.disconnects;
    disconnects_b = u_monitor_b.disconnects;
    u_monitor_a.reinit_ignore = 1'b1;
    u_monitor_b.reinit_ignore = 1'b1;
    role_a = ROLE_COLD;
    step(2);
    if (a_state != 3'(LANE_OFF) || !a_pd) fail("cold spare did not power down at once");
    step(600);
    check_equal("disconnects at A", u_monitor_a.disconnects - disconnects_a, 0);
    check_equal("disconnects at B", u_monitor_b.disconnects - disconnects_b, 1);
    role_a = ROLE_ACTIVE;
    wait_active(REINIT_LIMIT + 500, "after cold spare");
    u_monitor_a.reinit_ignore = 1'b0;
    u_monitor_b.reinit_ignore = 1'b0;
    disconnects_a = u_monitor_a.disconnects;
    disconnects_b = u_monitor_b.disconnects;
    role_a = ROLE_HOT;
    role_b = ROLE_HOT;
    step(3000);
    if (!a_active || !b_active) fail("hot spare role left ACTIVE");
    role_a = ROLE_ACTIVE;
    role_b = ROLE_ACTIVE;
    check_equal("disconnects",
                u_monitor_a.disconnects + u_monitor_b.disconnects - disconnects_a - disconnects_b,
                0);
  endtask

  // Case: a one-way lane, then both directions again
  task automatic case_one_way();
    int disconnects;
    int errors_b;
    $display("[%0d] case: one-way lane", cycle);
    wait_active(3000, "one-way");
    step(200);
    disconnects = u_monitor_a.disconnects + u_monitor_b.disconnects;
    errors_b = u_monitor_b.errors_seen;

    // B stops using its receiver first, then A's transmitter goes quiet
    dir_b = DIR_OUT;
    step(4);
    u_monitor_b.rx_off = 1'b1;
    u_source_a.tx_off = 1'b1;
    dir_a = DIR_IN;
    step(4);
    if (!a_tx_quiet) fail("inbound-only lane still transmits");
    if (b_tx_quiet) fail("outbound-only lane went quiet");
    step(1000);
    if (!a_active || !b_active) fail("one-way lane left ACTIVE");
    if (!a_tx_quiet) fail("inbound-only lane transmits again");
    check_equal("disconnects on a one-way lane",
                u_monitor_a.disconnects + u_monitor_b.disconnects - disconnects, 0);
    check_equal("lane errors at an unused receiver", u_monitor_b.errors_seen - errors_b, 0);

    // Both directions again: each end restarts, which is no disconnect
    u_monitor_a.wake_ok = 1'b1;
    u_monitor_b.wake_ok = 1'b1;
    u_monitor_a.reinit_ignore = 1'b1;
    u_monitor_b.reinit_ignore = 1'b1;
    dir_a = DIR_BOTH;
    dir_b = DIR_BOTH;
    step(3);
    if (a_state != 3'(LANE_QUIET) || b_state != 3'(LANE_QUIET))
      fail("widened lane did not restart");
    u_monitor_b.rx_off = 1'b0;
    u_source_a.tx_off  = 1'b0;
    wait_active(REINIT_LIMIT + 500, "after one-way");
    u_monitor_a.wake_ok = 1'b0;
    u_monitor_b.wake_ok = 1'b0;
    u_monitor_a.reinit_ignore = 1'b0;
    u_monitor_b.reinit_ignore = 1'b0;
    check_equal("disconnects after waking a one-way lane",
                u_monitor_a.disconnects + u_monitor_b.disconnects - disconnects, 0);
  endtask

  // Case: reset of one end in mid-traffic
  task automatic case_reset_one_end();
    int far_resets_a;
    int far_resets_b;
    $display("[%0d] case: reset of end A alone", cycle);
    wait_active(3000, "reset A");
    step(300);
    far_resets_a = u_monitor_a.far_resets;
    far_resets_b = u_monitor_b.far_resets;
    rst_a_n = 1'b0;
    step(6);
    rst_a_n = 1'b1;
    wait_active(REINIT_LIMIT + 500, "after reset of A");
    check_equal("far link resets at B", u_monitor_b.far_resets - far_resets_b, 1);
    check_equal("far link resets at A", u_monitor_a.far_resets - far_resets_a, 0);

    // Turn A off in the first cycle after its reset
    step(300);
    far_resets_b = u_monitor_b.far_resets;
    u_monitor_b.reinit_ignore = 1'b1;
    rst_a_n = 1'b0;
    step(6);
    rst_a_n = 1'b1;
    role_a  = ROLE_COLD;
    step(2);
    if (a_state != 3'(LANE_OFF) || !a_pd) fail("A not off after a role change right after reset");
    step(300);
    role_a = ROLE_ACTIVE;
    wait_active(REINIT_LIMIT + 500, "after reset of A with a role change");
    u_monitor_b.reinit_ignore = 1'b0;
    check_equal("far link resets at B", u_monitor_b.far_resets - far_resets_b, 1);
  endtask

  // Case: INIT loss of lock and timeout
  task automatic case_init_timeout();
    int waited;
    $display("[%0d] case: loss of lock and timeout in INIT2", cycle);
    wait_active(3000, "INIT timeout");
    u_monitor_a.reinit_ignore = 1'b1;
    u_monitor_b.reinit_ignore = 1'b1;
    u_channel_ab.lol_force = 1'b1;
    step(10);
    u_channel_ab.lol_force = 1'b0;
    waited = 0;
    while (b_state != 3'(LANE_INIT2)) begin
      if (waited > 3000) fail("B never reached INIT2");
      step(1);
      waited++;
    end
    u_channel_ab.lol_force = 1'b1;
    step(8);
    u_channel_ab.lol_force = 1'b0;
    if (b_state != 3'(LANE_INIT1)) fail("loss of lock in INIT2 did not return to INIT1");
    waited = 0;
    while (b_state != 3'(LANE_INIT2)) begin
      if (waited > 3000) fail("B never reached INIT2 again");
      step(1);
      waited++;
    end
    u_channel_ab.damage_all = 1'b1;
    waited = 0;
    while (b_state == 3'(LANE_INIT2)) begin
      if (waited > INIT_TIMEOUT + 100) fail("INIT2 did not time out");
      step(1);
      waited++;
    end
    if (b_state != 3'(LANE_INIT1)) fail("INIT2 timeout did not return to INIT1");
    step(2);
    check_equal("cycles in INIT2 before the timeout", int'(b_state_dwell), INIT_TIMEOUT);
    u_channel_ab.damage_all = 1'b0;
    wait_active(3 * INIT_TIMEOUT, "after INIT timeout");
    u_monitor_a.reinit_ignore = 1'b0;
    u_monitor_b.reinit_ignore = 1'b0;
  endtask

  // Case: runs of 7 good INIT words never advance, runs of 8 do
  task automatic case_run_length();
    int waited;
    $display("[%0d] case: INIT run length", cycle);
    wait_active(3000, "run length");
    u_monitor_a.reinit_ignore = 1'b1;
    u_monitor_b.reinit_ignore = 1'b1;
    u_channel_ab.lol_force = 1'b1;
    step(10);
    u_channel_ab.lol_force = 1'b0;
    u_channel_ab.damage_period = RUN_LENGTH;
    for (int i = 0; i < 3000; i++) begin
      if (b_state inside {3'(LANE_INIT2), 3'(LANE_INIT3), 3'(LANE_ACTIVE)}) begin
        fail("runs of 7 good INIT words advanced the handshake");
      end
      step(1);
    end
    if (b_state != 3'(LANE_INIT1)) fail("B not in INIT1 with runs of 7 good words");
    $display("[%0d]   runs of 7 good words held B in INIT1", cycle);
    u_channel_ab.damage_period = RUN_LENGTH + 1;
    waited = 0;
    while (b_state != 3'(LANE_INIT2)) begin
      if (waited > 500) fail("runs of 8 good INIT words did not advance");
      step(1);
      waited++;
    end
    u_channel_ab.damage_period = 0;
    $display("[%0d]   runs of 8 good words moved B to INIT2", cycle);
    wait_active(3 * INIT_TIMEOUT, "after run length");
    u_monitor_a.reinit_ignore = 1'b0;
    u_monitor_b.reinit_ignore = 1'b0;
  endtask

  // Case: one end in standby
  task automatic case_standby();
    int far_resets_a;
    int far_resets_b;
    $display("[%0d] case: end A in standby", cycle);
    far_resets_a = u_monitor_a.far_resets;
    far_resets_b = u_monitor_b.far_resets;
    standby_a = 1'b1;
    a_seen_standby = 1'b0;
    reset_all();
    wait_active(3000, "standby");
    if (!a_seen_standby) fail("A never waited in STANDBY");
    check_equal("far link resets at A", u_monitor_a.far_resets - far_resets_a, 1);
    check_equal("far link resets at B", u_monitor_b.far_resets - far_resets_b, 1);
    step(2000);
  endtask

  // Case: both ends in standby, then B started by a role change
  task automatic case_both_standby();
    int far_resets_a;
    int far_resets_b;
    $display("[%0d] case: both ends in standby", cycle);
    far_resets_a = u_monitor_a.far_resets;
    far_resets_b = u_monitor_b.far_resets;
    standby_a = 1'b1;
    standby_b = 1'b1;
    reset_all();
    step(1000);
    u_channel_ab.noise = 1'b1;
    u_channel_ba.noise = 1'b1;
    step(2000);
    u_channel_ab.noise = 1'b0;
    u_channel_ba.noise = 1'b0;
    if (a_state != 3'(LANE_STANDBY) || b_state != 3'(LANE_STANDBY)) begin
      fail("both ends in standby must wait, even with line noise");
    end
    role_a = ROLE_COLD;
    step(8);
    if (a_state != 3'(LANE_OFF)) fail("cold spare role did not turn A off");
    role_a = ROLE_ACTIVE;
    step(8);
    if (a_state != 3'(LANE_STANDBY)) fail("A left OFF for another state than STANDBY");
    standby_b = 1'b0;
    role_b = ROLE_OFF;
    step(8);
    if (b_state != 3'(LANE_OFF) || !b_pd) fail("off role did not power down");
    role_b = ROLE_ACTIVE;
    wait_active(3000, "standby wake-up");
    check_equal("far link resets at A", u_monitor_a.far_resets - far_resets_a, 1);
    check_equal("far link resets at B", u_monitor_b.far_resets - far_resets_b, 1);
    standby_a = 1'b0;
    step(2000);
  endtask

  // Change the error window and threshold while the lanes are down, and wait for them again
  task automatic set_error_config(input logic [15:0] window, input logic [7:0] threshold,
                                  input string what);
    u_channel_ab.lol_force = 1'b1;
    step(10);
    u_channel_ab.lol_force = 1'b0;
    error_window = window;
    error_threshold = threshold;
    wait_active(REINIT_LIMIT + 500, what);
  endtask

  // Enter an error-count case with its own window and threshold, and leave it with the saved ones
  logic [15:0] saved_error_window;
  logic [7:0] saved_error_threshold;

  task automatic enter_error_config(input logic [15:0] window, input logic [7:0] threshold,
                                    input string what);
    wait_active(3000, what);
    saved_error_window = error_window;
    saved_error_threshold = error_threshold;
    u_monitor_a.reinit_ignore = 1'b1;
    u_monitor_b.reinit_ignore = 1'b1;
    set_error_config(window, threshold, what);
  endtask

  task automatic leave_error_config(input string what);
    set_error_config(saved_error_window, saved_error_threshold, {"after ", what});
    u_monitor_a.reinit_ignore = 1'b0;
    u_monitor_b.reinit_ignore = 1'b0;
  endtask

  // Case: short error windows, with single errors at random gaps
  task automatic case_error_window(int errors);
    int disconnects;
    $display("[%0d] case: error window of 64 cycles, threshold 2", cycle);
    enter_error_config(64, 2, "error window");
    disconnects = u_monitor_b.disconnects;
    for (int i = 0; i < errors; i++) begin
      wait_active(REINIT_LIMIT + 500, "error window");
      step(1 + int'($urandom_range(40)));
      u_channel_ab.damage_left = 1;
      while (u_channel_ab.damage_left > 0) step(1);
    end
    step(20);
    $display("[%0d]   %0d disconnects at B", cycle, u_monitor_b.disconnects - disconnects);
    if (u_monitor_b.disconnects - disconnects < 2) fail("short windows never disconnected");

    leave_error_config("error window");
  endtask

  // Case: deskew errors count toward the error threshold
  task automatic case_deskew_errors();
    int disconnects;
    $display("[%0d] case: deskew errors in the error window, threshold 2", cycle);
    enter_error_config(3000, 2, "deskew errors");
    disconnects = u_monitor_b.disconnects;

    // Add one damaged word and two deskew errors within one window
    step(100);
    inject_ab(1, 1'b0);
    for (int i = 0; i < 2; i++) begin
      step(30);
      check_equal("disconnects at B before the deskew error", u_monitor_b.disconnects -
                  disconnects, 0);
      b_deskew_error = 1'b1;
      step(1);
      b_deskew_error = 1'b0;
    end
    wait_disconnect_b(disconnects, DISCONNECT_STAGES, "third lane error, a deskew error");
    check_equal("disconnects at B", u_monitor_b.disconnects - disconnects, 1);

    leave_error_config("deskew errors");
  endtask

  // Case: one end falls back from INIT3 to INIT1 while the other is already ACTIVE
  task automatic case_far_restart();
    int waited;
    bit b_behind;
    $display("[%0d] case: far end back in INIT1 while the near end is ACTIVE", cycle);
    reset_all();

    // Hold B back so that the two ends reach ACTIVE apart
    waited = 0;
    while (b_state != 3'(LANE_INIT3)) begin
      if (waited > 3000) fail("B never reached INIT3");
      step(1);
      waited++;
    end
    u_channel_ab.damage_period = RUN_LENGTH;

    waited = 0;
    while (!(a_active && b_state == 3'(LANE_INIT3)) &&
           !(b_active && a_state == 3'(LANE_INIT3))) begin
      if (waited > 3000) fail("the ends never reached ACTIVE apart");
      step(1);
      waited++;
    end
    u_channel_ab.damage_period = 0;
    b_behind = a_active;
    if (b_behind) u_channel_ab.lol_force = 1'b1;
    else u_channel_ba.lol_force = 1'b1;
    step(5);
    u_channel_ab.lol_force = 1'b0;
    u_channel_ba.lol_force = 1'b0;
    if ((b_behind ? b_state : a_state) != 3'(LANE_INIT1)) begin
      fail("loss of lock in INIT3 did not return to INIT1");
    end
    $display("[%0d]   end %s back in INIT1, the other end in state %0d", cycle,
             b_behind ? "B" : "A", b_behind ? a_state : b_state);
    wait_active(REINIT_LIMIT + 3 * INIT_TIMEOUT, "after one end fell back to INIT1");
  endtask

  // Case: random faults under traffic
  task automatic case_random(int events);
    int choice;
    int count_before;
    $display("[%0d] case: %0d random fault events", cycle, events);
    u_channel_ab.elastic_percent = 20;
    u_channel_ba.elastic_percent = 20;
    for (int event_index = 0; event_index < events; event_index++) begin
      wait_active(REINIT_LIMIT + 3 * INIT_TIMEOUT, "random phase");
      step(500 + int'($urandom_range(3000)));
      choice = int'($urandom_range(99));
      if (choice < 45) begin
        if ($urandom_range(1) == 0) inject_ab(1 + int'($urandom_range(3)), 1'b0);
        else inject_ba(1 + int'($urandom_range(3)));
      end else if (choice < 60) begin
        inject_ab(1 + int'($urandom_range(3)), 1'b1);
      end else if (choice < 70) begin
        u_channel_ba.lol_force = 1'b1;
        step(1 + int'($urandom_range(20)));
        u_channel_ba.lol_force = 1'b0;
      end else if (choice < 80) begin
        count_before = u_monitor_b.disconnects;
        u_channel_ab.stuck = 1'b1;
        wait_disconnect_b(count_before, 3 * int'(align_interval) + 100, "random stuck lane");
        u_channel_ab.stuck = 1'b0;
      end else begin
        u_channel_ab.damage_left = 5 + int'($urandom_range(12));
        while (u_channel_ab.damage_left > 0 && b_active) step(1);
        u_channel_ab.damage_left = 0;
      end
    end
    wait_active(REINIT_LIMIT + 3 * INIT_TIMEOUT, "end of random phase");
    step(1000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("align_interval=%d", align_interval)) align_interval = 64;
    send_interval_a = align_interval;
    b_rx_interval = align_interval;
    b_rx_new_valid = 1'b0;
    b_rx_tag_new = 4'h0;
    b_rx_interval_new = align_interval;
    b_deskew_error = 1'b0;
    if (!$value$plusargs("error_window=%d", error_window)) error_window = 16384;
    if (!$value$plusargs("error_threshold=%d", error_threshold)) error_threshold = 8;
    if (!$value$plusargs("quiet_time=%d", quiet_time)) quiet_time = 128;
    void'($urandom(seed));
    $display("lane test: lane %0d, crossed with %0d, seed %0d", LANE_INDEX, CROSSED_INDEX, seed);
    $display("ALIGN interval %0d, error window %0d, threshold %0d, quiet %0d", align_interval,
             error_window, error_threshold, quiet_time);

    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    role_a = ROLE_ACTIVE;
    role_b = ROLE_ACTIVE;
    standby_a = 1'b0;
    standby_b = 1'b0;
    rst_cross_n = 1'b0;
    step(8);
    rst_cross_n = 1'b1;
    u_channel_ab.elastic_percent = 10;
    u_channel_ba.elastic_percent = 10;

    if ($test$plusargs("far_restart")) begin
      case_far_restart();
      $display("TEST PASSED");
      $finish;
    end

    case_both_started();
    case_elastic();
    case_bursts_pass();
    case_long_burst();
    case_align_pair_lost();
    case_second_align_damaged(1);
    case_second_align_damaged(3);
    case_align_code_damage();
    case_interval_by_tag();
    case_burst_offsets(1'b0);
    case_burst_offsets(1'b1);
    case_lost_after_lock();
    case_missing_pairs(4'b0000, "undamaged");
    case_missing_pairs(4'b1111, "damaged");
    case_missing_pairs(4'b1001, "damaged and undamaged");
    case_loss_of_lock();
    case_stuck();
    case_stuck_run(STUCK_ON_CONTROL, STUCK_LIMIT, "a control word");
    case_stuck_run(STUCK_ON_ALIGN, STUCK_LIMIT, "an ALIGN word");
    case_stuck_run(STUCK_ON_DATA, STUCK_LIMIT, "a data word");
    case_stuck_run(STUCK_ON_IDLE, STUCK_LIMIT, "an IDLE word");
    case_repeat();
    case_constant_payload(32'h0000_0000);
    case_constant_payload(32'hFFFF_FFFF);
    case_constant_payload(32'hA5C3_0F96);
    case_roles();
    case_one_way();
    case_reset_one_end();
    case_init_timeout();
    case_run_length();
    case_error_window(60);
    case_deskew_errors();
    case_standby();
    case_both_standby();
    case_random(40);

    $display("summary: B checked %0d words, %0d lane errors, %0d disconnects",
             u_monitor_b.words_checked, u_monitor_b.errors_seen, u_monitor_b.disconnects);
    $display("summary: A checked %0d words, %0d lane errors, %0d disconnects",
             u_monitor_a.words_checked, u_monitor_a.errors_seen, u_monitor_a.disconnects);
    $display("summary: longest reinitialization %0d cycles at B, %0d at A (limit %0d)",
             u_monitor_b.reinit_cycles_max, u_monitor_a.reinit_cycles_max, REINIT_LIMIT);
    $display("summary: crossed lanes in states %0d and %0d", c_state, d_state);
    $display("summary: %0d relocks from A to B with rotations %b, %0d from B to A with %b",
             u_channel_ab.relocks, u_channel_ab.rotations_seen, u_channel_ba.relocks,
             u_channel_ba.rotations_seen);
    if ((u_channel_ab.rotations_seen & u_channel_ba.rotations_seen) != 4'hF) begin
      fail("not every byte rotation was used in both directions");
    end
    if (u_monitor_b.reinit_cycles_max >= REINIT_LIMIT ||
        u_monitor_a.reinit_cycles_max >= REINIT_LIMIT) begin
      fail("reinitialization over the limit");
    end
    if (u_monitor_b.errors_seen != u_monitor_b.errors_expected ||
        u_monitor_a.errors_seen != u_monitor_a.errors_expected) begin
      fail("lane error count differs from the model");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
