// ALIGN tests: damaged words that read K28.1, and ALIGN intervals that differ between the ends

localparam int ALIGN_RECOVERY_LIMIT = 234;
localparam int ALIGN_PHASE_CYCLES = 6000;

// Damaged words per lane, for the RX_ERROR check at B
int align_hits[TB_MAX_LANES];

// Take the ALIGN interval from +ALIGN_INTERVAL=N, or the reset value
function automatic int align_plusarg_interval();
  int interval;
  if (!$value$plusargs("ALIGN_INTERVAL=%d", interval)) interval = ALIGN_INTERVAL;
  return interval;
endfunction

// Damage the word lead words before a pair on a lane, between frames, and time the first beat
// at B whose first word left A after the damaged word
task automatic align_measure_lead(input int lane, input int lead, output longint cycles);
  bit hit;
  realtime damage_time;
  realtime hit_time;
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  run_link(2);
  inject(AB, lane, INJECT_ALIGN_CODE, KIND_ANY, 0, lead, 20000, hit, damage_time, hit_time);
  if (!hit) fail($sformatf("lane %0d: no word between frames %0d words before a pair", lane, lead));
  align_hits[lane]++;
  mlane_fail_time = damage_time;
  mlane_resume_seen[END_B] = 1'b0;
  mlane_resume_armed[END_B] = 1'b1;
  while (!mlane_resume_seen[END_B] && link_cycles(damage_time, now()) < 5000) run_link(1);
  mlane_resume_armed[END_B] = 1'b0;
  mlane_track_on = 1'b0;
  if (!mlane_resume_seen[END_B]) begin
    report_link_state();
    fail($sformatf("lane %0d, %0d words before a pair: no new beat at B within 5000 link cycles",
                   lane, lead));
  end
  cycles = link_cycles(damage_time, mlane_resume_time[END_B]);
  $display("  lane %0d, %s word %0d before a pair, link cycle %0d: next new beat at B after %0d link cycles",
           lane, u_link.hit_kind[AB][lane].name(), lead, link_cycles(0, damage_time), cycles);
endtask

// One damaged word that reads K28.1 between frames before a pair and inside frames, on every lane
task automatic test_align_damage();
  int interval;
  int injections;
  int position;
  int rounds;
  int frame_words;
  bit hit;
  longint cycles;
  longint worst_lead;
  longint worst_frame;
  string worst_case;
  realtime start;
  counters_t c;
  test_rng = new(env.cfg.seed, 32'h701);
  interval = align_plusarg_interval();
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 40;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  raise_error_threshold();
  if (interval != ALIGN_INTERVAL) begin
    mlane_set_interval(interval);
  end
  start = now();
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(3 * (interval + 2) + 2000);
  mlane_start_irq_watch();
  scramble_fresh_counts();
  foreach (align_hits[l]) align_hits[l] = 0;
  injections = 0;

  // Between frames, two to four words before the lane's pair
  rounds = (LANES > 4) ? 2 : 3;
  $display("phase: ALIGN_INTERVAL %0d, a word between frames 2 to 4 words before a pair, %0d per lane and lead",
           interval, rounds);
  worst_lead = 0;
  for (int r = 0; r < rounds; r++) begin
    for (int lead = 2; lead <= 4; lead++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        run_link(50 + test_rng.below(200));
        align_measure_lead(lane, lead, cycles);
        injections++;
        if (cycles > worst_lead) worst_lead = cycles;
      end
    end
  end
  $display("  between frames: %0d words, worst %0d link cycles to the next new beat, limit %0d",
           injections, worst_lead, ALIGN_RECOVERY_LIMIT);
  if (worst_lead > ALIGN_RECOVERY_LIMIT)
    env.mismatches.push_back($sformatf("between frames: next new beat after %0d link cycles, limit %0d",
                                       worst_lead, ALIGN_RECOVERY_LIMIT));

  // Inside frames, from one to six words before a pair, then at random frame data words
  $display("phase: a frame data word 1 to 6 words before a pair on every lane, then %0d anywhere",
           2 * LANES);
  worst_frame = 0;
  frame_words = 0;
  for (int lead = 1; lead <= 6 + 2; lead++) begin
    for (int lane = 0; lane < LANES; lane++) begin
      hit = 1'b0;
      for (int attempt = 0; attempt < 5 && !hit; attempt++) begin
        run_link(100 + test_rng.below(200));
        measure_recovery(lane, INJECT_ALIGN_CODE, KIND_DATA, 0, (lead <= 6) ? lead : 0, cycles,
                         hit, position);
      end
      if (!hit) fail($sformatf("lane %0d: no frame data word %0d words before a pair", lane, lead));
      align_hits[lane]++;
      injections++;
      frame_words++;
      note_recovery(cycles, $sformatf("lane %0d, frame word %0d, %0s", lane, position,
                                      (lead <= 6) ? $sformatf("%0d before a pair", lead) : "anywhere"),
                    worst_frame, worst_case);
      run_link(200);
    end
  end
  $display("recovery: %0d frame words, worst %0d link cycles (%s), limit %0d", frame_words,
           worst_frame, worst_case, ALIGN_RECOVERY_LIMIT);
  if (worst_frame > ALIGN_RECOVERY_LIMIT)
    env.mismatches.push_back($sformatf("inside frames: worst recovery %0d link cycles (%s), limit %0d",
                                       worst_frame, worst_case, ALIGN_RECOVERY_LIMIT));

  // One lane error per damaged word and the link up throughout
  run_link(500);
  read_counters(END_B, c);
  for (int l = 0; l < LANES; l++)
    expect_equal($sformatf("end B RX_ERROR[%0d], one per damaged word", l), c.rx_error[l],
                 align_hits[l]);
  for (int e = 0; e < ENDS; e++)
    expect_equal($sformatf("link-down events at %s", end_name(e)), mlane_link_downs[e], 0);
  mlane_irq_on = 1'b0;
  report_mismatches("K28.1 damage");
  mlane_finish("K28.1 damage", start, 2 * frame_words + 4);
endtask

// Wait for two regular pairs from an end and check their spacing
task automatic align_check_spacing(input int end_id, input int interval);
  int pairs;
  realtime first;
  pairs = mlane_pairs[end_id];
  while (mlane_pairs[end_id] == pairs) run_link(1);
  first = mlane_pair_time[end_id];
  pairs = mlane_pairs[end_id];
  while (mlane_pairs[end_id] == pairs) run_link(1);
  if (link_cycles(first, mlane_pair_time[end_id]) != interval + 2)
    fail($sformatf("ALIGN_INTERVAL %0d at %s: pairs %0d link cycles apart, expected %0d", interval,
                   end_name(end_id), link_cycles(first, mlane_pair_time[end_id]), interval + 2));
endtask

// Commit an ALIGN interval at one end only, with traffic both ways, and run a phase. The far end
// takes it by LSET, so both ends must end on it.
task automatic align_commit_one_end(input int end_id, input int interval);
  int outcome;
  int previous;
  longint cycles_taken;
  logic [31:0] value;
  counters_t c;
  mlane_keep_table();
  apb_write(end_id, REG_LINK_CFG, {16'h0000, 8'(interval), 7'd0, 1'(end_id == END_A)});

  // The deskew check follows each sender's interval, the longer one while it changes
  previous = interval_of[end_id];
  for (int e = 0; e < ENDS; e++) align_interval_at[e] = (interval > previous) ? interval : previous;
  mlane_commit(end_id, outcome, cycles_taken);
  if (outcome != MLANE_COMMIT_DONE)
    fail($sformatf("ALIGN_INTERVAL %0d at %s: commit %s", interval, end_name(end_id),
                   mlane_outcome_text(outcome)));
  for (int e = 0; e < ENDS; e++) begin
    align_check_spacing(e, interval);
    apb_read(e, MLANE_REG_LANE_INTERVAL, value);
    if (value != 32'(interval))
      fail($sformatf("ALIGN_INTERVAL %0d committed at %s: LANE_INTERVAL at %s reads %08x",
                     interval, end_name(end_id), end_name(e), value));
  end
  for (int e = 0; e < ENDS; e++) align_interval_at[e] = interval;
  mlane_run(ALIGN_PHASE_CYCLES);
  $display("phase: ALIGN_INTERVAL %0d committed at %s, %0d at A and %0d at B, %0d link cycles",
           interval, end_name(end_id), interval_of[END_A], interval_of[END_B],
           ALIGN_PHASE_CYCLES);
  for (int e = 0; e < ENDS; e++) begin
    read_counters(e, c);
    for (int l = 0; l < LANES; l++) begin
      expect_equal($sformatf("%0d at A, %0d at B: end %s RX_ERROR[%0d]", interval_of[END_A],
                             interval_of[END_B], end_name(e), l), c.rx_error[l], 0);
      expect_equal($sformatf("%0d at A, %0d at B: end %s LANE_DISCONNECT[%0d]", interval_of[END_A],
                             interval_of[END_B], end_name(e), l), c.lane_disconnect[l], 0);
    end
    expect_equal($sformatf("%0d at A, %0d at B: link-down events at %s", interval_of[END_A],
                           interval_of[END_B], end_name(e)), mlane_link_downs[e], 0);
  end
  report_mismatches($sformatf("ALIGN_INTERVAL %0d at %s alone", interval, end_name(end_id)));
endtask

// Each end in turn commits ALIGN intervals that the other end takes by LSET
task automatic test_align_interval();
  int steps[5] = '{40, 48, 56, 255, ALIGN_INTERVAL};
  realtime start;
  test_rng = new(env.cfg.seed, 32'h702);
  mlane_bring_up();
  mlane_print_skew();
  mlane_start_watch();
  mlane_background_traffic(600, 80);
  start = now();
  mlane_run(2000);
  mlane_start_irq_watch();
  scramble_fresh_counts();
  for (int e = 0; e < ENDS; e++) begin
    foreach (steps[i]) align_commit_one_end(e, steps[i]);
  end
  mlane_irq_on = 1'b0;
  mlane_finish("ALIGN intervals committed at one end", start, 0);
endtask

// A damaged word about word P in the first interval after the far end lengthens its interval

localparam int ALIGN_SHORT = 40;
localparam int ALIGN_LONG = 255;
localparam int ALIGN_AIM_TRIES = 4;

// Aim correction in link cycles, learned from the word that each damage hit
int align_aim_correction = 0;
string align_problems[$];

// First LINK_STATUS of B with the link down while the poll runs
bit align_poll_on = 1'b0;
bit align_down_seen;
longint align_down_cycle;
logic [31:0] align_down_status;

task automatic align_poll_link();
  logic [31:0] status;
  align_down_seen = 1'b0;
  while (align_poll_on) begin
    apb_read(END_B, REG_LINK_STATUS, status);
    if (!status[24] && !align_down_seen) begin
      align_down_seen = 1'b1;
      align_down_cycle = mlane_cycle();
      align_down_status = status;
    end
    run_link(4);
  end
endtask

// A's regular pairs come at ALIGN_SHORT and B has measured P from them. A commits ALIGN_LONG at
// its end alone just after one of its pairs, and the word of lane 0 that A sends `position`
// words after that pair is damaged on every byte. Gives the word hit, or -1 when A's commit
// came too late for that interval.
task automatic align_lengthen_trial(input int position, output int hit_word);
  int pairs;
  int reference;
  longint pair_cycle;
  longint next_gap;
  longint cycles;
  realtime pair_time;
  realtime damage_time;
  logic [31:0] status;
  counters_t c[ENDS];
  string what;
  wait_fault_idle(AB, 0);
  clear_all_counters();
  for (int e = 0; e < ENDS; e++) mlane_link_downs[e] = 0;

  // Commit the long interval at A right after a pair, well before word P of its interval
  pairs = mlane_pairs[END_A];
  while (mlane_pairs[END_A] == pairs) run_link(1);
  pairs = mlane_pairs[END_A];
  pair_time = mlane_pair_time[END_A];
  pair_cycle = link_cycles(0, pair_time);
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(ALIGN_LONG), 8'h01});
  apb_write(END_A, REG_COMMIT, 1);
  align_interval_at[END_A] = ALIGN_LONG;
  if (mlane_cycle() + 2 > pair_cycle + 1 + position + align_aim_correction)
    fail($sformatf("the commit at A took until link cycle %0d, past word %0d after the pair at %0d",
                   mlane_cycle(), position, pair_cycle));

  // Damage the word that A sends `position` words after the pair
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  mlane_wait_cycle(pair_cycle + 1 + position + align_aim_correction);
  #1ps;
  u_link.burst(AB, 0, 1);
  run_link(3);
  while (!u_link.damage_seen[AB][0]) begin
    if (link_cycles(pair_time, now()) > 400) fail("the damaged word never reached B");
    run_link(1);
  end
  damage_time = u_link.damage_time[AB][0];
  hit_word = int'(link_cycles(pair_time, u_link.hit_time[AB][0])) - 2;
  align_aim_correction += position - hit_word;

  // Time the next new beat at B, and watch B's link status meanwhile
  align_poll_on = 1'b1;
  fork
    align_poll_link();
  join_none
  mlane_fail_time = damage_time;
  mlane_resume_seen[END_B] = 1'b0;
  mlane_resume_armed[END_B] = 1'b1;
  while (!mlane_resume_seen[END_B] && link_cycles(damage_time, now()) < 5000) run_link(1);
  mlane_resume_armed[END_B] = 1'b0;
  mlane_track_on = 1'b0;
  cycles = mlane_resume_seen[END_B] ? link_cycles(damage_time, mlane_resume_time[END_B]) : -1;
  align_poll_on = 1'b0;
  run_link(16);

  // A's next pair shows whether the long interval was in force for this one
  while (mlane_pairs[END_A] == pairs && link_cycles(pair_time, now()) < ALIGN_LONG + 200)
    run_link(1);
  next_gap = mlane_pairs[END_A] == pairs ? -1 : link_cycles(pair_time, mlane_pair_time[END_A]);
  run_link(300);
  apb_read(END_A, REG_COMMIT_STATUS, status);
  for (int e = 0; e < ENDS; e++) read_counters(e, c[e]);
  what = $sformatf("A's interval %0d to %0d, word %0d after its pair damaged", ALIGN_SHORT,
                   ALIGN_LONG, hit_word);
  $display("  %s: damage at B's port at link cycle %0d, A's next pair %0d rows after its last, next new beat at B after %0d link cycles, link down A %0d B %0d",
           what, link_cycles(0, damage_time), next_gap, cycles, mlane_link_downs[END_A],
           mlane_link_downs[END_B]);
  for (int l = 0; l < LANES; l++)
    $display("    lane %0d: RX_ERROR at B %0d (reference %0d), LANE_DISCONNECT A %0d B %0d", l,
             c[END_B].rx_error[l], lane_errors[AB][l] - lane_error_base[AB][l],
             c[END_A].lane_disconnect[l], c[END_B].lane_disconnect[l]);
  if (align_down_seen)
    $display("    B's LINK_STATUS %08x (link down) at link cycle %0d, %0d after the damage",
             align_down_status, align_down_cycle, align_down_cycle - link_cycles(0, damage_time));
  if (status[1:0] != 2'(MLANE_COMMIT_DONE))
    fail($sformatf("%s: COMMIT_STATUS at A %0d", what, status[1:0]));
  if (next_gap != ALIGN_LONG + 2) begin
    $display("  %s: the long interval was not yet in force, trial repeated", what);
    hit_word = -1;
  end else begin
    for (int l = 0; l < LANES; l++) begin
      reference = lane_errors[AB][l] - lane_error_base[AB][l];
      if (c[END_B].rx_error[l] != reference)
        align_problems.push_back($sformatf("%s: RX_ERROR[%0d] at B %0d, reference %0d", what, l,
                                           c[END_B].rx_error[l], reference));
      for (int e = 0; e < ENDS; e++)
        if (c[e].lane_disconnect[l] != 0)
          align_problems.push_back($sformatf("%s: LANE_DISCONNECT[%0d] at %s %0d", what, l,
                                             end_name(e), c[e].lane_disconnect[l]));
    end
    for (int e = 0; e < ENDS; e++) begin
      if (mlane_link_downs[e] != 0)
        align_problems.push_back($sformatf("%s: %0d link-down events at %s", what,
                                           mlane_link_downs[e], end_name(e)));
    end
    if (cycles < 0 || cycles > ALIGN_RECOVERY_LIMIT)
      align_problems.push_back($sformatf("%s: next new beat at B after %0d link cycles, limit %0d",
                                         what, cycles, ALIGN_RECOVERY_LIMIT));
  end

  // Back to the short interval at A, with P measured again at B
  enable_checks(1'b0);
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(ALIGN_SHORT), 8'h01});
  mlane_commit_expect("short interval again at A", END_A, MLANE_COMMIT_DONE);
  align_interval_at[END_A] = -1;
  mlane_wait_up(what);
  mlane_run(6 * (ALIGN_SHORT + 2) + 200);
  enable_checks(1'b1);
endtask

// Both ends at ALIGN_SHORT, then the far end lengthens its interval alone and one word of the
// lane is damaged near word P of the first interval, swept over +POSITIONS
task automatic test_align_lengthen();
  int positions[$];
  int hit_word;
  int trials;
  bit reached;
  string text;
  realtime start;
  if (!$value$plusargs("POSITIONS=%s", text)) text = "38,39,40,41,42";
  mlane_parse_list(text, positions);
  u_link.set_rotation(AB, 0, 0);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 40;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_set_interval(ALIGN_SHORT);
  mlane_touched[0] = 1'b1;
  align_problems.delete();
  start = now();
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(2000);
  mlane_start_irq_watch();
  trials = 0;
  foreach (positions[i]) begin
    $display("phase: A lengthens its interval from %0d to %0d, word %0d after its pair damaged",
             ALIGN_SHORT, ALIGN_LONG, positions[i]);
    reached = 1'b0;
    for (int attempt = 0; attempt < ALIGN_AIM_TRIES && !reached; attempt++) begin
      align_lengthen_trial(positions[i], hit_word);
      reached = hit_word == positions[i];
      if (hit_word >= 0) trials++;
    end
    if (!reached)
      align_problems.push_back($sformatf("word %0d after A's pair not hit in %0d tries",
                                         positions[i], ALIGN_AIM_TRIES));
  end
  mlane_irq_on = 1'b0;
  $display("interval lengthened with a damaged word: %0d trials, %0d problems", trials,
           align_problems.size());
  mlane_finish("interval lengthened with a damaged word", start, 40 * trials);
  foreach (align_problems[i]) env.mismatches.push_back(align_problems[i]);
  report_mismatches("interval lengthened with a damaged word");
endtask
