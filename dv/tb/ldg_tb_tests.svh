// Top-level tests, included in ldg_tb_top

localparam int INJECT_BURST = 0;
localparam int INJECT_SILENT = 1;
localparam int INJECT_FLIP = 2;

rng_c test_rng;

function automatic string inject_name(input int fault);
  case (fault)
    INJECT_BURST: return "burst";
    INJECT_SILENT: return "silent byte";
    default: return "bit flip";
  endcase
endfunction

// Wait until a lane model can take a new fault
task automatic wait_fault_idle(input int direction, input int lane);
  run_link(2);
  while (!u_link.fault_idle[direction][lane]) run_link(1);
endtask

// Arm one fault and wait until the damaged word reaches the receive port
task automatic inject(input int direction, input int lane, input int fault, input word_kind_e kind,
                      input int data_index, input int amount, input int max_wait, output bit hit,
                      output realtime damage_time, output realtime hit_time);
  realtime start;
  wait_fault_idle(direction, lane);
  case (fault)
    INJECT_BURST: u_link.burst(direction, lane, amount, kind, data_index);
    INJECT_SILENT: u_link.silent_byte(direction, lane, amount, kind, data_index);
    default: u_link.flip_bits(direction, lane, amount, 4, kind, data_index);
  endcase
  run_link(3);
  start = now();
  hit   = 1'b1;
  while (!u_link.damage_seen[direction][lane]) begin
    if (link_cycles(start, now()) > max_wait) begin
      u_link.cancel(direction, lane);
      run_link(2);
      hit = 1'b0;
      return;
    end
    run_link(1);
  end
  damage_time = u_link.damage_time[direction][lane];
  hit_time = u_link.hit_time[direction][lane];
endtask

// Inject and fail when the word kind never comes by
task automatic inject_or_fail(input int direction, input int lane, input int fault,
                              input word_kind_e kind, input int data_index, input int amount,
                              output realtime damage_time);
  bit hit;
  realtime hit_time;
  inject(direction, lane, fault, kind, data_index, amount, 60000, hit, damage_time, hit_time);
  if (!hit)
    fail($sformatf(
         "%s on %s, %s lane %0d: no such word within 60000 link cycles",
         inject_name(
             fault
         ),
         kind.name(),
         direction == AB ? "A to B" : "B to A",
         lane
         ));
  $display("  %s (%0d) on %s, %s lane %0d: damaged word at the receiving port at link cycle %0d",
           inject_name(fault), amount, kind.name(), direction == AB ? "A to B" : "B to A", lane,
           link_cycles(0, damage_time));
endtask

// Pick a byte that the silent fault may change in a word of this kind
function automatic int silent_byte_for(input word_kind_e kind);
  if (kind == KIND_DATA) return test_rng.below(4);
  if (kind == KIND_END) return 2 + test_rng.below(2);
  return 1 + test_rng.below(3);
endfunction

task automatic finish_traffic(input string what, input realtime start);
  stop_traffic();
  wait_delivered(what);
  print_traffic(start);
  check_credit_returned();
endtask

task automatic check_both(input expected_t expected_a, input expected_t expected_b);
  counters_t counters;
  check_counters(END_A, expected_a, counters);
  check_counters(END_B, expected_b, counters);
  report_mismatches("statistics");
endtask

// Wait for broadcast messages in flight, then compare losses with BCAST_DROP
task automatic settle_broadcast(output int lost[ENDS]);
  realtime start;
  start = now();
  while ((env.sb.bc_expected[END_A].size() > 0 || env.sb.bc_expected[END_B].size() > 0) &&
         link_cycles(
      start, now()
  ) < 3000)
    run_link(16);
  for (int e = 0; e < ENDS; e++) begin
    lost[e] = bc_lost(e);
    $display("  broadcast %s to %s: %0d sent, %0d delivered, %0d lost", end_name(e), end_name(1 - e
             ), env.sb.bc_sent[e], env.sb.bc_delivered[e], lost[e]);
  end
endtask

// Commit one register value at both ends and wait until each commit is done
task automatic commit_both(input logic [11:0] address, input logic [31:0] value);
  logic [31:0] status;
  realtime start;
  for (int e = 0; e < ENDS; e++) begin
    apb_write(e, address, value);
    apb_write(e, REG_COMMIT, 1);
    start = now();
    do begin
      run_link(8);
      apb_read(e, REG_COMMIT_STATUS, status);
    end while (status[1:0] == 2'd1 && link_cycles(
        start, now()
    ) < 5000);
    if (status[1:0] != 2'd2)
      fail($sformatf(
           "end %s COMMIT_STATUS %0d after committing 0x%03x", end_name(e), status[1:0], address));
  end
endtask

// Many single errors in one error window would disconnect the lane, so raise the threshold
task automatic raise_error_threshold();
  commit_both(REG_ERROR_CFG, {8'd0, 8'd255, 16'(ERROR_WINDOW)});
  $display("ERROR_THRESHOLD set to 255 at both ends");
endtask

// Test 1: random traffic both ways on every VC, every counter stays zero
task automatic test_clean();
  int packets;
  int lost[ENDS];
  realtime start;
  expected_t expected_a;
  expected_t expected_b;
  int vc_mask;
  int directions;
  int messages;
  if (!$value$plusargs("PACKETS=%d", packets)) packets = 300;
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 70;

  // Optional narrowing of the stimulus
  vc_mask = -1;
  directions = 3;
  messages = 100;
  void'($value$plusargs("LENGTH_MIN=%d", env.cfg.length_min));
  void'($value$plusargs("LENGTH_MAX=%d", env.cfg.length_max));
  void'($value$plusargs("GAP=%d", env.cfg.gap_percent));
  void'($value$plusargs("READY=%d", env.cfg.ready_percent));
  void'($value$plusargs("VC_MASK=%d", vc_mask));
  void'($value$plusargs("DIRECTIONS=%d", directions));
  void'($value$plusargs("MESSAGES=%d", messages));
  bring_up();
  start = now();
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) begin
      env.cfg.packets[e][v] = (directions[e] && vc_mask[v]) ? packets : 0;
    end
    env.cfg.bc_messages[e] = directions[e] ? messages : 0;
  end
  $display(
      "phase: %0d packets of %0d to %0d bytes per VC (mask %0x), directions %0d, gap %0d%%, ready %0d%%",
      packets, env.cfg.length_min, env.cfg.length_max, vc_mask, directions, env.cfg.gap_percent,
      env.cfg.ready_percent);
  wait_delivered("clean");
  print_traffic(start);
  check_credit_returned();
  settle_broadcast(lost);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.bcast_drop = lost[END_B];
  expected_b.bcast_drop = lost[END_A];
  check_both(expected_a, expected_b);
  $display("  lowest credit seen at a frame start: vc 0 %0d rows",
           env.link.lowest_credit[END_A][0]);
endtask

// Credit in rows: the sink stalls until short packets have used up the credit
task automatic test_credit_stall();
  int lengths[4];
  int target;
  int accepted_before;
  int waited;
  realtime start;
  lengths = '{1, 3, 5, 20};
  bring_up();
  start = now();
  env.cfg.gap_percent = 0;
  target = 0;
  foreach (lengths[i]) begin
    // Offer more one-row packets than both buffers hold
    env.cfg.length_min = lengths[i];
    env.cfg.length_max = lengths[i];
    env.cfg.ready_percent = 0;
    target += RX_REGION_ROWS + TX_FRAMES * ((64 + LANES - 1) / LANES) + 64;
    env.cfg.packets[END_A][0] = target;
    $display("phase: %0d-byte packets on vc 0 from A with B's sink stalled", lengths[i]);
    // Wait until no packet is accepted for 1,000 cycles
    waited = 0;
    do begin
      accepted_before = env.sb.outstanding();
      run_link(1000);
      waited += 1000;
    end while (env.sb.outstanding() != accepted_before && waited < 100000);
    if (sources_done())
      fail($sformatf("%0d-byte packets: the source finished with the sink stalled", lengths[i]));
    if (env.sb.outstanding() != accepted_before)
      fail($sformatf(
           "%0d-byte packets: still accepting after %0d cycles with the sink stalled",
           lengths[i],
           waited
           ));
    $display("  stalled with %0d packets accepted and not delivered, lowest credit %0d rows",
             env.sb.outstanding(), env.link.lowest_credit[END_A][0]);

    // Release the sink and let everything drain
    env.cfg.ready_percent = 100;
    wait_delivered("credit_stall");
  end
  print_traffic(start);
  check_credit_returned();
  check_both(clean_expectation(), clean_expectation());
endtask

// Test 2: every length mod 4 and mod 4*LANES, then lengths around a full frame
task automatic test_lengths();
  realtime start;
  int lost[ENDS];
  int low;
  int high;
  bring_up();
  start = now();
  env.cfg.length_mode = LENGTH_SWEEP;
  env.cfg.random_keep = 1'b1;
  env.cfg.gap_percent = 30;
  env.cfg.ready_percent = 60;
  env.cfg.length_min = 1;
  env.cfg.length_max = 12 * LANES;
  set_traffic(END_A, 4 * 12 * LANES);
  set_traffic(END_B, 4 * 12 * LANES);
  $display(
      "phase: lengths 1 to %0d bytes, each 4 times per VC each way, random tkeep below the end",
      12 * LANES);
  wait_delivered("short lengths");

  low = 4 * FRAME_WORDS - 8 * LANES;
  high = 4 * FRAME_WORDS + 8 * LANES;
  env.cfg.length_min = low;
  env.cfg.length_max = high;
  env.cfg.tuser_percent = 10;
  set_traffic(END_A, env.sb.accepted[END_A][0] + 2 * (high - low + 1));
  set_traffic(END_B, env.sb.accepted[END_B][0] + 2 * (high - low + 1));
  $display("phase: lengths %0d to %0d bytes around one frame, 10%% with tuser", low, high);
  wait_delivered("frame-size lengths");
  print_traffic(start);
  check_credit_returned();
  check_both(clean_expectation(), clean_expectation());
endtask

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

// Test 3: one damaged word on each word kind in turn, as code violation and as silent byte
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

// Test 4: bursts of 2 to 4 words at random places, at most one per lane and error window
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

// Test 5: damage the NACK itself, and then its first repeat as well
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

// Test 6: wrap the sequence many times with the retry buffer full, ACKs destroyed in stretches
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

// Poll one lane's state until it is ACTIVE again after leaving it
task automatic wait_lane_back(input int end_id, input int lane, input int max_cycles,
                              output realtime active_time, output bit ok);
  int states[TB_MAX_LANES];
  realtime start;
  bit left;
  start = now();
  left = 1'b0;
  ok = 1'b0;
  while (link_cycles(
      start, now()
  ) < max_cycles) begin
    lane_states(end_id, states);
    if (states[lane] != LANE_STATE_ACTIVE) left = 1'b1;
    else if (left) begin
      active_time = now();
      ok = 1'b1;
      return;
    end
    run_link(4);
  end
endtask

// One disconnect and reinitialization of lane 0 from A to B
task automatic reinit_case(input string what, input int how, input int reinit_limit);
  realtime back_b;
  realtime back_a;
  realtime lost_time;
  bit ok;
  realtime start;
  longint cycles_taken;
  $display("phase: %s", what);
  start = now();
  if (how == 0) u_link.lose_lock(AB, 0, 40);
  else u_link.flip_bits(AB, 0, 40, 4);
  wait_lane_back(END_B, 0, 6000, back_b, ok);
  if (!ok) begin
    report_link_state();
    fail($sformatf("%s: lane 0 of end B not ACTIVE again within 6000 link cycles", what));
  end
  wait_lane_back(END_A, 0, 100, back_a, ok);
  if (how == 0) lost_time = lane_lol_seen[AB][0] ? lane_lol_time[AB][0] : start;
  else lost_time = u_link.damage_seen[AB][0] ? u_link.damage_time[AB][0] : start;
  $display("  lane 0 at B: lost at link cycle %0d, ACTIVE again at %0d: %0d link cycles, limit %0d",
           link_cycles(0, lost_time), link_cycles(0, back_b), link_cycles(lost_time, back_b),
           reinit_limit);
  if (link_cycles(lost_time, back_b) > reinit_limit)
    env.mismatches.push_back($sformatf(
                             "%s: reinitialization took %0d link cycles, limit %0d",
                             what,
                             link_cycles(
                                 lost_time, back_b
                             ),
                             reinit_limit
                             ));

  // Wait for both ends, then count lane errors again
  run_link(200);
  wait_link_up(3000, cycles_taken);
  check_enable[AB][0] = 1'b0;
  check_enable[BA][0] = 1'b0;
  run_link(2);
  check_enable[AB][0] = 1'b1;
  check_enable[BA][0] = 1'b1;
endtask

// Test 7: a lane disconnects and reinitializes under traffic, nothing lost
task automatic test_reinit();
  realtime   start;
  expected_t expected_a;
  expected_t expected_b;
  counters_t counters;
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 20;
  env.cfg.ready_percent = 90;
  bring_up();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(3000);

  // Loss of lock: the receiving end and the far end each disconnect once
  reinit_case("loss of lock for 40 cycles on lane 0, A to B", 0, 2343);
  run_link(2000);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.lane_disconnect[0] = 1;
  expected_b.lane_disconnect[0] = 1;
  expected_a.retry_max = 100;
  expected_b.retry_max = 100;
  expected_a.check_crc8 = 1'b0;
  expected_b.check_crc8 = 1'b0;
  expected_a.check_crc16 = 1'b0;
  expected_b.check_crc16 = 1'b0;
  check_both(expected_a, expected_b);
  clear_all_counters();

  // Forty damaged words: disconnect above the threshold, error count within two windows
  reinit_case("40 damaged words on lane 0, A to B", 1, 2343);
  run_link(2000);
  check_counters(END_A, expected_a, counters);
  read_counters(END_B, counters);
  print_counters(END_B, counters);
  expect_range("end B RX_ERROR[0]", counters.rx_error[0], ERROR_THRESHOLD + 1,
               2 * ERROR_THRESHOLD + 1);
  expect_equal("end B LANE_DISCONNECT[0]", counters.lane_disconnect[0], 1);
  report_mismatches("statistics after 40 damaged words");
  clear_all_counters();

  finish_traffic("reinit", start);
  check_both(clean_expectation(), clean_expectation());
endtask

// Test 8: end B waits in standby, end A starts later and the link comes up
task automatic test_standby();
  logic [31:0] value;
  int states[TB_MAX_LANES];
  realtime start;
  longint cycles_taken;
  bit quiet;
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 80;

  // B alone: set the standby bit on every lane and commit it
  fork
    release_link_reset(END_B, 8);
    release_user_reset(END_B, 8);
  join
  env.running = 1'b1;
  monitor_enable = 1'b1;
  run_link(100);
  for (int l = 0; l < LANES; l++) apb_write(END_B, REG_LANE_CFG + 12'(4 * l), 32'h10);
  apb_write(END_B, REG_COMMIT, 1);
  start = now();
  do begin
    apb_read(END_B, REG_COMMIT_STATUS, value);
    run_link(10);
  end while (value[1:0] == 2'd1 && link_cycles(
      start, now()
  ) < 5000);
  lane_states(END_B, states);
  $display("  end B after the standby commit: COMMIT_STATUS %0d, lane 0 state %0d", value[1:0],
           states[0]);
  if (value[1:0] != 2'd2)
    fail($sformatf("end B COMMIT_STATUS %0d after a commit of the standby bit", value[1:0]));

  // In STANDBY the transmitter must be quiet
  if (states[0] == 1) begin
    quiet = 1'b1;
    repeat (200) begin
      @(posedge link_clk);
      if (phy_tx_quiet[END_B] != '1 && phy_pd[END_B] != '1) quiet = 1'b0;
    end
    if (!quiet) fail("end B lane in STANDBY but its transmitter is not quiet");
    $display("  end B lanes in STANDBY with quiet transmitters");
  end else begin
    $display("  end B lanes did not enter STANDBY after the commit (state %0d)", states[0]);
  end

  // Start A
  fork
    release_link_reset(END_A, 8);
    release_user_reset(END_A, 8);
  join
  wait_link_up(20000, cycles_taken);
  $display("link up %0d link cycles after end A left reset", cycles_taken);
  enable_checks(1'b1);
  start = now();
  set_traffic(END_A, 50);
  set_traffic(END_B, 50);
  wait_delivered("standby");
  print_traffic(start);
  check_credit_returned();
  check_both(clean_expectation(), clean_expectation());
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

// Test 9: recovery time for a damaged word at every position of a frame
// Note the worst case
function automatic void note_recovery(input longint cycles, input string what, inout longint worst,
                                      inout string worst_case);
  if (cycles > worst) begin
    worst = cycles;
    worst_case = what;
  end
endfunction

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

// Test 10: identity, reset values, shadow registers and an unchanged commit
typedef struct {
  logic [11:0] address;
  logic [31:0] reset_value;
  logic [31:0] mask;
  logic [31:0] pattern;
} register_t;

task automatic test_apb_smoke();
  register_t registers[$];
  logic [31:0] value;
  logic [31:0] build;
  logic [31:0] lane_mask;
  logic [11:0] unused_addresses[5] = '{12'h038, 12'h0F0, 12'h10C, 12'h1F0, 12'hFFC};
  realtime start;
  test_rng = new(env.cfg.seed, 32'h40A);
  bring_up();

  // Shadow registers: address, reset value, defined bits, a legal test pattern
  registers.push_back('{REG_LINK_CFG, 32'h0000_4000, 32'h0000_FF01, 32'h0000_3001});
  registers.push_back('{REG_IRQ_ENABLE, 32'h0, 32'h0000_00FF, 32'h0000_00A5});
  registers.push_back('{REG_ERROR_CFG, 32'h0008_4000, 32'h00FF_FFFF, 32'h0005_1234});
  registers.push_back('{12'h020, 32'd128, 32'h0000_0FFF, 32'h0000_0ABC});
  registers.push_back('{12'h024, 32'h0200_0008, 32'h0FFF_00FF, 32'h0123_0045});
  registers.push_back('{12'h028, 32'h0100_0020, 32'h0FFF_00FF, 32'h0321_0054});
  registers.push_back('{12'h02C, 32'd256, 32'h0000_0FFF, 32'h0000_0567});
  registers.push_back('{12'h030, 32'd64, 32'h0000_0FFF, 32'h0000_0765});
  registers.push_back('{12'h034, 32'h0000_0010, 32'hFFFF_00FF, 32'h1234_0056});
  for (int l = 0; l < TB_MAX_LANES; l++)
    registers.push_back('{REG_LANE_CFG + 12'(4 * l), l < LANES ? 32'h0 : 32'h3, 32'h1F, 32'h15});
  for (int v = 0; v < VCS; v++) begin
    registers.push_back('{REG_VC_CFG + 12'(16 * v), 32'h0000_4000, 32'h0000_FF07, 32'h0000_3305});
    registers.push_back('{REG_VC_CFG + 12'(16 * v + 4), 32'h0, 32'h0000_FFFF, 32'h0000_BEEF});
    registers.push_back('{REG_VC_CFG + 12'(16 * v + 8), 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h1357_9BDF
                        });
    registers.push_back('{REG_VC_CFG + 12'(16 * v + 12), 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h2468_ACE0
                        });
  end
  lane_mask = 32'((1 << LANES) - 1);
  build = {1'b0, 7'(FRAME_WORDS), 4'h0, 4'(TX_FRAMES), 3'h0, 5'(RX_FRAMES), 4'(VCS), 4'(LANES)};

  for (int e = 0; e < ENDS; e++) begin
    $display("phase: end %s identity and reset values", end_name(e));
    apb_read(e, REG_ID, value);
    expect_equal($sformatf("end %s ID", end_name(e)), value, 32'h4C44_4701);
    apb_read(e, REG_BUILD, value);
    expect_equal($sformatf("end %s BUILD", end_name(e)), value, build);
    foreach (registers[i]) begin
      apb_read(e, registers[i].address, value);
      expect_equal($sformatf("end %s reset value of 0x%03x", end_name(e), registers[i].address),
                   value & registers[i].mask, registers[i].reset_value);
    end
    apb_read(e, REG_COMMIT_STATUS, value);
    expect_equal($sformatf("end %s COMMIT_STATUS", end_name(e)), value, 0);
    apb_read(e, REG_ISOLATION, value);
    expect_equal($sformatf("end %s ISOLATION", end_name(e)), value, 0);
    apb_read(e, REG_IRQ_STATUS, value);
    $display("  end %s IRQ_STATUS after link up %02x", end_name(e), value);
    expect_equal($sformatf("end %s IRQ_STATUS other than link up", end_name(e)), value & 32'hF7, 0);
    expect_equal($sformatf("end %s IRQ_STATUS link up", end_name(e)), value[3], 1);
    apb_write(e, REG_IRQ_STATUS, 32'hFF);
    apb_read(e, REG_IRQ_STATUS, value);
    expect_equal($sformatf("end %s IRQ_STATUS after writing ones", end_name(e)), value, 0);
    apb_read(e, REG_LINK_STATUS, value);
    expect_equal($sformatf("end %s LINK_STATUS", end_name(e)), value, {
                 7'd0, 1'b1, lane_mask[7:0], lane_mask[7:0], lane_mask[7:0]});
    apb_read(e, REG_LANE_STATE, value);
    for (int l = 0; l < LANES; l++)
    expect_equal($sformatf("end %s LANE_STATE lane %0d", end_name(e), l), value[3*l+:3],
                 LANE_STATE_ACTIVE);
    for (logic [11:0] address = REG_RX_ERROR; address <= REG_BABBLE; address += 4) begin
      apb_read(e, address, value);
      expect_equal($sformatf("end %s counter 0x%03x", end_name(e), address), value, 0);
    end

    // Unmapped addresses read zero and ignore writes
    foreach (unused_addresses[i]) begin
      apb_write(e, unused_addresses[i], 32'hFFFF_FFFF);
      apb_read(e, unused_addresses[i], value);
      expect_equal($sformatf("end %s unmapped 0x%03x", end_name(e), unused_addresses[i]), value, 0);
    end

    // Shadows read back, then get their reset values again
    $display("phase: end %s shadow registers", end_name(e));
    foreach (registers[i]) apb_write(e, registers[i].address, registers[i].pattern);
    foreach (registers[i]) begin
      apb_read(e, registers[i].address, value);
      expect_equal($sformatf("end %s read back 0x%03x", end_name(e), registers[i].address),
                   value & registers[i].mask, registers[i].pattern & registers[i].mask);
    end
    foreach (registers[i]) apb_write(e, registers[i].address, registers[i].reset_value);

    // An unchanged commit completes as done
    $display("phase: end %s commit with unchanged lanes", end_name(e));
    apb_write(e, REG_COMMIT, 1);
    start = now();
    do begin
      apb_read(e, REG_COMMIT_STATUS, value);
      if (value[1:0] != 2'd1) break;
      run_link(10);
    end while (link_cycles(
        start, now()
    ) < 5000);
    $display("  end %s COMMIT_STATUS %0d after %0d link cycles", end_name(e), value[1:0],
             link_cycles(start, now()));
    expect_equal($sformatf("end %s COMMIT_STATUS after commit", end_name(e)), value, 2);
    apb_read(e, REG_IRQ_STATUS, value);
    expect_equal($sformatf("end %s IRQ_STATUS commit done", end_name(e)), value[0], 1);
    apb_write(e, REG_IRQ_STATUS, 32'h1);
    apb_read(e, REG_IRQ_STATUS, value);
    expect_equal($sformatf("end %s IRQ_STATUS commit done after clear", end_name(e)), value[0], 0);
  end
  report_mismatches("registers");

  // The link still carries traffic after the commits
  start = now();
  set_traffic(END_A, 20);
  set_traffic(END_B, 20);
  wait_delivered("apb smoke");
  print_traffic(start);
  check_both(clean_expectation(), clean_expectation());
endtask
