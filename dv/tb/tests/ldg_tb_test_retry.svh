// Retry tests: damaged words, bursts, the NACK itself, sequence wrap and recovery time

// Damage the NACK that end B's receiver sends next, on every lane of the row
task automatic arm_nack_faults(input int direction, input int fault, input int amount);
  for (int l = 0; l < LANES; l++) begin
    wait_fault_idle(direction, l);
    if (fault == INJECT_BURST) u_link.burst(direction, l, amount, KIND_NACK);
    else u_link.silent_byte(direction, l, amount, KIND_NACK);
  end
  run_link(3);
endtask

task automatic wait_nack_damage(input int direction, output bit hit);
  realtime start;
  start = now();
  hit   = 1'b0;
  while (link_cycles(
      start, now()
  ) < 3000) begin
    hit = 1'b1;
    for (int l = 0; l < LANES; l++) if (!u_link.damage_seen[direction][l]) hit = 1'b0;
    if (hit) break;
    run_link(1);
  end
  if (!hit) for (int l = 0; l < LANES; l++) u_link.cancel(direction, l);
  run_link(2);
endtask

// One damaged word on each word kind in turn, as code violation and as silent byte
task automatic test_single_errors();
  word_kind_e kinds[8] = '{
      KIND_SOF,
      KIND_DATA,
      KIND_END,
      KIND_ACK,
      KIND_FCT,
      KIND_ALIGN,
      KIND_IDLE,
      KIND_NACK
  };
  realtime start;
  realtime damage_time;
  expected_t expected_a;
  expected_t expected_b;
  int crc8_hits;
  int crc16_hits;
  int lane;
  bit hit;
  test_rng = new(env.cfg.seed, 32'h401);
  env.cfg.length_min = 1;
  env.cfg.length_max = 600;
  env.cfg.gap_percent = 20;
  env.cfg.ready_percent = 90;
  bring_up();
  raise_error_threshold();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(3000);

  for (int pass = 0; pass < 2; pass++) begin
    int fault;
    fault = pass == 0 ? INJECT_BURST : INJECT_SILENT;
    $display("phase: one %s on each word kind, A to B", inject_name(fault));
    crc8_hits  = 0;
    crc16_hits = 0;
    foreach (kinds[i]) begin
      lane = test_rng.below(LANES);
      if (kinds[i] == KIND_NACK) begin
        // Provoke a NACK from A with a code violation in a frame from B
        arm_nack_faults(AB, fault, fault == INJECT_BURST ? 1 : silent_byte_for(KIND_NACK));
        inject_or_fail(BA, lane, INJECT_BURST, KIND_DATA, 0, 1, damage_time);
        wait_nack_damage(AB, hit);
        if (!hit) fail("no NACK from end A after a damaged frame");
        $display("  %s on the NACK row sent by A", inject_name(fault));
        if (fault == INJECT_SILENT) crc8_hits += LANES;
      end else if (kinds[i] == KIND_IDLE) begin
        // A busy link sends no IDLE, so let A's transmit buffers drain first
        env.cfg.pause[END_A] = 1'b1;
        run_link(400);
        inject_or_fail(AB, lane, fault, kinds[i], 0, fault == INJECT_BURST ? 1 : silent_byte_for(
                       kinds[i]), damage_time);
        env.cfg.pause[END_A] = 1'b0;
      end else begin
        inject_or_fail(AB, lane, fault, kinds[i], 0, fault == INJECT_BURST ? 1 : silent_byte_for(
                       kinds[i]), damage_time);
        if (fault == INJECT_SILENT && kinds[i] inside {KIND_SOF, KIND_ACK, KIND_FCT}) crc8_hits++;
        if (fault == INJECT_SILENT && kinds[i] inside {KIND_DATA, KIND_END}) crc16_hits++;
      end
      run_link(1500);
    end

    // Check this pass, then clear for the next
    run_link(1500);
    expected_a = clean_expectation();
    expected_b = clean_expectation();
    expected_a.retry_min = 3;
    expected_a.retry_max = 3 + $size(kinds);
    expected_b.retry_min = 1;
    expected_b.retry_max = 1 + $size(kinds);
    if (pass == 0) begin
      expected_a.check_crc8 = 1'b0;
      expected_b.check_crc8 = 1'b0;
    end else begin
      expected_b.crc8  = crc8_hits;
      expected_b.crc16 = crc16_hits;
    end
    check_both(expected_a, expected_b);
    clear_all_counters();
  end

  finish_traffic("single errors", start);
  check_both(clean_expectation(), clean_expectation());
endtask

// Bursts of 2 to 4 words at random places, at most one per lane and error window
task automatic test_bursts();
  int rounds;
  realtime start;
  realtime round_start;
  realtime damage_time;
  expected_t expected;
  int round_cycles;
  int bursts;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  test_rng = new(env.cfg.seed, 32'h402);
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 80;
  bring_up();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  round_cycles = ERROR_WINDOW + 2 * LANES * 1600 + 500;
  bursts = 0;
  for (int r = 0; r < rounds; r++) begin
    $display("phase: burst round %0d", r);
    round_start = now();
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < LANES; l++) begin
        run_link(test_rng.range(100, 1500));
        inject_or_fail(d, l, INJECT_BURST, KIND_ANY, 0, test_rng.range(2, 4), damage_time);
        bursts++;
      end
    end
    run_link(round_cycles - int'(link_cycles(round_start, now())));
  end
  finish_traffic("bursts", start);
  expected = clean_expectation();
  expected.retry_max = bursts;
  expected.check_crc8 = 1'b0;
  check_both(expected, expected);
endtask

// Damage the NACK itself, and then its first repeat as well
task automatic test_nack_hit();
  realtime start;
  realtime damage_time;
  expected_t expected_a;
  expected_t expected_b;
  bit hit;
  int cases;
  if (!$value$plusargs("CASES=%d", cases)) cases = 6;
  test_rng = new(env.cfg.seed, 32'h403);
  env.cfg.length_min = 64;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 90;
  bring_up();
  raise_error_threshold();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  for (int i = 0; i < cases; i++) begin
    int length;
    length = test_rng.range(1, 4);
    $display("phase: NACK hit %0d, burst of %0d on the NACK%s", i, length, pick(
             i >= cases / 2, " and its first repeat", ""));
    arm_nack_faults(BA, INJECT_BURST, length);
    inject_or_fail(AB, test_rng.below(LANES), INJECT_BURST, KIND_DATA, 0, 1, damage_time);
    wait_nack_damage(BA, hit);
    if (!hit) fail("no NACK from end B after a damaged frame");
    if (i >= cases / 2) begin
      arm_nack_faults(BA, INJECT_BURST, 1);
      wait_nack_damage(BA, hit);
      if (!hit) fail("no repeated NACK from end B");
    end
    run_link(2500);
  end
  finish_traffic("NACK hit", start);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = cases;
  expected_a.retry_max = 4 * cases;
  expected_b.retry_max = 4 * cases;
  expected_a.check_crc8 = 1'b0;
  expected_b.check_crc8 = 1'b0;
  check_both(expected_a, expected_b);
endtask

// Wrap the sequence many times with the retry buffer full, ACKs destroyed in stretches
task automatic test_seq_wrap();
  int wraps;
  int rounds;
  int full_rounds;
  int held_rounds;
  int hits_seen[TB_MAX_LANES];
  int acks_damaged;
  bit hold;
  bit full;
  realtime full_time;
  realtime start;
  realtime round_start;
  expected_t expected_a;
  expected_t expected_b;
  if (!$value$plusargs("WRAPS=%d", wraps)) wraps = 8;
  test_rng = new(env.cfg.seed, 32'h404);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  start = now();
  set_traffic(END_A, -1);
  run_link(1000);
  rounds = 0;
  full_rounds = 0;
  held_rounds = 0;
  acks_damaged = 0;
  while (env.link.new_frames[END_A] < 64 * wraps) begin
    // Destroy every ACK from B until A has 16 frames outstanding, in odd rounds past ACK_TIMEOUT
    hold = rounds % 2 == 1;
    full = 1'b0;
    env.link.max_outstanding[END_A] = 0;
    for (int l = 0; l < LANES; l++) hits_seen[l] = u_link.hits[BA][l];
    round_start = now();
    while (link_cycles(
        round_start, now()
    ) < 20000) begin
      if (env.link.max_outstanding[END_A] >= 16) begin
        if (!full) full_time = now();
        full = 1'b1;
        if (!hold || link_cycles(full_time, now()) > ACK_TIMEOUT + 300) break;
      end
      for (int l = 0; l < LANES; l++) begin
        if (u_link.hits[BA][l] != hits_seen[l]) begin
          acks_damaged += u_link.hits[BA][l] - hits_seen[l];
          hits_seen[l] = u_link.hits[BA][l];
          env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
        end
        if (u_link.fault_idle[BA][l]) u_link.silent_byte(BA, l, 2, KIND_ACK);
      end
      run_link(2);
    end
    if (full) full_rounds++;
    if (full && hold) held_rounds++;

    // Let ACKs through again
    for (int l = 0; l < LANES; l++) u_link.cancel(BA, l);
    run_link(3);
    for (int l = 0; l < LANES; l++) begin
      if (u_link.hits[BA][l] != hits_seen[l]) begin
        acks_damaged += u_link.hits[BA][l] - hits_seen[l];
        env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
      end
    end
    rounds++;
    $display("  round %0d: %0d frames outstanding at most%s, %0d new frames so far", rounds,
             env.link.max_outstanding[END_A], pick(hold, ", held past ACK_TIMEOUT", ""),
             env.link.new_frames[END_A]);
    run_link(2500);
  end
  finish_traffic("sequence wrap", start);
  $display(
      "  %0d new frames (%0d sequence wraps), %0d ACKs destroyed, window full in %0d of %0d rounds",
      env.link.new_frames[END_A], env.link.new_frames[END_A] / 64, acks_damaged, full_rounds,
      rounds);
  if (full_rounds == 0) fail("the retry window never reached 16 frames");
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.crc8 = acks_damaged;
  expected_a.retry_min = held_rounds;
  expected_a.retry_max = 3 * held_rounds;
  check_both(expected_a, expected_b);
endtask

// Measure one damaged word: damage at B's port to the first beat of its frame's data at B's AXI port
task automatic measure_recovery(input int lane, input int fault, input word_kind_e kind,
                                input int data_index, input int amount, output longint cycles,
                                output bit hit, output int position);
  realtime damage_time;
  realtime hit_time;
  realtime start;
  frame_record_t record;
  int frame_id;
  int number;
  int vc;
  position = -1;
  inject(AB, lane, fault, kind, data_index, amount, 3000, hit, damage_time, hit_time);
  if (!hit) return;
  if (!env.link.locate(END_A, lane, hit_time, frame_id, position)) begin
    fail($sformatf("damaged word on lane %0d at %0.1f ns is not a frame word", lane, hit_time / 1ns
         ));
    return;
  end
  start = now();
  while (!env.link.find_frame(
      END_A, frame_id, record
  )) begin
    if (link_cycles(start, now()) > 1000) begin
      fail("the damaged frame never ended at the transmitter");
      return;
    end
    run_link(1);
  end
  number = int'(record.first_word[27:16]);
  vc = int'(record.first_word[30:28]);
  while (!(env.sb.first_beat_time[END_A][vc].exists(
      number
  ) && env.sb.first_beat_time[END_A][vc][number] > damage_time)) begin
    if (link_cycles(damage_time, now()) > 5000) begin
      fail(
          $sformatf(
          "data of frame %0d (packet %0d) not delivered within 5000 link cycles", record.seq, number
          ));
      return;
    end
    run_link(1);
  end
  cycles = link_cycles(damage_time, env.sb.first_beat_time[END_A][vc][number]);
  $display("  lane %0d, frame word %0d of %0d (%s), %s at link cycle %0d: %0d link cycles", lane,
           position, record.words + 1, kind.name(), inject_name(fault), link_cycles(0, damage_time
           ), cycles);
endtask

// Note the worst case
function automatic void note_recovery(input longint cycles, input string what, inout longint worst,
                                      inout string worst_case);
  if (cycles > worst) begin
    worst = cycles;
    worst_case = what;
  end
endfunction

// Recovery time for a damaged word at every position of a frame
task automatic test_recovery_time();
  longint cycles;
  longint worst;
  int injections;
  int silent_hits;
  int skipped;
  int position;
  int missing;
  bit hit;
  bit covered[2][];
  realtime start;
  string worst_case;
  expected_t expected_a;
  expected_t expected_b;
  test_rng = new(env.cfg.seed, 32'h409);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  raise_error_threshold();
  start = now();
  env.cfg.packets[END_A][0] = -1;
  run_link(3000);
  worst = 0;
  injections = 0;
  silent_hits = 0;
  skipped = 0;
  covered[INJECT_BURST] = new[FRAME_WORDS + 2];
  covered[INJECT_SILENT] = new[FRAME_WORDS + 2];

  if (LANES == 1) begin
    // Each position in turn: SOF, payload words 1 to FRAME_WORDS, END
    $display(
        "phase: each frame word damaged once by a code violation, each payload word once by a silent byte");
    for (int p = 0; p <= FRAME_WORDS + 1; p++) begin
      for (int fault = INJECT_BURST; fault <= INJECT_SILENT; fault++) begin
        word_kind_e kind;
        if (fault == INJECT_SILENT && (p == 0 || p == FRAME_WORDS + 1)) continue;
        kind = p == 0 ? KIND_SOF : (p == FRAME_WORDS + 1 ? KIND_END : KIND_DATA);
        measure_recovery(0, fault, kind, kind == KIND_DATA ? p : 0,
                         fault == INJECT_BURST ? 1 : test_rng.below(4), cycles, hit, position);
        if (!hit) begin
          skipped++;
          continue;
        end
        injections++;
        if (fault == INJECT_SILENT) silent_hits++;
        covered[fault][position] = 1'b1;
        note_recovery(cycles, $sformatf("word %0d %s", position, inject_name(fault)), worst,
                      worst_case);
        run_link(200);
      end
    end
  end else begin
    // The channel model targets payload words per lane only, so sample random lanes and times
    $display("phase: random frame words damaged until every position was hit by both faults");
    for (int attempt = 0; attempt < 40 * FRAME_WORDS; attempt++) begin
      int fault;
      int lane;
      word_kind_e kind;
      missing = 0;
      for (int p = 0; p <= FRAME_WORDS + 1; p++) begin
        if (!covered[INJECT_BURST][p]) missing++;
        if (p >= 1 && p <= FRAME_WORDS && !covered[INJECT_SILENT][p]) missing++;
      end
      if (missing == 0) break;
      fault = test_rng.below(2);
      lane  = test_rng.below(LANES);
      kind  = KIND_DATA;
      if (fault == INJECT_BURST && !covered[INJECT_BURST][0] && test_rng.percent(20))
        kind = KIND_SOF;
      if (fault == INJECT_BURST && !covered[INJECT_BURST][FRAME_WORDS+1] && test_rng.percent(20))
        kind = KIND_END;
      run_link(test_rng.below(FRAME_ROWS + 3));
      measure_recovery(lane, fault, kind, 0, fault == INJECT_BURST ? 1 : test_rng.below(4), cycles,
                       hit, position);
      if (!hit) begin
        skipped++;
        continue;
      end
      injections++;
      if (fault == INJECT_SILENT) silent_hits++;
      if (position >= 0) covered[fault][position] = 1'b1;
      note_recovery(cycles, $sformatf("lane %0d word %0d %s", lane, position, inject_name(fault)),
                    worst, worst_case);
      run_link(200);
    end
  end

  missing = 0;
  for (int p = 0; p <= FRAME_WORDS + 1; p++) begin
    if (!covered[INJECT_BURST][p]) missing++;
    if (p >= 1 && p <= FRAME_WORDS && !covered[INJECT_SILENT][p]) missing++;
  end
  $display("recovery: %0d damaged words, worst %0d link cycles (%s), limit 234", injections, worst,
           worst_case);
  if (skipped > 0) $display("  %0d faults found no word of their kind and were withdrawn", skipped);
  if (missing > 0) env.mismatches.push_back($sformatf("%0d fault positions never hit", missing));
  if (worst > 234)
    env.mismatches.push_back($sformatf(
                             "worst recovery %0d link cycles (%s), limit 234", worst, worst_case));
  report_mismatches("recovery time");
  finish_traffic("recovery", start);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = injections;
  expected_a.retry_max = 2 * injections;
  expected_b.crc16 = silent_hits;
  expected_b.check_crc8 = 1'b0;
  check_both(expected_a, expected_b);
endtask
