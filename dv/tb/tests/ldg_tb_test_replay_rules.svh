// Replay rules: a hidden SOF of frame E in recovery, and RETRY for replays that wait or send nothing

localparam int HIDDEN_RECOVERY_LIMIT = 234;
localparam int HIDDEN_RECOVERY_TIMEOUT = 256;
localparam int HIDDEN_FIRST = 0;
localparam int HIDDEN_WHOLE = 1;
localparam int HIDDEN_AS_DATA = 2;

function automatic string hidden_mode_name(input int mode);
  case (mode)
    HIDDEN_FIRST: return "payload word 1 damaged";
    HIDDEN_WHOLE: return "every word damaged";
    default: return "SOF sent as a data word";
  endcase
endfunction

// NACK rows of B, logged while a trial runs
bit hidden_nack_log_on = 1'b0;
realtime hidden_nack_time[$];
int hidden_nack_recovery[$];

always @(posedge link_clk) begin
  logic [31:0] word;
  if (hidden_nack_log_on) begin
    for (int l = 0; l < LANES; l++) begin
      word = phy_tx_data[END_B][l];
      if (phy_tx_quiet[END_B][l] === 1'b0 && phy_pd[END_B][l] === 1'b0 &&
          phy_tx_k[END_B][l] == 4'b0001 && word[7:0] == CODE_NACK && crc8(word) == word[31:24]) begin
        hidden_nack_time.push_back($realtime);
        hidden_nack_recovery.push_back(int'(word[19:16]));
        break;
      end
    end
  end
end

// Watch the words A sends and fault those of the next transmission of one sequence number, each
// armed at the negative edge before the edge that sends it. Gives the SOF's lane and the lane of
// payload word 1, or -1 when the frame did not pass within the wait.
task automatic hidden_fault_frame(input int seq, input int mode, input int max_wait,
                                  output int sof_lane, output int first_lane);
  logic [31:0] data;
  logic [3:0] k;
  realtime start;
  bit open;
  bit done;
  int position;
  start = now();
  open = 1'b0;
  done = 1'b0;
  position = 0;
  sof_lane = -1;
  first_lane = -1;
  while (!done && link_cycles(start, now()) < max_wait) begin
    @(negedge link_clk);
    for (int l = 0; l < LANES && !done; l++) begin
      if (phy_tx_quiet[END_A][l] !== 1'b0 || phy_pd[END_A][l] !== 1'b0) continue;
      data = phy_tx_data[END_A][l];
      k = phy_tx_k[END_A][l];
      if (!open) begin
        if (k != 4'b0001 || data[7:0] != CODE_SOF || int'(data[21:16]) != seq) continue;
        open = 1'b1;
        sof_lane = l;
        if (mode == HIDDEN_WHOLE) u_link.burst(AB, l, 1);
        if (mode == HIDDEN_AS_DATA) u_link.replace(AB, l, '0, '0, test_rng.next(), 4'b0000);
      end else if (k == 4'b0000) begin
        position++;
        if (position == 1) first_lane = l;
        if (mode == HIDDEN_WHOLE || (mode == HIDDEN_FIRST && position == 1)) u_link.burst(AB, l, 1);
      end else if (k == 4'b0001 && data[7:0] == CODE_END) begin
        if (mode == HIDDEN_WHOLE) u_link.burst(AB, l, 1);
        done = 1'b1;
      end else if (k == 4'b0001 && data[7:0] == CODE_SOF) begin
        fail($sformatf("frame %0d of A cut by the SOF of frame %0d", seq, int'(data[21:16])));
      end
    end
  end
  if (!done) sof_lane = -1;
endtask

// One trial: A sends one packet of one payload word, its frame E is damaged inside on the first
// transmission, and its first replay is hidden. B must start the next recovery by
// RECOVERY_TIMEOUT, so the packet arrives once within RECOVERY_TIMEOUT plus the recovery limit.
task automatic hidden_trial(input int mode, output longint cycles);
  int seq;
  int number;
  int sof_lane;
  int first_lane;
  int replay_lane;
  int replays_before;
  int repeats;
  int new_recovery;
  realtime damage_time;
  realtime start;
  expected_t expected_a;
  expected_t expected_b;
  counters_t c;
  cycles = -1;
  clear_all_counters();
  seq = env.link.next_new_seq[END_A];
  number = env.sb.accepted[END_A][0];
  replays_before = env.link.replayed_frames[END_A];
  hidden_nack_time.delete();
  hidden_nack_recovery.delete();
  hidden_nack_log_on = 1'b1;
  $display("phase: frame %0d of A, first replay with %s", seq, hidden_mode_name(mode));

  // Release one packet and damage payload word 1 of its first transmission
  env.cfg.packets[END_A][0] = number + 1;
  hidden_fault_frame(seq, HIDDEN_FIRST, 3000, sof_lane, first_lane);
  if (sof_lane < 0 || first_lane < 0) begin
    fail($sformatf("frame %0d of A not sent within 3000 link cycles", seq));
    return;
  end

  // The lane's damage flag is mirrored at the next clock edges, so skip its value from an earlier fault
  run_link(2);
  start = now();
  while (!u_link.damage_seen[AB][first_lane] && link_cycles(start, now()) < 200) run_link(1);
  if (!u_link.damage_seen[AB][first_lane]) begin
    fail("damaged payload word never reached B");
    return;
  end
  damage_time = u_link.damage_time[AB][first_lane];
  $display("  payload word 1 on lane %0d damaged at B's port at link cycle %0d", first_lane,
           link_cycles(0, damage_time));

  // Hide the replay of frame E
  hidden_fault_frame(seq, mode, 2000, replay_lane, first_lane);
  if (replay_lane < 0) begin
    fail($sformatf("frame %0d of A not replayed within 2000 link cycles", seq));
    return;
  end
  $display("  replay of frame %0d sent from link cycle %0d, SOF on lane %0d", seq,
           link_cycles(0, now()), replay_lane);

  // Wait for the packet at B's port
  start = now();
  while (!env.sb.first_beat_time[END_A][0].exists(number) && link_cycles(start, now()) < 5000)
    run_link(1);
  if (!env.sb.first_beat_time[END_A][0].exists(number)) begin
    fail($sformatf("packet %0d of A not delivered within 5000 link cycles", number));
    return;
  end
  cycles = link_cycles(damage_time, env.sb.first_beat_time[END_A][0][number]);
  run_link(300);
  hidden_nack_log_on = 1'b0;

  // Print B's NACK rows: the first recovery, its repeats and the next recovery
  repeats = 0;
  new_recovery = -1;
  foreach (hidden_nack_time[i]) begin
    if (hidden_nack_recovery[i] == hidden_nack_recovery[0]) repeats++;
    else if (new_recovery < 0) new_recovery = i;
  end
  if (hidden_nack_time.size() == 0) begin
    env.mismatches.push_back($sformatf("frame %0d: B sent no NACK", seq));
  end else if (new_recovery < 0) begin
    $display("  B's NACK rows: recovery %0d at link cycle %0d, %0d rows with that number and no other",
             hidden_nack_recovery[0], link_cycles(0, hidden_nack_time[0]), repeats);
  end else begin
    $display("  B's NACK rows: recovery %0d at link cycle %0d and %0d rows with that number, recovery %0d %0d link cycles after the first",
             hidden_nack_recovery[0], link_cycles(0, hidden_nack_time[0]), repeats,
             hidden_nack_recovery[new_recovery],
             link_cycles(hidden_nack_time[0], hidden_nack_time[new_recovery]));
  end
  $display("  %0d frames replayed by A, packet %0d at B's port %0d link cycles after the damage",
           env.link.replayed_frames[END_A] - replays_before, number, cycles);

  // One replay for each recovery number, none at B
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = 2;
  expected_a.retry_max = 2;
  check_counters(END_A, expected_a, c);
  check_counters(END_B, expected_b, c);
  if (cycles > HIDDEN_RECOVERY_TIMEOUT + HIDDEN_RECOVERY_LIMIT)
    env.mismatches.push_back($sformatf(
                             "frame %0d, %s: packet %0d after %0d link cycles, limit %0d",
                             seq, hidden_mode_name(mode), number, cycles,
                             HIDDEN_RECOVERY_TIMEOUT + HIDDEN_RECOVERY_LIMIT));
endtask

// Frame E replayed into a receiver in recovery with its SOF hidden, by damage to every word of
// the frame or by a SOF that arrives as an undamaged data word
task automatic test_sof_hidden();
  int trials;
  longint cycles;
  longint worst[3];
  if (!$value$plusargs("TRIALS=%d", trials)) trials = 4;
  test_rng = new(env.cfg.seed, 32'h40E);
  // Four bytes fill the one payload word, whose tag then names the packet at B's port
  env.cfg.length_min = 4;
  env.cfg.length_max = 4;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  raise_error_threshold();
  set_traffic(END_A, 0);
  set_traffic(END_B, 0);
  env.cfg.packets[END_A][0] = 8;
  wait_delivered("before the trials");
  run_link(300);
  worst = '{0, 0, 0};
  for (int trial = 0; trial < 2 * trials; trial++) begin
    int mode;
    mode = trial % 2 == 0 ? HIDDEN_WHOLE : HIDDEN_AS_DATA;
    hidden_trial(mode, cycles);
    if (cycles > worst[mode]) worst[mode] = cycles;
    run_link(400);
  end
  $display("hidden SOF: worst %0d link cycles with every word damaged, %0d with the SOF as data, limit %0d (RECOVERY_TIMEOUT %0d plus %0d)",
           worst[HIDDEN_WHOLE], worst[HIDDEN_AS_DATA],
           HIDDEN_RECOVERY_TIMEOUT + HIDDEN_RECOVERY_LIMIT, HIDDEN_RECOVERY_TIMEOUT,
           HIDDEN_RECOVERY_LIMIT);
  report_mismatches("hidden SOF");
  finish_traffic("hidden SOF", now());
endtask

// Hold B's ACKs back from A by a silent byte, and keep the link model in step
int held_ack_hits[TB_MAX_LANES];
int held_acks;

task automatic held_acks_start();
  for (int l = 0; l < LANES; l++) held_ack_hits[l] = u_link.hits[BA][l];
endtask

task automatic held_acks_count();
  for (int l = 0; l < LANES; l++) begin
    if (u_link.hits[BA][l] != held_ack_hits[l]) begin
      held_acks += u_link.hits[BA][l] - held_ack_hits[l];
      held_ack_hits[l] = u_link.hits[BA][l];
      env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
    end
  end
endtask

task automatic held_acks_step();
  held_acks_count();
  for (int l = 0; l < LANES; l++)
  if (u_link.fault_idle[BA][l]) u_link.silent_byte(BA, l, 2, KIND_ACK);
endtask

task automatic held_acks_stop();
  for (int l = 0; l < LANES; l++) u_link.cancel(BA, l);
  run_link(3);
  held_acks_count();
endtask

// Put two words in place of IDLE words of B, the second at least a gap of rows after the first,
// each in a row that carries no ACK or NACK of B's own. Gives the lanes and the send times.
task automatic forge_pair(input logic [31:0] first_word, input logic [31:0] second_word,
                          input int gap, output int lanes[2], output realtime sent[2]);
  int hits_before[2];
  int rows;
  int index;
  bit taken;
  index = 0;
  rows = 0;
  lanes = '{-1, -1};
  for (int waited = 0; index < 2; waited++) begin
    if (waited > 2000) begin
      fail("no row of B with an IDLE word in 2000 link cycles");
      return;
    end
    @(negedge link_clk);
    if (index == 1) rows++;
    if (index == 1 && rows < gap) continue;
    taken = 1'b0;
    for (int l = 0; l < LANES; l++)
    if (phy_tx_k[END_B][l] == 4'b0001 && phy_tx_data[END_B][l][7:0] inside {CODE_ACK, CODE_NACK})
      taken = 1'b1;
    for (int l = 0; l < LANES && lanes[index] < 0; l++) if (!taken && window_idle(l)) lanes[index] = l;
    if (lanes[index] < 0) continue;
    hits_before[index] = u_link.hits[BA][lanes[index]];
    u_link.replace(BA, lanes[index], '0, '0, index == 0 ? first_word : second_word, 4'b0001);
    index++;
  end
  run_link(3);
  for (int i = 0; i < 2; i++) begin
    if (u_link.hits[BA][lanes[i]] != hits_before[i] + (i == 0 && lanes[0] == lanes[1] ? 2 : 1))
      fail($sformatf("no word replaced on lane %0d from B to A", lanes[i]));
  end
  sent[1] = u_link.hit_time[BA][lanes[1]];
  sent[0] = sent[1] - real'(rows) * LINK_PERIOD;
  if (lanes[0] != lanes[1] && u_link.hit_time[BA][lanes[0]] != sent[0])
    fail("forged words not sent in the rows chosen");
  env.link.replace_word(END_B, lanes[0], sent[0], first_word, 4'b0001);
  env.link.replace_word(END_B, lanes[1], sent[1], second_word, 4'b0001);
endtask

// A holds unacknowledged frames that B has all received. A NACK naming A with a new recovery
// number reaches A, and the ACK of every frame follows it after a gap of rows. The NACK is acted
// on, and RETRY at A counts the replay only if its first row goes out before the ACK moves it on.
task automatic acked_trial(input int gap, inout int recovery);
  int number;
  int oldest;
  int next_new;
  int replayed_before;
  int abandoned_before;
  int replayed;
  int lanes[2];
  realtime sent[2];
  realtime start;
  expected_t expected_a;
  expected_t expected_b;
  counters_t c;
  clear_all_counters();
  held_acks = 0;
  $display("phase: NACK naming A, then the ACK of every frame %0d rows later", gap);

  // Three packets of A arrive at B while B's ACKs are destroyed
  held_acks_start();
  number = env.sb.accepted[END_A][0];
  env.cfg.packets[END_A][0] = number + 3;
  start = now();
  while (!(env.sb.accepted[END_A][0] == number + 3 && env.sb.outstanding() == 0) &&
         link_cycles(start, now()) < 5000) begin
    held_acks_step();
    run_link(1);
  end
  for (int i = 0; i < 200; i++) begin
    held_acks_step();
    run_link(1);
  end
  held_acks_stop();
  env.link.deliver_acks(END_A, now());
  oldest = env.link.known_ack[END_A];
  next_new = env.link.next_new_seq[END_A];
  $display("  %0d ACKs of B destroyed, A holds frames %0d to %0d unacknowledged", held_acks, oldest,
           (next_new + SEQ_COUNT - 1) % SEQ_COUNT);
  if (oldest == next_new) begin
    fail("A holds no unacknowledged frame");
    return;
  end

  // Forge the NACK, then the ACK at least the gap later
  recovery = (recovery + 1) % 16;
  if (recovery == env.link.known_recovery[END_A]) recovery = (recovery + 1) % 16;
  replayed_before = env.link.replayed_frames[END_A];
  abandoned_before = env.link.abandoned[END_A];
  forge_pair(window_word(CODE_NACK, oldest, recovery), window_word(CODE_ACK, next_new, 0), gap,
             lanes, sent);
  $display("  NACK %0d with recovery number %0d on lane %0d at link cycle %0d, ACK %0d on lane %0d %0d rows later",
           oldest, recovery, lanes[0], link_cycles(0, sent[0]), next_new, lanes[1],
           link_cycles(sent[0], sent[1]));
  run_link(CHANNEL_LATENCY + 400);
  env.link.deliver_acks(END_A, now());
  replayed = env.link.replayed_frames[END_A] - replayed_before;
  $display("  %0d frames replayed by A after the NACK, %0d of them cut, A at %0d", replayed,
           env.link.abandoned[END_A] - abandoned_before, env.link.known_ack[END_A]);
  if (env.link.known_ack[END_A] != next_new)
    fail($sformatf("link model holds A %0d after the ACK of %0d", env.link.known_ack[END_A],
                   next_new));

  expected_a = clean_expectation();
  expected_b = clean_expectation();
  // Count the replay if a replayed SOF of A reached its PHY port
  expected_a.retry_min = replayed > 0 ? 1 : 0;
  expected_a.retry_max = expected_a.retry_min;
  expected_a.crc8 = held_acks;
  check_counters(END_A, expected_a, c);
  check_counters(END_B, expected_b, c);
endtask

task automatic test_replay_acked();
  int gaps[6] = '{1, 2, 3, 4, 8, 16};
  int recovery;
  realtime start;
  test_rng = new(env.cfg.seed, 32'h40F);
  env.cfg.length_min = 16;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();

  // ACK_TIMEOUT of 4,000 cycles keeps the held ACKs from causing a replay of their own
  commit_both(12'h024, {4'd0, 12'd4000, 8'd0, 8'd8});
  set_traffic(END_A, 0);
  set_traffic(END_B, 0);
  env.cfg.packets[END_A][0] = 4;
  wait_delivered("before the trials");
  run_link(300);
  start = now();
  recovery = env.link.known_recovery[END_A] + 7;
  foreach (gaps[i]) begin
    acked_trial(gaps[i], recovery);
    run_link(300);
  end
  report_mismatches("RETRY for a replay acknowledged before its first row");
  finish_traffic("acknowledged replays", start);
endtask

// Watch of A for one trial: its first replayed SOF, and its first ALIGN word with another tag
bit held_watch_on = 1'b0;
int held_tag = -1;
int held_replays_base;
bit held_replay_seen;
realtime held_replay_time;
bit held_switch_seen;
realtime held_switch_time;

always @(negedge link_clk) begin
  logic [31:0] word;
  for (int l = 0; l < LANES; l++) begin
    word = phy_tx_data[END_A][l];
    if (phy_tx_quiet[END_A][l] !== 1'b0 || phy_pd[END_A][l] !== 1'b0 ||
        phy_tx_k[END_A][l] != 4'b0001 || word[7:0] != CODE_ALIGN || crc8(word) != word[31:24])
      continue;
    if (held_watch_on && !held_switch_seen && held_tag >= 0 && int'(word[19:16]) != held_tag) begin
      held_switch_seen = 1'b1;
      held_switch_time = $realtime;
    end
    if (!held_watch_on) held_tag = int'(word[19:16]);
  end
  if (held_watch_on && env != null && !held_replay_seen &&
      env.link.replayed_frames[END_A] != held_replays_base) begin
    held_replay_seen = 1'b1;
    held_replay_time = $realtime;
  end
end

// A commits a new ALIGN interval. The first copy of its request and B's first accept are damaged
// on every lane, so the request stays pending for two repeats. A payload word of A sent just
// after the first copy makes B NACK, which reaches A while the switch is pending, so the replay
// waits until the switch is done and counts once, when it starts.
task automatic held_trial(input int interval);
  logic [7:0] all;
  logic [31:0] status;
  logic [31:0] retry_mid;
  int hits_before;
  int nacks_before;
  int request_hits;
  int accept_hits;
  realtime request_sent;
  realtime nack_sent;
  realtime read_done;
  realtime start;
  expected_t expected_a;
  expected_t expected_b;
  counters_t c;
  all = 8'((1 << LANES) - 1);
  $display("phase: A commits ALIGN_INTERVAL %0d, B NACKs while the request is pending", interval);
  clear_all_counters();
  mlane_arm_kind(AB, KIND_LSET, all, MLANE_LSET_TYPE_MASK, MLANE_LSET_REQUEST);
  mlane_arm_kind(BA, KIND_LSET, all, MLANE_LSET_TYPE_MASK, MLANE_LSET_ACCEPT);
  hits_before = u_link.hits[AB][0];
  held_replays_base = env.link.replayed_frames[END_A];
  held_replay_seen = 1'b0;
  held_switch_seen = 1'b0;
  held_watch_on = 1'b1;
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(interval), 8'h00});
  apb_write(END_A, REG_COMMIT, 1);

  // Damage the next payload word of lane 0 once the request has left
  start = now();
  while (u_link.hits[AB][0] == hits_before && link_cycles(start, now()) < 2000) run_link(1);
  if (u_link.hits[AB][0] == hits_before) begin
    fail("A sent no request within 2000 link cycles of its commit");
    return;
  end
  request_sent = u_link.hit_time[AB][0];
  nacks_before = env.link.nacks[END_B];
  wait_fault_idle(AB, 0);
  u_link.burst(AB, 0, 1, KIND_DATA);
  start = now();
  while (env.link.nacks[END_B] == nacks_before && link_cycles(start, now()) < 1000) run_link(1);
  if (env.link.nacks[END_B] == nacks_before) begin
    fail("B sent no NACK within 1000 link cycles of the damaged payload word");
    return;
  end
  nack_sent = env.link.last_nack_time[END_B];

  // Read RETRY at A once the NACK has reached it
  while (now() < nack_sent + (CHANNEL_LATENCY + MAX_SKEW + 24) * LINK_PERIOD) run_link(1);
  apb_read(END_A, REG_RETRY, retry_mid);
  read_done = now();

  // Wait for the commit and the replay
  start = now();
  do begin
    run_link(8);
    apb_read(END_A, REG_COMMIT_STATUS, status);
  end while (status[1:0] == 2'(MLANE_COMMIT_PENDING) && link_cycles(start, now()) < MLANE_COMMIT_WAIT);
  if (status[1:0] != 2'(MLANE_COMMIT_DONE))
    fail($sformatf("commit of ALIGN_INTERVAL %0d at A ended as %s", interval,
                   mlane_outcome_text(int'(status[1:0]))));
  mlane_disarm(AB, all, request_hits);
  mlane_disarm(BA, all, accept_hits);
  start = now();
  while (!held_replay_seen && link_cycles(start, now()) < 2000) run_link(1);
  run_link(1000);
  held_watch_on = 1'b0;
  $display("  request sent at link cycle %0d (damaged on %0d lanes, B's accept on %0d), B's NACK at %0d",
           link_cycles(0, request_sent), request_hits, accept_hits, link_cycles(0, nack_sent));
  $display("  RETRY at A read as %0d at link cycle %0d, A's switch at %0d, its first replayed SOF at %0d",
           retry_mid, link_cycles(0, read_done),
           held_switch_seen ? link_cycles(0, held_switch_time) : -1,
           held_replay_seen ? link_cycles(0, held_replay_time) : -1);

  // The NACK and the read must both come before the switch
  if (!held_switch_seen) fail("A sent no ALIGN word with the tag of its request");
  if (!held_replay_seen) fail("A replayed nothing after B's NACK");
  if (nack_sent + (CHANNEL_LATENCY + MAX_SKEW + 8) * LINK_PERIOD >= held_switch_time)
    fail($sformatf("B's NACK reached A after its switch at link cycle %0d",
                   link_cycles(0, held_switch_time)));
  if (read_done >= held_switch_time)
    fail($sformatf("RETRY read at A after its switch at link cycle %0d",
                   link_cycles(0, held_switch_time)));
  if (held_replay_time < held_switch_time)
    env.mismatches.push_back($sformatf(
                             "first replayed SOF of A at link cycle %0d, before its switch at %0d",
                             link_cycles(0, held_replay_time), link_cycles(0, held_switch_time)));
  expect_equal("RETRY at A while its replay waits for the switch", retry_mid, 0);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = 1;
  expected_a.retry_max = 1;
  check_counters(END_A, expected_a, c);
  check_counters(END_B, expected_b, c);
endtask

task automatic test_replay_held();
  int trials;
  int interval;
  realtime start;
  if (!$value$plusargs("TRIALS=%d", trials)) trials = 4;
  test_rng = new(env.cfg.seed, 32'h410);
  env.cfg.length_min = 64;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  raise_error_threshold();
  raise_recovery_timeout();
  set_traffic(END_A, 0);
  set_traffic(END_B, 0);
  env.cfg.packets[END_A][0] = -1;
  start = now();
  run_link(2000);
  interval = ALIGN_INTERVAL;
  for (int trial = 0; trial < trials; trial++) begin
    interval = interval == ALIGN_INTERVAL ? ALIGN_INTERVAL + 8 : ALIGN_INTERVAL;
    held_trial(interval);
    run_link(500);
  end
  report_mismatches("RETRY for a replay held behind a lane-set switch");
  finish_traffic("held replays", start);
endtask
