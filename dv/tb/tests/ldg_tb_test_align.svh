// ALIGN tests: damaged words that read K28.1, and ALIGN intervals that differ between the ends

localparam int ALIGN_RECOVERY_LIMIT = 234;
localparam int ALIGN_PHASE_CYCLES = 6000;

// Regular ALIGN pairs that each end sends (byte 2 bit 6 clear), with the tag they carry
bit align_log_on = 1'b0;
realtime align_regular_time[ENDS][$];
logic [3:0] align_regular_tag[ENDS][$];

always @(posedge link_clk) begin
  logic [31:0] word;
  if (align_log_on) begin
    for (int e = 0; e < ENDS; e++) begin
      for (int l = 0; l < LANES; l++) begin
        if (phy_tx_quiet[e][l] || phy_pd[e][l] || phy_tx_k[e][l] != 4'b0001) continue;
        word = phy_tx_data[e][l];
        if (word[7:0] != 8'h3C || word[23] || word[22] || crc8(word) != word[31:24]) continue;
        align_regular_time[e].push_back($realtime);
        align_regular_tag[e].push_back(word[19:16]);
        break;
      end
    end
  end
end

// Index of the regular pair that an end sent at a time, or -1
function automatic int align_regular_at(input int end_id, input realtime at);
  foreach (align_regular_time[end_id][i]) if (align_regular_time[end_id][i] == at) return i;
  return -1;
endfunction

// Set when the ALIGN interval is agreed with the far end, which LANE_INTERVAL shows. Where it
// reads zero there is no such register, and an interval committed at one end acts alone.
localparam logic [11:0] ALIGN_REG_LANE_INTERVAL = 12'h110;
bit align_agreed;

task automatic align_read_agreed();
  logic [31:0] value;
  apb_read(END_A, ALIGN_REG_LANE_INTERVAL, value);
  align_agreed = value != 0;
  $display("LANE_INTERVAL at A reads %0d: the ALIGN interval is %s", value,
           align_agreed ? "agreed with the far end" : "committed at each end alone");
endtask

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
  longint spacing;
  align_regular_time[end_id].delete();
  align_regular_tag[end_id].delete();
  align_log_on = 1'b1;
  while (align_regular_time[end_id].size() < 2) run_link(1);
  align_log_on = 1'b0;
  spacing = link_cycles(align_regular_time[end_id][0], align_regular_time[end_id][1]);
  if (spacing != interval + 2)
    fail($sformatf("ALIGN_INTERVAL %0d at %s: pairs %0d link cycles apart, expected %0d", interval,
                   end_name(end_id), spacing, interval + 2));
endtask

// Commit an ALIGN interval at one end only, with traffic both ways, and run a phase. The far end
// takes it by LSET, so both ends must end on it.
task automatic align_commit_one_end(input int end_id, input int interval);
  int outcome;
  longint cycles_taken;
  logic [31:0] value;
  counters_t c;
  mlane_keep_table();
  apb_write(end_id, REG_LINK_CFG, {16'h0000, 8'(interval), 7'd0, 1'(end_id == END_A)});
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
  align_read_agreed();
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
string align_problems[$];

// A's regular pairs come at ALIGN_SHORT. A commits ALIGN_LONG, and the word of a lane that A
// sends `position` words after the load of the first regular pair of the long interval is
// damaged on every byte. Where the interval is agreed, that pair is the first regular pair that
// carries the tag of A's request. Otherwise A commits alone right after a pair, and that pair
// starts the long interval when the commit reaches the link side in time. Gives the word hit,
// or -1 when the long interval did not follow the pair hit.
task automatic align_lengthen_trial(input string config_text, input int lane, input int position,
                                    output int hit_word);
  int lsets;
  int pairs;
  int index;
  logic [7:0] tag;
  longint gap;
  realtime target;
  counters_t c[ENDS];
  bit hit;
  bit first_of_tag;
  string what;
  logic [7:0] all;
  all = 8'((1 << LANES) - 1);
  hit_word = -1;
  wait_fault_idle(AB, lane);
  clear_all_counters();
  burst_crc16_seen = 0;
  burst_retry_seen = 0;
  for (int e = 0; e < ENDS; e++) mlane_link_downs[e] = 0;
  for (int e = 0; e < ENDS; e++) begin
    align_regular_time[e].delete();
    align_regular_tag[e].delete();
  end
  align_log_on = 1'b1;
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(ALIGN_LONG), 8'h01});
  what = $sformatf("lane %0d (skew %0d), A's interval %0d to %0d, word %0d of the first long interval",
                   lane, u_link.skew[AB][lane], ALIGN_SHORT, ALIGN_LONG, position);

  if (align_agreed) begin
    // Take the tag from A's request and aim at the first regular pair that carries it
    lsets = mlane_lsets.size();
    mlane_log_on = 1'b1;
    switch_commit_start(END_A);
    tag = '0;
    index = lsets;
    forever begin
      while (index < mlane_lsets.size()) begin
        if (mlane_lsets[index].sender == END_A && mlane_lsets[index].kind == MLANE_LSET_KIND_REQUEST)
          break;
        index++;
      end
      if (index < mlane_lsets.size()) break;
      if (switch_commit_done) fail($sformatf("%s: A's commit ended without a request", what));
      run_link(1);
    end
    tag = mlane_lsets[index].tag;
    burst_trial(config_text, lane, 1'b1, 1, -1, position + 2, BURST_SLIP_NONE, 2000, hit,
                32'h00CF_0000, {12'h000, tag[3:0], 16'h0000}, $sformatf("word %0d", position));
  end else begin
    // Arm on A's next regular pair, and commit at A as soon as it has left
    pairs = align_regular_time[END_A].size();
    while (align_regular_time[END_A].size() == pairs) run_link(1);
    pairs = align_regular_time[END_A].size();
    fork
      begin
        while (align_regular_time[END_A].size() == pairs) run_link(1);
        switch_commit_start(END_A);
      end
    join_none
    burst_trial(config_text, lane, 1'b1, 1, -1, position + 2, BURST_SLIP_NONE, 2000, hit,
                32'h00C0_0000, '0, $sformatf("word %0d", position));
  end
  if (!hit) fail($sformatf("%s: no regular pair of A to aim at", what));
  switch_commit_end(what, all, END_A);

  // The pair hit and the gap after it
  target = u_link.hit_time[AB][lane] - (position + 2) * LINK_PERIOD;
  while (align_regular_at(END_A, target) >= 0 &&
         align_regular_at(END_A, target) + 1 >= align_regular_time[END_A].size() &&
         link_cycles(target, now()) < ALIGN_LONG + 100)
    run_link(1);
  align_log_on = 1'b0;
  index = align_regular_at(END_A, target);
  if (index < 0) fail($sformatf("%s: the word hit follows no regular pair of A", what));
  gap = index + 1 < align_regular_time[END_A].size() ?
      link_cycles(target, align_regular_time[END_A][index+1]) : -1;
  first_of_tag = index == 0 || align_regular_tag[END_A][index-1] != align_regular_tag[END_A][index];
  hit_word = int'(link_cycles(target, u_link.hit_time[AB][lane])) - 2;

  for (int e = 0; e < ENDS; e++) read_counters(e, c[e]);
  $display("    A's next regular pair %0d rows after the one hit, link-down events A %0d B %0d",
           gap, mlane_link_downs[END_A], mlane_link_downs[END_B]);
  for (int l = 0; l < LANES; l++)
    $display("    lane %0d: RX_ERROR at B %0d, LANE_DISCONNECT A %0d B %0d", l,
             c[END_B].rx_error[l], c[END_A].lane_disconnect[l], c[END_B].lane_disconnect[l]);
  if (gap != ALIGN_LONG + 2 || (align_agreed && !first_of_tag)) begin
    $display("  %s: the pair hit did not start the first long interval, trial repeated", what);
    hit_word = -1;
  end else begin
    // One damaged word is one lane error, on its lane only, and takes no lane or link down
    for (int l = 0; l < LANES; l++) begin
      if (c[END_B].rx_error[l] != (l == lane ? 1 : 0))
        align_problems.push_back($sformatf("%s: RX_ERROR[%0d] at B %0d, expected %0d", what, l,
                                           c[END_B].rx_error[l], l == lane ? 1 : 0));
      if (c[END_A].rx_error[l] != 0)
        align_problems.push_back($sformatf("%s: RX_ERROR[%0d] at A %0d, expected 0", what, l,
                                           c[END_A].rx_error[l]));
      for (int e = 0; e < ENDS; e++)
        if (c[e].lane_disconnect[l] != 0)
          align_problems.push_back($sformatf("%s: LANE_DISCONNECT[%0d] at %s %0d", what, l,
                                             end_name(e), c[e].lane_disconnect[l]));
    end
    for (int e = 0; e < ENDS; e++)
      if (mlane_link_downs[e] != 0)
        align_problems.push_back($sformatf("%s: %0d link-down events at %s", what,
                                           mlane_link_downs[e], end_name(e)));
  end

  // Back to the short interval at A
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(ALIGN_SHORT), 8'h01});
  mlane_commit_expect("short interval again at A", END_A, MLANE_COMMIT_DONE);
  mlane_wait_up(what);
  mlane_run(6 * (ALIGN_SHORT + 2) + 200);
endtask

// Both ends at ALIGN_SHORT, then A lengthens its interval and one word of a lane is damaged
// about word P of the first long interval. Positions come from +POSITIONS, lanes are taken in
// turn, and the skews from A to B from +SKEWS_AB. Traffic runs both ways, VC 0 backlogged with
// 256-byte packets at LANES 2 and more.
task automatic test_align_lengthen();
  int positions[$];
  int hit_word;
  int trials;
  int lane;
  bit reached;
  string text;
  string config_text;
  realtime start;
  if (!$value$plusargs("POSITIONS=%s", text)) text = "38,39,40,41,42";
  mlane_parse_list(text, positions);
  for (int l = 0; l < LANES; l++) u_link.set_rotation(AB, l, 0);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  burst_clear();
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  align_read_agreed();
  mlane_set_interval(ALIGN_SHORT);
  align_problems.delete();
  start = now();
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(2000);
  mlane_start_irq_watch();
  config_text = $sformatf("LANES %0d, A's interval %0d to %0d", LANES, ALIGN_SHORT, ALIGN_LONG);
  trials = 0;
  lane = 0;
  foreach (positions[i]) begin
    for (int n = 0; n < LANES; n++) begin
      $display("phase: A lengthens its interval from %0d to %0d, lane %0d, word %0d of the first long interval damaged",
               ALIGN_SHORT, ALIGN_LONG, lane, positions[i]);
      reached = 1'b0;
      for (int attempt = 0; attempt < ALIGN_AIM_TRIES && !reached; attempt++) begin
        align_lengthen_trial(config_text, lane, positions[i], hit_word);
        reached = hit_word == positions[i];
        if (reached) trials++;
      end
      if (!reached)
        align_problems.push_back($sformatf("lane %0d, word %0d of the first long interval not hit in %0d tries",
                                           lane, positions[i], ALIGN_AIM_TRIES));
      lane = (lane + 1) % LANES;
    end
  end
  mlane_irq_on = 1'b0;
  $display("interval lengthened with a damaged word: %0d trials, %0d recovery misses, worst %0d link cycles, limit %0d",
           trials, burst_misses, burst_worst_all(), ALIGN_RECOVERY_LIMIT);
  foreach (burst_groups[i])
    $display("  %-48s %3d trials, worst %0d (%s)", burst_groups[i], burst_count[burst_groups[i]],
             burst_worst[burst_groups[i]], burst_worst_case[burst_groups[i]]);
  scramble_fresh_counts();
  mlane_run(2000);
  mlane_finish("interval lengthened with a damaged word", start, 40 * trials + 40);
  foreach (burst_problems[i]) env.mismatches.push_back(burst_problems[i]);
  foreach (align_problems[i]) env.mismatches.push_back(align_problems[i]);
  report_mismatches("interval lengthened with a damaged word");
endtask

// Two regular ALIGN pairs in a row lost on one lane, their four words replaced by data words or
// by damaged words, or one pair replaced by data words

localparam int MISSING_THRESHOLD = 3;
localparam int MISSING_WINDOW = 3000;
localparam int MISSING_WAIT = 4000;

// Link cycles from the word that decides a disconnect at the PHY port to the lane going quiet,
// as in the first stage of the takeover budget
localparam int MISSING_DISCONNECT_CYCLES = 4;

string missing_problems[$];
longint missing_worst;

// Replace the four words of two consecutive regular pairs of A on a lane, each word a data word
// (pattern bit clear) or damaged on every byte (set), and time B's disconnect of the lane from
// the first of them at B's PHY port. With one pair, its two words are sent as data words.
task automatic missing_trial(input int trial, input int lane, input logic [3:0] pattern,
                             input int interval, input int pairs, input int threshold);
  counters_t c[ENDS];
  realtime first;
  realtime start;
  longint quiet;
  int damaged;
  int low;
  int high;
  int bound;
  string pair_text;
  string what;
  logic [7:0] all;
  all = 8'((1 << LANES) - 1);
  damaged = $countones(pattern);
  bound = 2 * interval + 9;
  pair_text = "two pairs";
  if (pairs == 1) pair_text = "one pair";
  what = $sformatf("trial %0d, lane %0d (skew %0d), words of %s %s", trial, lane,
                   u_link.skew[AB][lane], pair_text, pattern == 4'b0000 ? "sent as data" :
                   $sformatf("damaged %b, last word first", pattern));
  run_link(50 + test_rng.below(200));
  wait_fault_idle(AB, lane);
  clear_all_counters();
  for (int e = 0; e < ENDS; e++) mlane_link_downs[e] = 0;

  // Wait for the first replaced word at B's port, then for B to take the lane down
  u_link.replace_align(AB, lane, 2 * pairs, {4'h0, pattern});
  run_link(3);
  start = now();
  while (!u_link.damage_seen[AB][lane]) begin
    if (link_cycles(start, now()) > 3 * (interval + 2) + 200)
      fail($sformatf("%s: no ALIGN pair reached B", what));
    run_link(1);
  end
  first = u_link.damage_time[AB][lane];
  quiet = -1;
  while (quiet < 0 && link_cycles(first, now()) < MISSING_WAIT) begin
    run_link(1);
    #1ps;
    if (phy_tx_quiet[END_B][lane] === 1'b1 || phy_pd[END_B][lane] === 1'b1)
      quiet = link_cycles(first, now());
  end
  for (int e = 0; e < ENDS; e++) read_counters(e, c[e]);

  // A lane error for each missing pair and each damaged word, and a disconnect within the
  // bound. The count stops at the disconnect, which comes at the fourth error by the error
  // threshold at the latest. A pair that brings no slot may also cost a deskew error.
  // One pair of data words costs exactly the missing-pair error and the deskew error, and the
  // lane goes down on the error threshold before its next pair when that is below 2.
  low = damaged + 2 < threshold + 1 ? damaged + 2 : threshold + 1;
  high = damaged + 4;
  if (pairs == 1) begin
    low = 2;
    high = 2;
    bound = interval;
  end
  $display("  %s: first word at B's port at link cycle %0d, lane quiet at B %0s, RX_ERROR %0d (%0d to %0d), LANE_DISCONNECT B %0d A %0d",
           what, link_cycles(0, first), quiet < 0 ? "never" : $sformatf("+%0d", quiet),
           c[END_B].rx_error[lane], low, high, c[END_B].lane_disconnect[lane],
           c[END_A].lane_disconnect[lane]);
  if (pairs == 1 && threshold >= 2) begin
    if (quiet >= 0)
      missing_problems.push_back($sformatf("%s: lane quiet at B after %0d link cycles, threshold %0d",
                                           what, quiet, threshold));
  end else if (quiet < 0)
    missing_problems.push_back($sformatf("%s: no disconnect within %0d link cycles, bound %0d words",
                                         what, MISSING_WAIT, bound));
  else if (quiet > bound + MISSING_DISCONNECT_CYCLES)
    missing_problems.push_back($sformatf("%s: lane quiet at B after %0d link cycles, bound %0d words + %0d",
                                         what, quiet, bound, MISSING_DISCONNECT_CYCLES));
  if (quiet > missing_worst) missing_worst = quiet;
  if (quiet < 0) missing_worst = MISSING_WAIT;
  if (c[END_B].rx_error[lane] < low || c[END_B].rx_error[lane] > high)
    missing_problems.push_back($sformatf("%s: RX_ERROR[%0d] at B %0d, expected %0d to %0d", what,
                                         lane, c[END_B].rx_error[lane], low, high));
  if (c[END_B].lane_disconnect[lane] != ((pairs == 1 && threshold >= 2) ? 0 : 1))
    missing_problems.push_back($sformatf("%s: LANE_DISCONNECT[%0d] at B %0d", what, lane,
                                         c[END_B].lane_disconnect[lane]));
  for (int l = 0; l < LANES; l++) begin
    if (l == lane) continue;
    if (c[END_B].rx_error[l] != 0)
      missing_problems.push_back($sformatf("%s: RX_ERROR[%0d] at B %0d, expected 0", what, l,
                                           c[END_B].rx_error[l]));
    for (int e = 0; e < ENDS; e++)
      if (c[e].lane_disconnect[l] != 0)
        missing_problems.push_back($sformatf("%s: LANE_DISCONNECT[%0d] at %s %0d", what, l,
                                             end_name(e), c[e].lane_disconnect[l]));
  end

  // Let the lane come back into the set before the next trial
  if (quiet >= 0) begin
    for (int e = 0; e < ENDS; e++) mlane_wait_active(e, lane, MLANE_REINIT_LIMIT + 1000);
    mlane_expect_maps(what, all, all, MLANE_SETTLE_WAIT);
    mlane_wait_up(what);
  end
  mlane_run(3 * (interval + 2));
endtask

// Two missing regular pairs on one lane, every lane in turn, with the error threshold at 3 in a
// window of 3,000 cycles. +PATTERNS lists the damage patterns of the four words (0 sends them
// all as data words), +ROUNDS the passes over the lanes and patterns, and +ALIGN_INTERVAL the
// interval at both ends (64 unless given). +PAIRS=1 replaces one pair by data words instead, and
// +THRESHOLD sets the error threshold. Traffic runs both ways, VC 0 backlogged.
task automatic test_align_missing();
  int interval;
  int rounds;
  int pairs;
  int threshold;
  int trial;
  int patterns[$];
  string text;
  realtime start;
  if (!$value$plusargs("ALIGN_INTERVAL=%d", interval)) interval = ALIGN_INTERVAL;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  if (!$value$plusargs("PATTERNS=%s", text)) text = "0";
  if (!$value$plusargs("PAIRS=%d", pairs)) pairs = 2;
  if (!$value$plusargs("THRESHOLD=%d", threshold)) threshold = MISSING_THRESHOLD;
  mlane_parse_list(text, patterns);
  if (pairs == 1 && text != "0") fail("one missing pair is tested with data words only");
  test_rng = new(env.cfg.seed, 32'h703);
  for (int l = 0; l < LANES; l++) u_link.set_rotation(AB, l, 0);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 20;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  if (interval != ALIGN_INTERVAL) mlane_set_interval(interval);
  commit_both(REG_ERROR_CFG, {8'd0, 8'(threshold), 16'(MISSING_WINDOW)});
  $display("ERROR_THRESHOLD %0d in a window of %0d cycles at both ends, ALIGN_INTERVAL %0d",
           threshold, MISSING_WINDOW, interval);
  missing_problems.delete();
  missing_worst = 0;
  start = now();
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(2000);
  trial = 0;
  for (int r = 0; r < rounds; r++) begin
    foreach (patterns[p]) begin
      $display("phase: round %0d, %0d missing pairs with words damaged as %b on every lane", r,
               pairs, 4'(patterns[p]));
      for (int lane = 0; lane < LANES; lane++) begin
        missing_trial(trial, lane, 4'(patterns[p]), interval, pairs, threshold);
        trial++;
      end
    end
  end
  $display("missing pairs: %0d trials, worst disconnect %0d link cycles after the first word, bound %0d words + %0d, %0d problems",
           trial, missing_worst, (pairs == 1) ? interval : 2 * interval + 9,
           MISSING_DISCONNECT_CYCLES,
           missing_problems.size());
  scramble_fresh_counts();
  mlane_run(2000);
  mlane_finish("missing ALIGN pairs", start, 4 * trial + 40);
  foreach (missing_problems[i]) env.mismatches.push_back(missing_problems[i]);
  report_mismatches("missing ALIGN pairs");
endtask
