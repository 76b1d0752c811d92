// PHY and channel model test

module ldg_phy_test;
  import ldg_tb_8b10b_pkg::*;

  localparam int LANES = 2;
  localparam int LATENCY = 40;
  localparam int MAX_SKEW = 16;
  localparam int LOCK_CYCLES = 16;
  localparam realtime PERIOD = 12.8ns;
  localparam int AB = 0;
  localparam int BA = 1;

  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  logic [LANES-1:0][WORD_BITS-1:0] a_tx_data;
  logic [LANES-1:0][WORD_BYTES-1:0] a_tx_k;
  logic [LANES-1:0] a_tx_quiet = '0;
  logic [LANES-1:0] a_pd = '0;
  logic [LANES-1:0][WORD_BITS-1:0] a_rx_data;
  logic [LANES-1:0][WORD_BYTES-1:0] a_rx_k;
  logic [LANES-1:0][WORD_BYTES-1:0] a_rx_cv;
  logic [LANES-1:0] a_rx_lol;
  logic [LANES-1:0][WORD_BITS-1:0] b_tx_data;
  logic [LANES-1:0][WORD_BYTES-1:0] b_tx_k;
  logic [LANES-1:0] b_tx_quiet = '0;
  logic [LANES-1:0] b_pd = '0;
  logic [LANES-1:0][WORD_BITS-1:0] b_rx_data;
  logic [LANES-1:0][WORD_BYTES-1:0] b_rx_k;
  logic [LANES-1:0][WORD_BYTES-1:0] b_rx_cv;
  logic [LANES-1:0] b_rx_lol;

  bit check_enable[2][LANES];
  bit align_tolerant = 1'b0;
  int latency[2][LANES];
  longint unsigned cycle = 0;
  int failures = 0;

  always @(posedge clk) cycle++;

  ldg_tb_link_channel #(
      .LANES(LANES),
      .LATENCY(LATENCY),
      .MAX_SKEW(MAX_SKEW),
      .LOCK_CYCLES(LOCK_CYCLES),
      .SEED(32'h1ED6_E201)
  ) u_link (
      .i_clk(clk),
      .i_a_tx_data(a_tx_data),
      .i_a_tx_k(a_tx_k),
      .i_a_tx_quiet(a_tx_quiet),
      .i_a_pd(a_pd),
      .o_a_rx_data(a_rx_data),
      .o_a_rx_k(a_rx_k),
      .o_a_rx_cv(a_rx_cv),
      .o_a_rx_lol(a_rx_lol),
      .i_b_tx_data(b_tx_data),
      .i_b_tx_k(b_tx_k),
      .i_b_tx_quiet(b_tx_quiet),
      .i_b_pd(b_pd),
      .o_b_rx_data(b_rx_data),
      .o_b_rx_k(b_rx_k),
      .o_b_rx_cv(b_rx_cv),
      .o_b_rx_lol(b_rx_lol)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_check
    ldg_phy_lane_check #(
        .TAG(2 * lane)
    ) u_a_to_b (
        .i_clk(clk),
        .i_enable(check_enable[AB][lane]),
        .i_align_tolerant(align_tolerant),
        .i_latency(latency[AB][lane]),
        .o_tx_data(a_tx_data[lane]),
        .o_tx_k(a_tx_k[lane]),
        .i_rx_data(b_rx_data[lane]),
        .i_rx_k(b_rx_k[lane]),
        .i_rx_cv(b_rx_cv[lane]),
        .i_rx_lol(b_rx_lol[lane])
    );

    ldg_phy_lane_check #(
        .TAG(2 * lane + 1)
    ) u_b_to_a (
        .i_clk(clk),
        .i_enable(check_enable[BA][lane]),
        .i_align_tolerant(align_tolerant),
        .i_latency(latency[BA][lane]),
        .o_tx_data(b_tx_data[lane]),
        .o_tx_k(b_tx_k[lane]),
        .i_rx_data(a_rx_data[lane]),
        .i_rx_k(a_rx_k[lane]),
        .i_rx_cv(a_rx_cv[lane]),
        .i_rx_lol(a_rx_lol[lane])
    );
  end

  task automatic expect_true(input bit condition, input string message);
    if (!condition) begin
      failures++;
      $display("  FAIL: %s", message);
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic clear_checks();
    gen_check[0].u_a_to_b.clear();
    gen_check[0].u_b_to_a.clear();
    gen_check[1].u_a_to_b.clear();
    gen_check[1].u_b_to_a.clear();
  endtask

  // Check a clean run on one checker
  task automatic expect_clean(input string name, input int words_checked, input int mismatches,
                              input int cv_words, input int latency_errors, input int minimum);
    $display("  %s: %0d words, %0d mismatches, %0d with cv, %0d latency errors", name,
             words_checked, mismatches, cv_words, latency_errors);
    expect_true(words_checked >= minimum, $sformatf("%s checked only %0d words", name, words_checked
                ));
    expect_true(mismatches == 0 && cv_words == 0 && latency_errors == 0, $sformatf(
                "%s saw damage on a clean link", name));
  endtask

  task automatic expect_all_clean(input int minimum);
    expect_clean("lane 0 A to B", gen_check[0].u_a_to_b.words_checked,
                 gen_check[0].u_a_to_b.mismatches, gen_check[0].u_a_to_b.cv_words,
                 gen_check[0].u_a_to_b.latency_errors, minimum);
    expect_clean("lane 0 B to A", gen_check[0].u_b_to_a.words_checked,
                 gen_check[0].u_b_to_a.mismatches, gen_check[0].u_b_to_a.cv_words,
                 gen_check[0].u_b_to_a.latency_errors, minimum);
    expect_clean("lane 1 A to B", gen_check[1].u_a_to_b.words_checked,
                 gen_check[1].u_a_to_b.mismatches, gen_check[1].u_a_to_b.cv_words,
                 gen_check[1].u_a_to_b.latency_errors, minimum);
    expect_clean("lane 1 B to A", gen_check[1].u_b_to_a.words_checked,
                 gen_check[1].u_b_to_a.mismatches, gen_check[1].u_b_to_a.cv_words,
                 gen_check[1].u_b_to_a.latency_errors, minimum);
  endtask

  // Burst on lane 1 from B to A, checked on raw and realigned words
  task automatic check_burst(input int len, input word_kind_e kind, input int data_index);
    longint unsigned at;
    int rotation;
    int first_bad;
    clear_checks();
    u_link.gen_lane[1].u_b_to_a.burst(len, kind, data_index);
    u_link.gen_lane[1].u_b_to_a.wait_damage(at);
    run(60);
    rotation = u_link.gen_lane[1].u_b_to_a.rotation;
    $display("  burst of %0d at %s/%0d, rotation %0d: %0d cv words (%0d full) from cycle %0d", len,
             kind.name(), data_index, rotation, gen_check[1].u_b_to_a.raw_cv_words,
             gen_check[1].u_b_to_a.raw_full_cv_words, gen_check[1].u_b_to_a.raw_cv_first);
    expect_true(
        gen_check[1].u_b_to_a.raw_cv_words == len && gen_check[1].u_b_to_a.raw_full_cv_words == len,
        "burst words not all code violations");
    expect_true(
        gen_check[1].u_b_to_a.raw_cv_last - gen_check[1].u_b_to_a.raw_cv_first == longint'(len - 1),
        "burst words not consecutive");
    expect_true(
        gen_check[1].u_b_to_a.raw_cv_first == at, $sformatf(
        "damage reported at cycle %0d, first cv at %0d", at, gen_check[1].u_b_to_a.raw_cv_first));

    // Find the target among the damaged sent words
    first_bad = (rotation == 0) ? 0 : 1;
    expect_true(gen_check[1].u_b_to_a.bad_words.size() == len + first_bad, $sformatf(
                "%0d sent words damaged", gen_check[1].u_b_to_a.bad_words.size()));
    if (gen_check[1].u_b_to_a.bad_words.size() > first_bad && kind != KIND_ANY) begin
      expect_true(
          gen_check[1].u_b_to_a.bad_words[first_bad].kind == kind &&
                      (data_index == 0 ||
                       gen_check[1].u_b_to_a.bad_words[first_bad].frame_index == data_index),
          $sformatf(
          "burst hit %s/%0d",
          gen_check[1].u_b_to_a.bad_words[first_bad].kind.name(),
          gen_check[1].u_b_to_a.bad_words[first_bad].frame_index
          ));
    end
  endtask

  // Silent change on lane 0 from A to B
  task automatic check_silent(input int byte_index, input word_kind_e kind, input int data_index);
    longint unsigned at;
    longint unsigned planted;
    int rotation;
    longint unsigned due;
    clear_checks();
    planted = u_link.gen_lane[0].u_a_to_b.stats.silent_planted;
    u_link.gen_lane[0].u_a_to_b.silent_byte(byte_index, kind, data_index);
    u_link.gen_lane[0].u_a_to_b.wait_damage(at);
    run(60);
    rotation = u_link.gen_lane[0].u_a_to_b.rotation;
    expect_true(u_link.gen_lane[0].u_a_to_b.stats.silent_planted == planted + 1,
                "silent change not counted");
    expect_true(gen_check[0].u_a_to_b.raw_cv_words == 0, "silent change raised cv");
    expect_true(gen_check[0].u_a_to_b.bad_words.size() == 1, $sformatf(
                "%0d words changed", gen_check[0].u_a_to_b.bad_words.size()));
    if (gen_check[0].u_a_to_b.bad_words.size() == 1) begin
      $display("  silent byte %0d at %s/%0d, rotation %0d: changed %s/%0d bytes %04b", byte_index,
               kind.name(), data_index, rotation, gen_check[0].u_a_to_b.bad_words[0].kind.name(),
               gen_check[0].u_a_to_b.bad_words[0].frame_index,
               gen_check[0].u_a_to_b.bad_words[0].byte_diff);
      expect_true(
          gen_check[0].u_a_to_b.bad_words[0].byte_diff == 4'(1 << byte_index) &&
                      gen_check[0].u_a_to_b.bad_words[0].cv == '0,
          "wrong byte changed");
      expect_true(
          gen_check[0].u_a_to_b.bad_words[0].kind == kind &&
                      (data_index == 0 ||
                       gen_check[0].u_a_to_b.bad_words[0].frame_index == data_index),
          "silent change hit the wrong word");

      // Expect bytes below the rotation one cycle early
      due = gen_check[0].u_a_to_b.bad_words[0].arrival - ((byte_index < rotation) ? 1 : 0);
      expect_true(at == due, $sformatf("damage reported at cycle %0d, byte arrived at %0d", at, due
                  ));
    end
  endtask

  initial begin
    longint unsigned mark;
    longint unsigned quiet_start;
    longint unsigned quiet_end;
    int distinct;
    int seen_rotation[4];
    phy_stats_t start_stats;
    longint unsigned dropped;
    longint unsigned repeated;
    logic [WORD_BITS-1:0] held_data;
    logic [WORD_BYTES-1:0] held_k;
    bit held_ok;
    int unsigned seed;

    // Take the channel seed from the command line
    if ($value$plusargs("seed=%d", seed)) u_link.set_seed(seed);
    $display("channel seed %0d", u_link.seed);

    // Fix two skews at the ends of the range
    u_link.gen_lane[0].u_a_to_b.set_skew(0);
    u_link.gen_lane[1].u_b_to_a.set_skew(MAX_SKEW);
    for (int d = 0; d < 2; d++) for (int l = 0; l < LANES; l++) check_enable[d][l] = 1'b1;

    @(posedge clk);
    @(negedge clk);
    latency[AB][0] = LATENCY + u_link.gen_lane[0].u_a_to_b.skew;
    latency[BA][0] = LATENCY + u_link.gen_lane[0].u_b_to_a.skew;
    latency[AB][1] = LATENCY + u_link.gen_lane[1].u_a_to_b.skew;
    latency[BA][1] = LATENCY + u_link.gen_lane[1].u_b_to_a.skew;
    $display("skews: lane 0 %0d and %0d, lane 1 %0d and %0d", latency[AB][0] - LATENCY,
             latency[BA][0] - LATENCY, latency[AB][1] - LATENCY, latency[BA][1] - LATENCY);
    expect_true(latency[AB][0] == LATENCY && latency[BA][1] == LATENCY + MAX_SKEW,
                "set_skew not applied");
    expect_true(
        latency[BA][0] - LATENCY inside {[0 : MAX_SKEW]} &&
                    latency[AB][1] - LATENCY inside {[0 : MAX_SKEW]},
        "drawn skew out of range");

    // Clean link: latency plus skew and a pure byte shift
    $display("phase: clean link");
    run(200);
    clear_checks();
    run(2000);
    expect_all_clean(1800);

    // Relock many times and compare the rotation found with the model's
    $display("phase: relock");
    seen_rotation = '{default: 0};
    for (int i = 0; i < 12; i++) begin
      clear_checks();
      @(negedge clk);
      mark = cycle;
      u_link.gen_lane[0].u_a_to_b.lose_lock(20 + i);
      run(200);
      expect_true(
          gen_check[0].u_a_to_b.lol_rise == mark + 2 &&
                      gen_check[0].u_a_to_b.lol_fall == mark + 2 + 20 + i,
          $sformatf(
          "lose_lock(%0d): lol from %0d to %0d, call at %0d",
          20 + i,
          gen_check[0].u_a_to_b.lol_rise,
          gen_check[0].u_a_to_b.lol_fall,
          mark
          ));
      expect_true(
          gen_check[0].u_a_to_b.rotations.size() == 1 &&
                      gen_check[0].u_a_to_b.rotations[0] == u_link.gen_lane[0].u_a_to_b.rotation,
          "rotation found differs from the model's");
      expect_true(
          gen_check[0].u_a_to_b.mismatches == 0 && gen_check[0].u_a_to_b.cv_words == 0 &&
                      gen_check[0].u_a_to_b.latency_errors == 0 &&
                      gen_check[0].u_a_to_b.words_checked > 150,
          "stream damaged after relock");
      seen_rotation[u_link.gen_lane[0].u_a_to_b.rotation]++;
    end
    distinct = 0;
    foreach (seen_rotation[r]) if (seen_rotation[r] > 0) distinct++;
    $display("  rotations after 12 relocks: %0d %0d %0d %0d", seen_rotation[0], seen_rotation[1],
             seen_rotation[2], seen_rotation[3]);
    expect_true(distinct >= 3, "relock rotations barely vary");

    // Bursts are code violations on exactly len received words
    $display("phase: bursts");
    for (int len = 2; len <= 4; len++) begin
      check_burst(len, KIND_ANY, 0);
      check_burst(len, KIND_SOF, 0);
      check_burst(len, KIND_DATA, 2);
      check_burst(len, KIND_ACK, 0);
      check_burst(len, KIND_ALIGN, 0);
    end
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      u_link.gen_lane[1].u_b_to_a.lose_lock(5);
      run(40);
      check_burst(2 + i % 3, KIND_END, 0);
    end

    // Silent changes raise nothing on the PHY port
    $display("phase: silent bytes");
    for (int b = 0; b < WORD_BYTES; b++) check_silent(b, KIND_DATA, 0);
    check_silent(1, KIND_DATA, 3);
    check_silent(3, KIND_ACK, 0);
    check_silent(2, KIND_SOF, 0);
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      u_link.gen_lane[0].u_a_to_b.lose_lock(5);
      run(40);
      check_silent(i % 4, KIND_DATA, 1 + i % 2);
    end

    // Bit flips
    $display("phase: bit flips");
    for (int bits = 1; bits <= 3; bits += 2) begin
      clear_checks();
      start_stats = u_link.gen_lane[0].u_b_to_a.stats;
      u_link.gen_lane[0].u_b_to_a.flip_bits(400, bits);
      run(400 + 100);
      $display("  %0d-bit flips in %0d words: %0d detected, %0d silent, %0d masked, %0d cv words",
               bits, u_link.gen_lane[0].u_b_to_a.stats.words_flipped - start_stats.words_flipped,
               u_link.gen_lane[0].u_b_to_a.stats.flipped_detected - start_stats.flipped_detected,
               u_link.gen_lane[0].u_b_to_a.stats.flipped_silent - start_stats.flipped_silent,
               u_link.gen_lane[0].u_b_to_a.stats.flipped_masked - start_stats.flipped_masked,
               gen_check[0].u_b_to_a.cv_words);
      expect_true(
          u_link.gen_lane[0].u_b_to_a.stats.words_flipped - start_stats.words_flipped == 400,
          "flipped word count");
      expect_true(gen_check[0].u_b_to_a.cv_words > 0 && gen_check[0].u_b_to_a.mismatches > 0,
                  "bit flips left no trace");
    end
    expect_true(
        u_link.gen_lane[0].u_b_to_a.stats.flipped_detected +
                    u_link.gen_lane[0].u_b_to_a.stats.flipped_silent +
                    u_link.gen_lane[0].u_b_to_a.stats.flipped_masked == 800,
        "flip outcomes do not add up");
    run(100);
    clear_checks();
    run(500);
    expect_clean("lane 0 B to A after flips", gen_check[0].u_b_to_a.words_checked,
                 gen_check[0].u_b_to_a.mismatches, gen_check[0].u_b_to_a.cv_words,
                 gen_check[0].u_b_to_a.latency_errors, 400);

    // Quiet transmitter
    $display("phase: quiet and power-down");
    clear_checks();
    @(negedge clk);
    quiet_start   = cycle;
    a_tx_quiet[1] = 1'b1;
    run(100);
    @(negedge clk);
    quiet_end = cycle;
    a_tx_quiet[1] = 1'b0;
    run(200);
    $display("  quiet from %0d to %0d: lol from %0d to %0d", quiet_start, quiet_end,
             gen_check[1].u_a_to_b.lol_rise, gen_check[1].u_a_to_b.lol_fall);
    expect_true(gen_check[1].u_a_to_b.lol_rise == quiet_start + 1 + latency[AB][1],
                "lol rise after quiet");
    expect_true(gen_check[1].u_a_to_b.lol_fall == quiet_end + 1 + latency[AB][1] + LOCK_CYCLES,
                "lol fall after quiet");
    expect_true(gen_check[1].u_a_to_b.mismatches == 0 && gen_check[1].u_a_to_b.cv_words == 0,
                "damage around quiet");

    // Power-down of B lane 0 stops both directions
    clear_checks();
    @(negedge clk);
    quiet_start = cycle;
    b_pd[0] = 1'b1;
    run(100);
    @(negedge clk);
    quiet_end = cycle;
    b_pd[0]   = 1'b0;
    run(200);
    $display("  B lane 0 down from %0d to %0d: A to B lol %0d to %0d, B to A lol %0d to %0d",
             quiet_start, quiet_end, gen_check[0].u_a_to_b.lol_rise, gen_check[0].u_a_to_b.lol_fall,
             gen_check[0].u_b_to_a.lol_rise, gen_check[0].u_b_to_a.lol_fall);
    expect_true(
        gen_check[0].u_a_to_b.lol_rise == quiet_start + 2 &&
                    gen_check[0].u_a_to_b.lol_fall == quiet_end + 2 + LOCK_CYCLES,
        "lol of the powered-down receiver");
    expect_true(
        gen_check[0].u_b_to_a.lol_rise == quiet_start + 1 + latency[BA][0] &&
                    gen_check[0].u_b_to_a.lol_fall ==
                    quiet_end + 1 + latency[BA][0] + LOCK_CYCLES,
        "lol behind the powered-down transmitter");

    // Stuck receiver holds its word
    $display("phase: stuck");
    run(50);
    @(negedge clk);
    check_enable[BA][1] = 1'b0;
    u_link.gen_lane[1].u_b_to_a.stuck(1'b1);
    @(posedge clk);
    @(negedge clk);
    held_data = a_rx_data[1];
    held_k = a_rx_k[1];
    held_ok = 1'b1;
    repeat (50) begin
      @(negedge clk);
      held_ok &= a_rx_data[1] == held_data && a_rx_k[1] == held_k && a_rx_cv[1] == '0 &&
          !a_rx_lol[1];
    end
    expect_true(held_ok, "stuck receiver changed its output");
    u_link.gen_lane[1].u_b_to_a.stuck(1'b0);
    run(2);
    clear_checks();
    check_enable[BA][1] = 1'b1;
    run(300);
    expect_true(gen_check[1].u_b_to_a.words_checked > 250 && gen_check[1].u_b_to_a.mismatches == 0,
                "stream after stuck release");

    // Clock correction touches ALIGN words only
    $display("phase: clock correction");
    align_tolerant = 1'b1;
    u_link.gen_lane[0].u_a_to_b.set_clock_correction(1.0);
    u_link.gen_lane[0].u_b_to_a.set_clock_correction(1.0);
    u_link.gen_lane[1].u_a_to_b.set_clock_correction(0.5);
    u_link.gen_lane[1].u_b_to_a.set_clock_correction(0.5);
    clear_checks();
    dropped  = u_link.gen_lane[0].u_a_to_b.stats.align_dropped;
    repeated = u_link.gen_lane[0].u_a_to_b.stats.align_repeated;
    run(4000);
    expect_all_clean(3500);
    $display("  lane 0 A to B: %0d dropped, %0d repeated, latency %0d to %0d",
             gen_check[0].u_a_to_b.drops_seen, gen_check[0].u_a_to_b.repeats_seen,
             gen_check[0].u_a_to_b.latency_low, gen_check[0].u_a_to_b.latency_high);
    $display("  lane 1 B to A: %0d dropped, %0d repeated", gen_check[1].u_b_to_a.drops_seen,
             gen_check[1].u_b_to_a.repeats_seen);
    expect_true(gen_check[0].u_a_to_b.drops_seen > 0 && gen_check[0].u_a_to_b.repeats_seen > 0,
                "clock correction never both dropped and repeated");
    expect_true(gen_check[1].u_b_to_a.drops_seen + gen_check[1].u_b_to_a.repeats_seen > 0,
                "no clock correction at half probability");
    expect_true(
        u_link.gen_lane[0].u_a_to_b.stats.align_dropped - dropped ==
                    longint'(gen_check[0].u_a_to_b.drops_seen) &&
                    u_link.gen_lane[0].u_a_to_b.stats.align_repeated - repeated ==
                    longint'(gen_check[0].u_a_to_b.repeats_seen),
        "clock correction counts differ from the stream");
    expect_true(
        gen_check[0].u_a_to_b.pair_both == 0 && gen_check[1].u_b_to_a.pair_both == 0 &&
                    gen_check[0].u_b_to_a.pair_both == 0 && gen_check[1].u_a_to_b.pair_both == 0,
        "one ALIGN pair both dropped and repeated");
    expect_true(gen_check[0].u_a_to_b.latency_low >= -1 && gen_check[0].u_a_to_b.latency_high <= 1,
                "latency left the elastic range");

    // Index calls through the link channel
    $display("phase: link channel calls");
    clear_checks();
    u_link.burst(BA, 0, 3, KIND_SOF);
    run(LATENCY + MAX_SKEW + 200);
    expect_true(u_link.damage_seen[BA][0] && gen_check[0].u_b_to_a.raw_cv_words == 3,
                "burst posted through the link channel");

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1, "PHY channel test failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    run(200000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
