// Burst recovery: bursts of 2 to 4 words on every frame word and around ALIGN pairs

localparam int BURST_RECOVERY_LIMIT = 234;
localparam int BURST_SLIP_NONE = 0;
localparam int BURST_SLIP_DROP = 1;
localparam int BURST_SLIP_REPEAT = 2;

// A burst that B answers with no NACK has lost nothing, which is settled once B has sent no
// NACK for this long after the damage
localparam int BURST_QUIET_WAIT = 600;

// Worst figure and trials per group of cases, in the order the groups first appear
string burst_groups[$];
longint burst_worst[string];
int burst_count[string];
string burst_worst_case[string];
int burst_trials;
int burst_replays;
int burst_withdrawn;
int burst_misses;

// Misses and counter mismatches, reported together once traffic has drained so that every
// figure of the sweep is printed
string burst_problems[$];

// B's CRC16_ERR and A's RETRY since the last clear, read after every trial
int burst_crc16_seen;
int burst_retry_seen;

function automatic string burst_slip_name(input int slip);
  case (slip)
    BURST_SLIP_DROP: return "drop";
    BURST_SLIP_REPEAT: return "repeat";
    default: return "none";
  endcase
endfunction

// Earliest frame of A with payload whose SOF left after a time, a replay only when asked
function automatic bit burst_first_frame(input realtime after, input bit replay_only,
                                         output frame_record_t record);
  bit found;
  found = 1'b0;
  for (int i = env.link.frames[END_A].size() - 1; i >= 0; i--) begin
    if (env.link.frames[END_A][i].sof_time <= after) break;
    if (env.link.frames[END_A][i].words > 0 && (env.link.frames[END_A][i].replay || !replay_only))
    begin
      record = env.link.frames[END_A][i];
      found  = 1'b1;
    end
  end
  if (!found && env.link.in_frame[END_A] && env.link.current[END_A].sof_time > after &&
      env.link.current[END_A].words > 0 && (env.link.current[END_A].replay || !replay_only)) begin
    record = env.link.current[END_A];
    found  = 1'b1;
  end
  return found;
endfunction

// First beat at B's RX AXI port, after a time, of the packet that a frame of A starts
function automatic bit burst_beat(input frame_record_t record, input realtime after,
                                  output realtime at);
  int number;
  int vc;
  number = int'(record.first_word[27:16]);
  vc = int'(record.first_word[30:28]);
  if (!env.sb.first_beat_time[END_A][vc].exists(number)) return 1'b0;
  at = env.sb.first_beat_time[END_A][vc][number];
  return at > after;
endfunction

// Where the pair of an ALIGN aim sat in A's frames
function automatic string burst_pair_place(input realtime sent);
  bit sof;
  bit replay;
  int id;
  id = frame_at(END_A, sent, sof, replay);
  if (id == -1) return "between frames";
  if (id == -2) return "in a SOF or END row";
  return "inside a frame";
endfunction

function automatic void burst_note(input string group, input longint cycles, input string what);
  if (!burst_count.exists(group)) begin
    burst_groups.push_back(group);
    burst_count[group] = 0;
    burst_worst[group] = -1;
  end
  burst_count[group]++;
  if (cycles > burst_worst[group]) begin
    burst_worst[group] = cycles;
    burst_worst_case[group] = what;
  end
endfunction

// One burst on lane A to B: a frame word of a position (0 or more), or an ALIGN pair with the
// burst started offset words from its first word and an optional slip of one of its words.
// Measure from the first damaged word at B's PHY port to the first beat, at B's RX AXI port, of
// the first frame that A sends again, or of the first frame that A sends after the burst when
// B needs nothing again. A mask and value narrow an ALIGN aim, and a label names its group.
task automatic burst_trial(input string config_text, input int lane, input bit in_map,
                           input int length, input int position, input int offset,
                           input int slip, input int max_wait, output bit hit,
                           input logic [31:0] align_mask = 32'h0080_0000,
                           input logic [31:0] align_value = '0, input string label = "",
                           input int switch_interval = 0);
  realtime start;
  realtime damage_time;
  realtime hit_time;
  realtime beat_time;
  realtime nack_time;
  frame_record_t record;
  logic [31:0] value;
  int crc16_errors;
  int retries;
  int nacks_before;
  int slip_applied;
  bit replayed;
  bit found;
  longint cycles;
  string aim;
  string group;
  string what;
  hit = 1'b0;

  // Arm the aimed burst and wait for its first damaged word at B's port
  wait_fault_idle(AB, lane);
  nacks_before = env.link.nacks[END_B];
  if (position >= 0)
    u_link.burst_aimed(AB, lane, length, KIND_ANY, position, 0, '0, '0, BURST_SLIP_NONE);
  else if (switch_interval > 0)
    u_link.burst_switch_pair(AB, lane, length, offset, switch_interval, slip);
  else u_link.burst_aimed(AB, lane, length, KIND_ALIGN, -1, offset, align_mask, align_value, slip);
  run_link(3);
  start = now();
  while (!u_link.damage_seen[AB][lane]) begin
    if (link_cycles(start, now()) > max_wait) begin
      u_link.cancel(AB, lane);
      start = now();
      while (!u_link.damage_seen[AB][lane] && link_cycles(start, now()) < 128) run_link(1);
      if (!u_link.damage_seen[AB][lane]) return;
      break;
    end
    run_link(1);
  end
  hit = 1'b1;
  damage_time = u_link.damage_time[AB][lane];
  hit_time = u_link.hit_time[AB][lane];

  // Wait for the first resent beat, or for B to show that it needs nothing again
  replayed = 1'b0;
  found = 1'b0;
  nack_time = 0;
  forever begin
    run_link(1);
    if (!found && env.link.nacks[END_B] != nacks_before) begin
      found = 1'b1;
      nack_time = env.link.last_nack_time[END_B];
    end
    if (burst_first_frame(hit_time, 1'b1, record)) begin
      replayed = 1'b1;
      if (burst_beat(record, damage_time, beat_time)) break;
    end else if (env.link.nacks[END_B] == nacks_before &&
                 link_cycles(damage_time, now()) > BURST_QUIET_WAIT) begin
      if (burst_first_frame(hit_time, 1'b0, record) && burst_beat(record, damage_time, beat_time))
        break;
    end
    if (link_cycles(damage_time, now()) > 5000) begin
      fail($sformatf("%s lane %0d: no %s frame delivered within 5000 link cycles of a burst",
                     config_text, lane, pick(replayed, "resent", "later")));
      return;
    end
  end
  cycles = link_cycles(damage_time, beat_time);
  burst_trials++;
  if (replayed) burst_replays++;

  // Let the replay finish, then take this trial's CRC-16 errors at B and replays at A
  run_link(200);
  apb_read(END_B, REG_CRC16_ERR, value);
  crc16_errors = int'(value) - burst_crc16_seen;
  burst_crc16_seen = int'(value);
  apb_read(END_A, REG_RETRY, value);
  retries = int'(value) - burst_retry_seen;
  burst_retry_seen = int'(value);

  // Name the case
  slip_applied = BURST_SLIP_NONE;
  if (u_link.slip_planned[AB][lane]) begin
    if (!u_link.slip_done[AB][lane])
      fail($sformatf("%s lane %0d: the planned ALIGN slip never happened", config_text, lane));
    slip_applied = slip;
  end
  if (position >= 0) begin
    aim = $sformatf("frame word %0d", position);
    if (position == 0) group = "SOF";
    else if (u_link.hit_kind[AB][lane] == KIND_END) group = "END";
    else group = "payload word";
  end else begin
    aim = $sformatf("ALIGN pair word %0d (pair %s)", offset,
                    burst_pair_place(hit_time - offset * LINK_PERIOD));
    group = $sformatf("ALIGN pair word %0d", offset);
  end
  if (label != "") begin
    aim = {label, ", ", aim};
    group = label;
  end
  what = $sformatf(
      "%s, lane %0d, skew %0d, rotation %0d, burst of %0d from %s, slip %s, sent at link cycle %0d",
      config_text, lane, u_link.skew[AB][lane], u_link.rotation[AB][lane], length, aim,
      burst_slip_name(slip_applied), link_cycles(0, hit_time));
  $display("  trial %0d: %s: %0d link cycles to the first %s beat%s%s, RETRY %0d, CRC16_ERR %0d%s",
           burst_trials, what, cycles, pick(replayed, "resent", "later"),
           pick(found, $sformatf(", B's NACK sent at %0d", link_cycles(damage_time, nack_time)),
                ""), pick(replayed, $sformatf(", replay SOF sent at %0d", link_cycles(
                          damage_time, record.sof_time)), ""), retries, crc16_errors,
           pick(cycles > BURST_RECOVERY_LIMIT, "  MISS", ""));
  burst_note($sformatf("%s, burst of %0d, slip %s", group, length, burst_slip_name(slip_applied)),
             cycles, what);
  if (cycles > BURST_RECOVERY_LIMIT) begin
    burst_misses++;
    burst_problems.push_back($sformatf("%s: %0d link cycles, limit %0d", what, cycles,
                                       BURST_RECOVERY_LIMIT));
  end

  // Without a slip B's descrambler stays in step, so no frame fails its CRC-16 alone
  if (slip_applied == BURST_SLIP_NONE && crc16_errors != 0)
    burst_problems.push_back($sformatf("%s: CRC16_ERR at B moved by %0d without a slip", what,
                                       crc16_errors));

  // B reads no word of a lane outside the map, so a burst there loses no frame
  if (!in_map && (replayed || retries != 0))
    burst_problems.push_back($sformatf(
                             "%s: A sent frames again (RETRY %0d) after a burst on a lane outside the map",
                             what, retries));
endtask

// Check the counters of a phase and clear them. The CRC-16 count is free after slips, because
// then B's descrambler may be out of step until the next ALIGN pair.
task automatic burst_phase_check(input string what, input int trials, input int replays,
                                 input bit slips);
  expected_t expected_a;
  expected_t expected_b;
  counters_t counters;
  run_link(1500);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = replays;
  expected_a.retry_max = 2 * trials;
  expected_b.check_crc16 = !slips;
  $display("phase check: %s, %0d trials, %0d with a replay", what, trials, replays);
  check_counters(END_A, expected_a, counters);
  check_counters(END_B, expected_b, counters);
  foreach (env.mismatches[i]) burst_problems.push_back({what, ": ", env.mismatches[i]});
  env.mismatches.delete();
  clear_all_counters();
  burst_crc16_seen = 0;
  burst_retry_seen = 0;
endtask

// Aim bursts of 2 to 4 words at every frame word, SOF to END, on the lanes that carry it
task automatic burst_frame_phase(input string config_text, input logic [7:0] lanes_up,
                                 input int frame_words, input int active, inout int next_lane);
  int trials;
  int replays;
  int frame_rows;
  bit hit;
  frame_rows = (frame_words + 2 + active - 1) / active;
  $display("phase: bursts of 2 to 4 words from every frame word, %s", config_text);
  trials  = burst_trials;
  replays = burst_replays;
  for (int length = 2; length <= 4; length++) begin
    for (int position = 0; position <= frame_words + 1; position++) begin
      hit = 1'b0;

      // A frame word sits on one lane, so try the lanes in turn
      for (int attempt = 0; attempt < 2 * LANES && !hit; attempt++) begin
        int lane;
        lane = next_lane;
        next_lane = (next_lane + 1) % LANES;
        if (!lanes_up[lane]) continue;
        burst_trial(config_text, lane, 1'b1, length, position, 0, BURST_SLIP_NONE,
                    4 * (frame_rows + 4), hit);
        if (!hit) burst_withdrawn++;
      end
      if (!hit)
        burst_problems.push_back($sformatf("%s: no lane carried frame word %0d for a burst of %0d",
                                           config_text, position, length));
    end
  end
  burst_phase_check({"frame words, ", config_text}, burst_trials - trials,
                    burst_replays - replays, 1'b0);
endtask

// Aim bursts of 2 to 4 words at ALIGN pairs, from length - 1 words before the pair's first word
// to two words after it, on the given lanes in turn
task automatic burst_align_phase(input string config_text, input logic [7:0] lanes,
                                 input bit in_map, input int slips_from, input int slips_to,
                                 inout int next_lane);
  int trials;
  int replays;
  bit hit;
  trials  = burst_trials;
  replays = burst_replays;
  for (int slip = slips_from; slip <= slips_to; slip++) begin
    $display("phase: bursts of 2 to 4 words around ALIGN pairs, slip %s, %s",
             burst_slip_name(slip), config_text);
    for (int length = 2; length <= 4; length++) begin
      for (int offset = 1 - length; offset <= 2; offset++) begin
        int lane;
        do begin
          lane = next_lane;
          next_lane = (next_lane + 1) % LANES;
        end while (!lanes[lane]);
        burst_trial(config_text, lane, in_map, length, -1, offset, slip, 4 * ALIGN_INTERVAL, hit);
        if (!hit)
          burst_problems.push_back($sformatf("%s lane %0d: no ALIGN pair within %0d link cycles",
                                             config_text, lane, 4 * ALIGN_INTERVAL));
      end
    end
  end
  burst_phase_check($sformatf("ALIGN pairs, slip %s to %s, %s", burst_slip_name(slips_from),
                              burst_slip_name(slips_to), config_text), burst_trials - trials,
                    burst_replays - replays, slips_to != BURST_SLIP_NONE);
endtask

// Forget the groups, figures and problems of earlier trials
function automatic void burst_clear();
  burst_groups.delete();
  burst_worst.delete();
  burst_count.delete();
  burst_worst_case.delete();
  burst_trials = 0;
  burst_replays = 0;
  burst_withdrawn = 0;
  burst_misses = 0;
  burst_problems.delete();
endfunction

// Recovery from bursts at one active lane (+ACTIVE=1, the other lanes hot spares) or at full
// width. +AIMS=FRAME or ALIGN runs one half of the sweep, and +ROTATION fixes the byte rotation
// of B's receive ports, which decides which words of a pair a burst can leave whole.
task automatic test_recovery_bursts();
  int active;
  int rotation;
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int frame_words;
  int next_lane;
  logic [7:0] all;
  logic [7:0] active_map;
  string aims;
  string config_text;
  realtime start;
  if (!$value$plusargs("ACTIVE=%d", active)) active = LANES;
  if (!$value$plusargs("AIMS=%s", aims)) aims = "ALL";
  all = 8'((1 << LANES) - 1);
  active_map = 8'((1 << active) - 1);
  frame_words = 32 * active < FRAME_WORDS ? 32 * active - (32 * active) % LANES : FRAME_WORDS;
  config_text = $sformatf("LANES %0d with %0d active", LANES, active);
  test_rng = new(env.cfg.seed, 32'h40D);

  // One-frame packets at the frame limit of the active lanes, so a frame's first beat is its
  // packet's
  env.cfg.length_min = 4 * frame_words;
  env.cfg.length_max = 4 * frame_words;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  burst_clear();
  burst_crc16_seen = 0;
  burst_retry_seen = 0;
  if ($value$plusargs("ROTATION=%d", rotation))
    for (int l = 0; l < LANES; l++) u_link.set_rotation(AB, l, rotation);
  if (LANES > 1) mlane_bring_up();
  else bring_up();
  raise_error_threshold();
  if (active < LANES) begin
    mlane_default_table(roles, directions);
    for (int l = active; l < LANES; l++) roles[l] = MLANE_ROLE_HOT;
    mlane_write_table(END_A, roles, directions);
    mlane_commit_expect($sformatf("lanes %0d to %0d made hot spares", active, LANES - 1), END_A,
                        MLANE_COMMIT_DONE);
    mlane_expect_maps("one active lane", active_map, active_map, MLANE_SETTLE_WAIT);
  end
  clear_all_counters();
  if (LANES > 1) mlane_print_skew();
  $display("frame limit %0d words, packets of %0d bytes", frame_words, 4 * frame_words);
  start = now();
  env.cfg.packets[END_A][0] = -1;
  run_link(3000);

  next_lane = 0;
  if (aims != "ALIGN") burst_frame_phase(config_text, active_map, frame_words, active, next_lane);
  if (aims != "FRAME") begin
    next_lane = 0;
    burst_align_phase(config_text, active_map, 1'b1, BURST_SLIP_NONE, BURST_SLIP_NONE,
                      next_lane);
    burst_align_phase(config_text, active_map, 1'b1, BURST_SLIP_DROP, BURST_SLIP_REPEAT,
                      next_lane);

    // Bursts on the ALIGN pairs of hot spares must not hold up the active lanes either
    if (active < LANES) begin
      next_lane = active;
      burst_align_phase({config_text, ", hot spares"}, all & ~active_map, 1'b0, BURST_SLIP_NONE,
                        BURST_SLIP_REPEAT, next_lane);
    end
  end

  // Report the worst of each group, then every miss
  $display("burst recovery, %s: %0d trials, %0d with a replay, limit %0d link cycles",
           config_text, burst_trials, burst_replays, BURST_RECOVERY_LIMIT);
  foreach (burst_groups[i])
    $display("  %-48s %3d trials, worst %0d (%s)", burst_groups[i], burst_count[burst_groups[i]],
             burst_worst[burst_groups[i]], burst_worst_case[burst_groups[i]]);
  if (burst_withdrawn > 0)
    $display("  %0d aims found no frame word of their position on their lane and were withdrawn",
             burst_withdrawn);
  $display("recovery from bursts: %0d trials, worst %0d link cycles, %0d above %0d", burst_trials,
           burst_worst_all(), burst_misses, BURST_RECOVERY_LIMIT);
  if (burst_trials == 0) burst_problems.push_back("no burst trial was measured");
  finish_traffic("burst recovery", start);
  foreach (burst_problems[i]) $display("  MISMATCH burst recovery: %s", burst_problems[i]);
  if (burst_problems.size() > 0)
    fail($sformatf(
         "burst recovery, %s: %0d of %0d trials above %0d link cycles, worst %0d, %0d other problems",
         config_text, burst_misses, burst_trials, BURST_RECOVERY_LIMIT, burst_worst_all(),
         burst_problems.size() - burst_misses));
endtask

function automatic longint burst_worst_all();
  longint worst;
  worst = -1;
  foreach (burst_groups[i]) if (burst_worst[burst_groups[i]] > worst)
    worst = burst_worst[burst_groups[i]];
  return worst;
endfunction

// Bursts over the pair of a lane-set switch, sent at once, and over the first regular pair
// after a switch asked for as a regular pair ends, which waits for one row that is no ALIGN row

localparam int SWITCH_BURST_LENGTH = 2;
localparam int SWITCH_RUN_TRIES = 24;
localparam int SWITCH_RUN_NUDGES = 5;
int switch_run_nudges[SWITCH_RUN_NUDGES] = '{0, 1, 2, 3, -1};

// Commit delays seen from the commit write at A to A's switching pair
int switch_delays[$];

// Most frequent delay seen, as the delay takes a few distinct values from trial to trial
function automatic int switch_common_delay();
  int count[int];
  int best;
  if (switch_delays.size() == 0) return 0;
  best = switch_delays[0];
  foreach (switch_delays[i]) begin
    if (!count.exists(switch_delays[i])) count[switch_delays[i]] = 0;
    count[switch_delays[i]]++;
    if (count[switch_delays[i]] > count[best]) best = switch_delays[i];
  end
  return best;
endfunction

// Table with the highest lane a hot spare, or every lane active
task automatic switch_table(input bit spare, output int roles[TB_MAX_LANES],
                            output int directions[TB_MAX_LANES], output logic [7:0] map);
  mlane_default_table(roles, directions);
  if (spare) roles[LANES-1] = MLANE_ROLE_HOT;
  map = mlane_mask(roles, MLANE_ROLE_ACTIVE);
endtask

// Commit a table at one end from a process of its own
bit switch_commit_done;
int switch_commit_outcome;

task automatic switch_commit_start(input int end_id = END_A);
  switch_commit_done = 1'b0;
  fork
    begin
      longint unused;
      mlane_commit(end_id, switch_commit_outcome, unused);
      switch_commit_done = 1'b1;
    end
  join_none
endtask

task automatic switch_commit_end(input string what, input logic [7:0] map,
                                 input int end_id = END_A);
  while (!switch_commit_done) run_link(8);
  if (switch_commit_outcome != MLANE_COMMIT_DONE)
    fail($sformatf("%s: commit at %s %s", what, end_name(end_id),
                   mlane_outcome_text(switch_commit_outcome)));
  mlane_expect_maps(what, map, map, MLANE_SETTLE_WAIT);
  run_link(300);
endtask

// Watch from now for A's next switching pair, and note its cycle and the regular pair's
bit switch_seen;
bit switch_flagged;
longint switch_at;
longint switch_regular_at;

task automatic switch_watch_start();
  switch_seen = 1'b0;
  fork
    begin
      int pairs;
      pairs = mlane_pairs[END_A];
      while (!(mlane_pairs[END_A] != pairs && mlane_pair_new_tag[END_A])) begin
        pairs = mlane_pairs[END_A];
        run_link(1);
      end
      switch_at = link_cycles(0, mlane_pair_time[END_A]);
      switch_regular_at = link_cycles(0, mlane_pair_before[END_A]);
      switch_flagged = mlane_pair_switching[END_A];
      switch_seen = 1'b1;
    end
  join_none
endtask

task automatic switch_watch_end(input string what, input longint since);
  while (!switch_seen) begin
    if (mlane_cycle() > since + MLANE_COMMIT_WAIT)
      fail($sformatf("%s: no switching ALIGN pair from A", what));
    run_link(1);
  end
endtask

// Bursts over A's switching pair, each of 2 to 4 words and covering both of its words
localparam int SWITCH_AIMS = 6;
int switch_lengths[SWITCH_AIMS] = '{2, 3, 3, 4, 4, 4};
int switch_offsets[SWITCH_AIMS] = '{0, -1, 0, -2, -1, 0};

// B commits a table that makes the highest lane a hot spare, or active again, and A accepts and
// sends its switching pair at once. A burst over both words of that pair on a lane that stays
// active is timed to the first resent beat at B.
task automatic switch_pair_trial(input string config_text, input int trial, input int interval);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int lane;
  int aim;
  longint trigger_at;
  logic [7:0] map;
  bit hit;
  string what;
  switch_table(trial % 2 == 0, roles, directions, map);
  lane = trial % (LANES - 1);
  aim = (trial / (LANES - 1)) % SWITCH_AIMS;
  what = $sformatf("switching pair %0d to map %b, burst of %0d from word %0d", trial, map,
                   switch_lengths[aim], switch_offsets[aim]);
  mlane_write_table(END_B, roles, directions);

  // The switching pair is found on the wire by its flag, or by its place out of the pitch
  switch_watch_start();
  trigger_at = mlane_cycle() + 16;
  fork
    begin
      mlane_wait_cycle(trigger_at);
      switch_commit_start(END_B);
    end
  join_none
  burst_trial(config_text, lane, 1'b1, switch_lengths[aim], -1, switch_offsets[aim],
              BURST_SLIP_NONE, MLANE_COMMIT_WAIT, hit, 32'h0080_0000, '0, "switching pair",
              interval);
  switch_watch_end(what, trigger_at);

  // Withdraw the trial when the switch fell on a regular pair, which then carried the new map
  if (!hit && !switch_flagged) begin
    $display("  %s: the new map came with the regular pair at link cycle %0d, so no switching pair was sent, trial withdrawn",
             what, switch_at);
    burst_withdrawn++;
    switch_commit_end(what, map, END_B);
    return;
  end
  if (!hit) fail($sformatf("%s: the burst found no switching pair on lane %0d", what, lane));
  if (link_cycles(0, u_link.hit_time[AB][lane]) - switch_offsets[aim] != switch_at)
    burst_problems.push_back($sformatf(
                             "%s: the burst was aimed at a pair sent at link cycle %0d, A's switching pair at %0d",
                             what, link_cycles(0, u_link.hit_time[AB][lane]) - switch_offsets[aim],
                             switch_at));
  $display("  %s: switching pair at link cycle %0d, %0d rows after the regular pair, %0d after the commit",
           what, switch_at, switch_at - switch_regular_at - 2, switch_at - trigger_at);
  switch_commit_end(what, map, END_B);
endtask

// A switch aimed to directly follow a regular pair, and a burst over both ALIGN words of the
// first regular pair after it. Gives whether the switch came one row after the regular pair.
task automatic switch_run_trial(input string config_text, input int trial, input int interval,
                                output bit reached);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int lane;
  int delay;
  longint next_regular;
  longint trigger_at;
  logic [7:0] map;
  bit hit;
  string what;
  switch_table(trial % 2 == 0, roles, directions, map);
  lane = trial % (LANES - 1);
  what = $sformatf("switch after a pair, try %0d to map %b", trial, map);
  mlane_write_table(END_A, roles, directions);

  // Trigger the commit so that the switching pair lands right after a regular pair. The delay
  // from commit to switching pair spreads over several rows, so later tries aim up to three rows
  // earlier or one row later than the delay seen most often.
  delay = switch_common_delay() + switch_run_nudges[trial % SWITCH_RUN_NUDGES];
  next_regular = link_cycles(0, mlane_regular_time[END_A]);
  do next_regular += interval + 2; while (next_regular + 2 - delay < mlane_cycle() + 8);
  trigger_at = next_regular + 2 - delay;
  mlane_wait_cycle(trigger_at);
  switch_watch_start();
  switch_commit_start();
  switch_watch_end(what, trigger_at);
  switch_delays.push_back(int'(switch_at - trigger_at));
  if (switch_at - switch_regular_at == 2)
    burst_problems.push_back($sformatf("%s: switching pair right after the regular pair", what));
  reached = switch_at - switch_regular_at == 3;
  $display("  %s: switching pair %0d rows after the regular pair (aimed at 0), %0d after the commit",
           what, switch_at - switch_regular_at - 2, switch_at - trigger_at);

  // The next first ALIGN word on the lane is that of the pair after the run
  if (reached) begin
    burst_trial(config_text, lane, 1'b1, SWITCH_BURST_LENGTH, -1, 0, BURST_SLIP_NONE,
                interval + 200, hit, 32'h0080_0000, '0, "pair after a switch");
    if (!hit) fail($sformatf("%s: the burst found no pair after the run on lane %0d", what, lane));
  end
  switch_commit_end(what, map);
endtask

// LANES 3 or more at +ALIGN_INTERVAL (255 unless given): bursts over A's switching pairs
// (+SWITCHES of them, by default every burst aim on every lane that stays active), then
// bursts of two words over the regular pair after a switch asked for as a regular pair ends
// (+RUNS of them). The skews from A to B come from +SKEWS_AB, and B's receive ports take no
// byte rotation, so that a burst damages every byte of exactly the words it covers.
task automatic test_recovery_switch_pair();
  int interval;
  int switches;
  int runs;
  int reached_runs;
  int tries;
  bit reached;
  string config_text;
  realtime start;
  if (LANES < 3) fail("recovery_switch_pair runs at LANES=3 or more");
  if (!$value$plusargs("ALIGN_INTERVAL=%d", interval)) interval = 255;
  if (!$value$plusargs("SWITCHES=%d", switches)) switches = SWITCH_AIMS * (LANES - 1);
  if (!$value$plusargs("RUNS=%d", runs)) runs = 2;
  config_text = $sformatf("LANES %0d, ALIGN_INTERVAL %0d", LANES, interval);
  for (int l = 0; l < LANES; l++) u_link.set_rotation(AB, l, 0);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  burst_clear();
  switch_delays.delete();
  mlane_bring_up();
  raise_error_threshold();
  mlane_open_vc0();
  if (interval != ALIGN_INTERVAL) mlane_set_interval(interval);
  mlane_print_skew();
  clear_all_counters();
  burst_crc16_seen = 0;
  burst_retry_seen = 0;
  start = now();
  env.cfg.packets[END_A][0] = -1;
  run_link(3000);
  for (int l = 0; l < LANES; l++) u_link.set_align_interval(AB, l, interval);
  run_link(2 * interval + 100);

  $display("phase: B commits, bursts over A's switching pairs on lanes that stay active, %s",
           config_text);
  for (int trial = 0; trial < switches; trial++) switch_pair_trial(config_text, trial, interval);

  $display("phase: bursts of %0d words over the regular pair after a switch that follows one, %s",
           SWITCH_BURST_LENGTH, config_text);
  reached_runs = 0;
  tries = 0;
  while (reached_runs < runs && tries < SWITCH_RUN_TRIES) begin
    switch_run_trial(config_text, switches + tries, interval, reached);
    tries++;
    if (reached) reached_runs++;
  end
  if (reached_runs < runs)
    burst_problems.push_back($sformatf("a switch one row after a regular pair reached %0d times in %0d tries, %0d asked",
                                       reached_runs, tries, runs));

  $display("bursts over switching pairs, %s: %0d trials, %0d with a replay, limit %0d link cycles",
           config_text, burst_trials, burst_replays, BURST_RECOVERY_LIMIT);
  if (burst_withdrawn > 0)
    $display("  %0d switches came with a regular pair and were withdrawn", burst_withdrawn);
  foreach (burst_groups[i])
    $display("  %-48s %3d trials, worst %0d (%s)", burst_groups[i], burst_count[burst_groups[i]],
             burst_worst[burst_groups[i]], burst_worst_case[burst_groups[i]]);
  if (burst_trials == 0) burst_problems.push_back("no burst trial was measured");
  finish_traffic("bursts over switching pairs", start);
  foreach (burst_problems[i]) $display("  MISMATCH switching pairs: %s", burst_problems[i]);
  if (burst_problems.size() > 0)
    fail($sformatf("switching pairs, %s: %0d of %0d trials above %0d link cycles, worst %0d, %0d other problems",
                   config_text, burst_misses, burst_trials, BURST_RECOVERY_LIMIT,
                   burst_worst_all(), burst_problems.size() - burst_misses));
endtask

// Bursts that end just before A's switching pair, or one or two words earlier, with the PHY
// dropping the pair's first word

localparam int SLIP_GAPS = 3;
localparam int SLIP_TRACE_BEFORE = 16;
localparam int SLIP_TRACE_AFTER = 16;
int slip_regular_reached;

// Words at B's PHY port on the lane of a trial, up to a few after the first damaged word
bit slip_trace_on = 1'b0;
int slip_trace_lane;
int slip_trace_left;
logic [31:0] slip_trace_data[$];
logic [3:0] slip_trace_k[$];
logic [3:0] slip_trace_cv[$];
realtime slip_trace_time[$];

always @(posedge link_clk) begin
  if (slip_trace_on && slip_trace_left > 0) begin
    slip_trace_data.push_back(phy_rx_data[END_B][slip_trace_lane]);
    slip_trace_k.push_back(phy_rx_k[END_B][slip_trace_lane]);
    slip_trace_cv.push_back(phy_rx_cv[END_B][slip_trace_lane]);
    slip_trace_time.push_back($realtime);
    if (slip_trace_time.size() > SLIP_TRACE_BEFORE + SLIP_TRACE_AFTER) begin
      void'(slip_trace_data.pop_front());
      void'(slip_trace_k.pop_front());
      void'(slip_trace_cv.pop_front());
      void'(slip_trace_time.pop_front());
    end
    if (u_link.damage_seen[AB][slip_trace_lane]) slip_trace_left--;
  end
end

// Recovery numbers of B's NACK words, each with the time it was first sent
bit slip_nack_on = 1'b0;
int slip_nack_recovery[$];
realtime slip_nack_time[$];

always @(posedge link_clk) begin
  if (slip_nack_on) begin
    for (int l = 0; l < LANES; l++) begin
      if (phy_tx_quiet[END_B][l] || phy_pd[END_B][l] || phy_tx_k[END_B][l] != 4'b0001 ||
          phy_tx_data[END_B][l][7:0] != CODE_NACK)
        continue;
      if (slip_nack_recovery.size() == 0 ||
          slip_nack_recovery[$] != int'(phy_tx_data[END_B][l][19:16])) begin
        slip_nack_recovery.push_back(int'(phy_tx_data[END_B][l][19:16]));
        slip_nack_time.push_back($realtime);
      end
    end
  end
end

// Times after the damage at which B first sent each NACK and A sent frame E again
function automatic string slip_recovery_text(input realtime damage_time, input realtime hit_time);
  frame_record_t record;
  string text;
  text = "B's NACKs at";
  foreach (slip_nack_time[i])
    if (slip_nack_time[i] >= damage_time)
      text = {text, $sformatf(" %0d (recovery %0d)", link_cycles(damage_time, slip_nack_time[i]),
                              slip_nack_recovery[i])};
  if (!burst_first_frame(hit_time, 1'b1, record)) return text;
  text = {text, $sformatf(", frame %0d sent again at", record.seq)};
  foreach (env.link.frames[END_A][i])
    if (env.link.frames[END_A][i].replay && env.link.frames[END_A][i].seq == record.seq &&
        env.link.frames[END_A][i].sof_time > hit_time)
      text = {text, $sformatf(" %0d", link_cycles(damage_time, env.link.frames[END_A][i].sof_time))};
  return text;
endfunction

// One letter per word at the port: x damaged, a and b the first and second word of a regular
// ALIGN pair, s and t those of a switching pair, d data, c any other control word
function automatic string slip_trace_letter(input int i);
  if (slip_trace_cv[i] != '0) return "x";
  if (slip_trace_k[i] == 4'b0001 && slip_trace_data[i][7:0] == CODE_ALIGN) begin
    if (slip_trace_data[i][22]) return slip_trace_data[i][23] ? "t" : "s";
    return slip_trace_data[i][23] ? "b" : "a";
  end
  return slip_trace_k[i] == '0 ? "d" : "c";
endfunction

// Check that the port showed the burst, the undamaged words after it and then the switching
// pair's second word alone, and give the words from the one before the burst on
function automatic string slip_trace_check(input string what, input realtime damage_time,
                                           input int length, input int gap);
  string text;
  string letter;
  int first;
  bit good;
  first = -1;
  foreach (slip_trace_time[i]) if (slip_trace_time[i] == damage_time) first = i;
  if (first < 1 || first + length + gap + 2 > slip_trace_time.size()) begin
    burst_problems.push_back($sformatf("%s: the trace of B's port does not hold the burst", what));
    return "";
  end
  text = "";
  for (int i = first - 1; i <= first + length + gap + 1; i++) text = {text, slip_trace_letter(i)};

  // Expect the damaged words, then undamaged words, then the second switching word
  good = 1'b1;
  for (int i = 0; i <= length + gap; i++) begin
    letter = slip_trace_letter(first + i);
    if (i < length && letter != "x") good = 1'b0;
    if (i >= length && i < length + gap && (letter == "x" || letter == "s" || letter == "t"))
      good = 1'b0;
    if (i == length + gap && letter != "t") good = 1'b0;
  end
  if (!good)
    burst_problems.push_back($sformatf(
                             "%s: B's port showed %s, expected %0d damaged words, %0d undamaged ones and the second switching ALIGN word",
                             what, text, length, gap));
  return text;
endfunction

// B commits a table that makes the highest lane a hot spare, or active again, and A sends its
// switching pair at once. On a lane that stays active, a burst of 2 to 4 words ends 0 to 2 words
// before that pair, and the PHY drops the pair's first word as clock correction.
task automatic switch_slip_trial(input string config_text, input int trial, input int interval);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int lane;
  int length;
  int gap;
  longint trigger_at;
  longint burst_start;
  logic [7:0] map;
  bit hit;
  string label;
  string what;
  string port;
  switch_table(trial % 2 == 0, roles, directions, map);
  lane = trial % (LANES - 1);
  length = 2 + (trial / (LANES - 1)) % 3;
  gap = (trial / (3 * (LANES - 1))) % SLIP_GAPS;
  label = $sformatf("burst ending %0d %s before a switching pair", gap,
                    pick(gap == 1, "word", "words"));
  what = $sformatf("switching pair %0d to map %b, burst of %0d ending %0d %s before it", trial,
                   map, length, gap, pick(gap == 1, "word", "words"));
  mlane_write_table(END_B, roles, directions);

  // Commit at B, and aim at A's switching pair with the drop of its first word
  switch_watch_start();
  trigger_at = mlane_cycle() + 16;
  fork
    begin
      mlane_wait_cycle(trigger_at);
      switch_commit_start(END_B);
    end
  join_none
  slip_trace_data.delete();
  slip_trace_k.delete();
  slip_trace_cv.delete();
  slip_trace_time.delete();
  slip_trace_lane = lane;
  slip_trace_left = SLIP_TRACE_AFTER;
  slip_trace_on = 1'b1;
  slip_nack_recovery.delete();
  slip_nack_time.delete();
  slip_nack_on = 1'b1;
  burst_trial(config_text, lane, 1'b1, length, -1, -length - gap, BURST_SLIP_DROP,
              MLANE_COMMIT_WAIT, hit, 32'h0080_0000, '0, label, interval);
  slip_trace_on = 1'b0;
  slip_nack_on  = 1'b0;
  switch_watch_end(what, trigger_at);

  // Withdraw the trial when the switch fell on a regular pair, which then carried the new map
  if (!hit && !switch_flagged) begin
    $display("  %s: the new map came with the regular pair at link cycle %0d, so no switching pair was sent, trial withdrawn",
             what, switch_at);
    burst_withdrawn++;
    switch_commit_end(what, map, END_B);
    return;
  end
  if (!hit) fail($sformatf("%s: the burst found no switching pair on lane %0d", what, lane));

  // Check the aim, the drop and how far the burst reached back
  burst_start = link_cycles(0, u_link.hit_time[AB][lane]);
  if (burst_start + length + gap != switch_at)
    burst_problems.push_back($sformatf(
                             "%s: the burst was aimed at a pair sent at link cycle %0d, A's switching pair at %0d",
                             what, burst_start + length + gap, switch_at));
  if (!u_link.slip_done[AB][lane])
    burst_problems.push_back($sformatf("%s: the PHY did not drop the pair's first word", what));
  if (burst_start <= switch_regular_at + 1) slip_regular_reached++;
  port = slip_trace_check(what, u_link.damage_time[AB][lane], length, gap);
  $display("  %s: switching pair at link cycle %0d, %0d rows after the regular pair and %0d before the next, %0d after the commit, B's port %s%s",
           what, switch_at, switch_at - switch_regular_at - 2,
           switch_regular_at + interval - switch_at, switch_at - trigger_at, port,
           pick(burst_start <= switch_regular_at + 1, ", the burst also took the regular pair",
                ""));
  $display("  %s: %s", what, slip_recovery_text(u_link.damage_time[AB][lane],
                                                 u_link.hit_time[AB][lane]));
  switch_commit_end(what, map, END_B);
endtask

// LANES 3 or more at +ALIGN_INTERVAL (the default unless given): +SWITCHES switches by B, by
// default every burst length and end on every lane that stays active. The skews from A to B
// come from +SKEWS_AB, and B's receive ports take no byte rotation, so that a burst damages
// every byte of exactly the words it covers.
task automatic test_recovery_switch_slip();
  int interval;
  int switches;
  string config_text;
  realtime start;
  if (LANES < 3) fail("recovery_switch_slip runs at LANES=3 or more");
  if (!$value$plusargs("ALIGN_INTERVAL=%d", interval)) interval = ALIGN_INTERVAL;
  if (!$value$plusargs("SWITCHES=%d", switches)) switches = 3 * SLIP_GAPS * (LANES - 1);
  config_text = $sformatf("LANES %0d, ALIGN_INTERVAL %0d", LANES, interval);
  for (int l = 0; l < LANES; l++) u_link.set_rotation(AB, l, 0);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  burst_clear();
  slip_regular_reached = 0;
  mlane_bring_up();
  raise_error_threshold();
  mlane_open_vc0();
  if (interval != ALIGN_INTERVAL) mlane_set_interval(interval);
  mlane_print_skew();
  clear_all_counters();
  burst_crc16_seen = 0;
  burst_retry_seen = 0;
  start = now();
  env.cfg.packets[END_A][0] = -1;
  run_link(3000);
  for (int l = 0; l < LANES; l++) u_link.set_align_interval(AB, l, interval);
  run_link(2 * interval + 100);

  $display("phase: B commits, bursts ending before A's switching pairs with its first word dropped, %s",
           config_text);
  for (int trial = 0; trial < switches; trial++) switch_slip_trial(config_text, trial, interval);

  $display("bursts before switching pairs with a drop, %s: %0d trials, %0d with a replay, limit %0d link cycles",
           config_text, burst_trials, burst_replays, BURST_RECOVERY_LIMIT);
  if (burst_withdrawn > 0)
    $display("  %0d switches came with a regular pair and were withdrawn", burst_withdrawn);
  if (slip_regular_reached > 0)
    $display("  %0d bursts also took a word of the regular pair before the switching pair",
             slip_regular_reached);
  foreach (burst_groups[i])
    $display("  %-64s %3d trials, worst %0d (%s)", burst_groups[i], burst_count[burst_groups[i]],
             burst_worst[burst_groups[i]], burst_worst_case[burst_groups[i]]);
  $display("recovery from bursts before a switching pair: %0d trials, worst %0d link cycles, %0d above %0d",
           burst_trials, burst_worst_all(), burst_misses, BURST_RECOVERY_LIMIT);
  if (burst_trials == 0) burst_problems.push_back("no burst trial was measured");
  finish_traffic("bursts before switching pairs", start);
  foreach (burst_problems[i]) $display("  MISMATCH switching pair drops: %s", burst_problems[i]);
  if (burst_problems.size() > 0)
    fail($sformatf("switching pair drops, %s: %0d of %0d trials above %0d link cycles, worst %0d, %0d other problems",
                   config_text, burst_misses, burst_trials, BURST_RECOVERY_LIMIT,
                   burst_worst_all(), burst_problems.size() - burst_misses));
endtask
