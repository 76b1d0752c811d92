// Takeover tests: one active lane with a hot spare, a failure during a commit, and a far-end
// link reset during a lane-set exchange

localparam int TAKEOVER2_BUDGET_LOCK_K1 = 229;
localparam int TAKEOVER2_BUDGET_STUCK_K1 = 302;
localparam int TAKEOVER2_DETECT_STUCK_K1 = FRAME_WORDS + 13;

// Aim of the takeover budget, which a failure during a commit must meet like any loss of lock
localparam int TAKEOVER2_AIM = 280;

// Link cycle at which a lane of one end last left ACTIVE, watched from the failure on
bit takeover2_drop_armed = 1'b0;
longint takeover2_drop_cycle[ENDS];

for (genvar e = 0; e < ENDS; e++) begin : gen_takeover2_drop
  always @(posedge link_clk) begin
    if (takeover2_drop_armed && takeover2_drop_cycle[e] < 0 && !gen_end[e].u_dut.lane_active[0])
      takeover2_drop_cycle[e] = mlane_cycle();
  end
end

// First NACK row sent on a hot lane, and its sequence number
bit takeover2_nack_armed = 1'b0;
longint takeover2_nack_cycle;
int takeover2_nack_seq;

always @(posedge link_clk) begin
  if (takeover2_nack_armed && takeover2_nack_cycle < 0 && LANES > 1) begin
    if (!phy_tx_quiet[END_B][LANES-1] && phy_tx_k[END_B][LANES-1] == 4'b0001 &&
        phy_tx_data[END_B][LANES-1][7:0] == CODE_NACK &&
        crc8(phy_tx_data[END_B][LANES-1]) == phy_tx_data[END_B][LANES-1][31:24]) begin
      takeover2_nack_cycle = mlane_cycle();
      takeover2_nack_seq   = int'(phy_tx_data[END_B][LANES-1][8+:6]);
    end
  end
end

// Arm the resume watch at the failure and wait for the first new beat at the receiving end
task automatic takeover2_time(input string what, input int rx, input realtime fail_time,
                              output longint takeover);
  mlane_fail_time = fail_time;
  mlane_resume_seen[rx] = 1'b0;
  mlane_resume_armed[rx] = 1'b1;
  while (!mlane_resume_seen[rx] && link_cycles(fail_time, now()) < 20000) run_link(1);
  mlane_resume_armed[rx] = 1'b0;
  mlane_track_on = 1'b0;
  if (!mlane_resume_seen[rx]) begin
    report_link_state();
    fail($sformatf("%s: no new beat at %s within 20000 link cycles", what, end_name(rx)));
  end
  takeover = link_cycles(fail_time, mlane_resume_time[rx]);
endtask

// Sequence number the receiver expects once every frame whose END reached it by `cutoff` is in
function automatic int takeover2_expected(input int tx, input realtime cutoff, input int lane);
  int expected;
  expected = -1;
  foreach (env.link.frames[tx][i]) begin
    if (env.link.frames[tx][i].bcast || env.link.frames[tx][i].end_kind < 0) continue;
    if (env.link.frames[tx][i].end_time + (mlane_arrival[tx == END_A ? AB : BA][lane] + 1) *
        LINK_PERIOD <= cutoff)
      expected = (env.link.frames[tx][i].seq + 1) % 64;
  end
  return expected;
endfunction

// Replayed frames sent after `since` whose sequence numbers the receiver already holds
function automatic int takeover2_duplicates(input int tx, input realtime since, input int expected,
                                            output int first_replay);
  int count;
  int behind;
  count = 0;
  first_replay = -1;
  foreach (env.link.frames[tx][i]) begin
    if (env.link.frames[tx][i].sof_time < since || !env.link.frames[tx][i].replay) continue;
    if (first_replay < 0) first_replay = env.link.frames[tx][i].seq;
    behind = (expected - env.link.frames[tx][i].seq + 64) % 64;
    if (behind >= 1 && behind <= 16) count++;
  end
  return count;
endfunction

// Bring the link up with lane 0 active and lane 1 as its hot spare, VC 0 backlogged both ways
task automatic takeover2_one_lane_setup();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_start_watch();
  mlane_default_table(roles, directions);
  roles[1] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane 1 made the hot spare of lane 0");
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", 8'b01, 8'b01, MLANE_SETTLE_WAIT);
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(3000);
  mlane_measure_arrival();
endtask

// Lane 0 back as the hot spare of lane 1, then lane 1 restored as the spare of lane 0
task automatic takeover2_one_lane_restore(input string what);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  mlane_expect_maps({what, ", spare took over"}, 8'b10, 8'b10, MLANE_SETTLE_WAIT);
  for (int e = 0; e < ENDS; e++) mlane_wait_active(e, 0, MLANE_REINIT_LIMIT + 1000);
  mlane_run(1000);
  mlane_default_table(roles, directions);
  roles[1] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect({what, ", lane 0 active again"}, END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", lane 0 active again"}, 8'b01, 8'b01, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  mlane_measure_arrival();
endtask

// One active lane: loss of lock and a lane stuck on the first data word of a frame, A to B
task automatic test_mlane_one_active();
  realtime start;
  realtime fail_time;
  longint takeover;
  longint sent;
  longint aim;
  int expected;
  int first_replay;
  int duplicates;
  int tries;
  bit found;
  logic [31:0] word;
  if (LANES != 2) fail("mlane_one_active runs at LANES=2");
  takeover2_one_lane_setup();
  mlane_touched[0] = 1'b1;
  start = now();

  // Loss of lock. B's NACK must reach A on the hot spare, so A replays from B's E.
  $display("phase: loss of lock on lane 0 A to B, one active lane");
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  takeover2_nack_cycle = -1;
  takeover2_nack_armed = 1'b1;
  mlane_wait_sent(END_A, 0, CODE_SOF, sent);
  mlane_wait_cycle(sent + mlane_arrival[AB][0] + FRAME_ROWS / 2);
  #1ps;
  u_link.lose_lock(AB, 0, MLANE_LOCK_CYCLES);
  run_link(1);
  fail_time = now();
  takeover2_time("loss of lock", END_B, fail_time, takeover);
  takeover2_nack_armed = 1'b0;
  expected = takeover2_expected(END_A, fail_time, 0);
  duplicates = takeover2_duplicates(END_A, fail_time, expected, first_replay);
  $display("  loss of lock: takeover %0d link cycles (budget %0d, limit %0d)", takeover,
           TAKEOVER2_BUDGET_LOCK_K1, MLANE_TAKEOVER_LIMIT);
  $display("  B expects frame %0d, B's NACK on lane 1 %s, A's replay starts at %0d, %0d duplicates",
           expected, takeover2_nack_cycle < 0 ? "not seen" : $sformatf(
           "names %0d at +%0d", takeover2_nack_seq, takeover2_nack_cycle - link_cycles(0, fail_time)),
           first_replay, duplicates);
  if (takeover > MLANE_TAKEOVER_LIMIT)
    env.mismatches.push_back($sformatf("loss of lock: takeover %0d link cycles, limit %0d",
                                       takeover, MLANE_TAKEOVER_LIMIT));
  if (takeover2_nack_cycle < 0)
    env.mismatches.push_back("loss of lock: B sent no NACK on the hot spare while its link was down");
  else if (takeover2_nack_seq != expected)
    env.mismatches.push_back($sformatf("loss of lock: B's NACK names %0d, B expects %0d",
                                       takeover2_nack_seq, expected));
  if (first_replay != expected)
    env.mismatches.push_back($sformatf("loss of lock: replay starts at %0d, B expects %0d",
                                       first_replay, expected));
  if (duplicates != 0)
    env.mismatches.push_back($sformatf("loss of lock: %0d duplicate frames replayed", duplicates));
  takeover2_one_lane_restore("loss of lock");

  // Stuck lane. Lane 0 freezes on the word after a SOF, so the END and the next SOF are hidden.
  // Take a SOF that follows an ALIGN pair closely, so that no missing pair drops the lane
  // before the frame grows past FRAME_WORDS
  $display("phase: lane 0 A to B stuck on the word after a SOF, one active lane");
  tries = 0;
  do begin
    tries++;
    if (tries > 60) fail("stuck lane: no SOF within 8 rows of an ALIGN pair in 60 frames");
    mlane_wait_sent(END_A, 0, CODE_SOF, sent);
    if (sent - link_cycles(0, mlane_pair_time[END_A]) > 8) begin
      found = 1'b0;
      continue;
    end
    mlane_wait_cycle(sent + mlane_arrival[AB][0] - 2);
    found = 1'b0;
    for (int c = 0; c < 8 && !found; c++) begin
      @(negedge link_clk);
      #1ps;
      found = mlane_rx_k[END_B][0] == 4'b0001 && mlane_rx_word[END_B][0][7:0] == CODE_SOF;
    end
  end while (!found);

  // Freeze the port on its next word of four data bytes, the first after the SOF
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  u_link.freeze_on(AB, 0, '0, '0, 4'b0000);
  sent = mlane_cycle();
  while (!u_link.frozen[AB][0]) begin
    run_link(1);
    if (mlane_cycle() > sent + 8) fail("stuck lane: the port did not freeze after the SOF");
  end
  word = u_link.gen_lane[0].u_a_to_b.frozen_data;
  fail_time = u_link.gen_lane[0].u_a_to_b.frozen_time;
  $display("  lane 0 frozen at link cycle %0d, %0d after the SOF reached B, %0d rows after an ALIGN pair",
           link_cycles(0, fail_time), link_cycles(0, fail_time) - sent + 1,
           int'(link_cycles(mlane_pair_time[END_A], fail_time)) - mlane_arrival[AB][0]);
  for (int e = 0; e < ENDS; e++) takeover2_drop_cycle[e] = -1;
  takeover2_drop_armed = 1'b1;
  takeover2_time("stuck lane", END_B, fail_time, takeover);
  takeover2_drop_armed = 1'b0;
  $display("  stuck lane on data word %08x: lane 0 left ACTIVE at B +%0d (budget stage %0d)", word,
           takeover2_drop_cycle[END_B] - link_cycles(0, fail_time), TAKEOVER2_DETECT_STUCK_K1);
  $display("  stuck lane: takeover %0d link cycles (budget %0d, limit %0d)", takeover,
           TAKEOVER2_BUDGET_STUCK_K1, MLANE_TAKEOVER_LIMIT);
  if (takeover2_drop_cycle[END_B] < 0)
    env.mismatches.push_back("stuck lane: lane 0 never left ACTIVE at B");
  if (takeover > MLANE_TAKEOVER_LIMIT)
    env.mismatches.push_back($sformatf("stuck lane: takeover %0d link cycles, limit %0d", takeover,
                                       MLANE_TAKEOVER_LIMIT));
  u_link.stuck(AB, 0, 1'b0);
  takeover2_one_lane_restore("stuck lane");

  report_mismatches("one active lane");
  mlane_finish("one active lane", start, 40);
endtask

// Loss of lock on lane 0 from A to B while B's commit waits for its answer, swept over the time
// since B's request left. B sees the failure first and its failure request takes the place of
// the commit's request.
task automatic test_mlane_fail_in_commit();
  int roles[TB_MAX_LANES];
  int swapped[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int delays[$];
  int outcome;
  bit commit_done;
  longint sent;
  longint takeover;
  longint worst;
  realtime start;
  realtime fail_time;
  logic [7:0] spare_out;
  mlane_status_t a;
  mlane_status_t b;
  if (LANES < 4) fail("mlane_fail_in_commit runs at LANES=4 or more");
  delays = '{0, 50, 100, 150};
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_start_watch();
  start = now();
  mlane_touched[0] = 1'b1;
  mlane_default_table(roles, directions);
  roles[LANES-1] = MLANE_ROLE_HOT;
  spare_out = 8'((1 << LANES) - 1) & ~(8'(1) << (LANES - 1));
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  worst = 0;

  foreach (delays[i]) begin
    string what;
    what = $sformatf("failure %0d cycles after B's request", delays[i]);
    $display("phase: %s", what);

    // Start from lane LANES-1 as the spare, then commit at B a swap of lanes LANES-2 and LANES-1
    mlane_write_table(END_A, roles, directions);
    mlane_commit_expect({what, ", setup"}, END_A, MLANE_COMMIT_DONE);
    mlane_expect_maps({what, ", setup"}, spare_out, spare_out, MLANE_SETTLE_WAIT);
    mlane_run(1500);
    mlane_measure_arrival(AB, 1'b0);
    swapped = roles;
    swapped[LANES-2] = MLANE_ROLE_HOT;
    swapped[LANES-1] = MLANE_ROLE_ACTIVE;
    mlane_write_table(END_B, swapped, directions);
    mlane_lsets.delete();
    mlane_log_on = 1'b1;
    for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
    mlane_track_on = 1'b1;
    commit_done = 1'b0;
    fork
      begin
        longint unused;
        mlane_commit(END_B, outcome, unused);
        commit_done = 1'b1;
      end
    join_none
    mlane_wait_lset(END_B, 1'b0, sent);
    mlane_wait_cycle(sent + delays[i]);
    #1ps;
    u_link.lose_lock(AB, 0, MLANE_LOCK_CYCLES);
    run_link(1);
    fail_time = now();
    takeover2_time(what, END_B, fail_time, takeover);
    mlane_print_lsets();
    $display("  %s: takeover %0d link cycles, aim %0d, limit %0d", what, takeover, TAKEOVER2_AIM,
             MLANE_TAKEOVER_LIMIT);
    if (takeover > worst) worst = takeover;
    if (takeover > TAKEOVER2_AIM)
      env.mismatches.push_back($sformatf("%s: takeover %0d link cycles, budget aim %0d", what,
                                         takeover, TAKEOVER2_AIM));

    // The commit completes either way, and both ends agree on a set without lane 0
    while (!commit_done) run_link(8);
    mlane_log_on = 1'b0;
    $display("  %s: commit at B %s", what, mlane_outcome_text(outcome));
    if (outcome != MLANE_COMMIT_DONE && outcome != MLANE_COMMIT_REFUSED)
      env.mismatches.push_back($sformatf("%s: commit at B %s", what, mlane_outcome_text(outcome)));
    for (int e = 0; e < ENDS; e++) mlane_wait_active(e, 0, MLANE_REINIT_LIMIT + 1000);
    mlane_run(1000);
    mlane_status(END_A, a);
    mlane_status(END_B, b);
    if (a.tx_map != b.rx_map || b.tx_map != a.rx_map || a.tx_map[0] || b.tx_map[0] ||
        $countones(a.tx_map) != LANES - 1)
      env.mismatches.push_back($sformatf("%s: maps A %b/%b, B %b/%b after the takeover", what,
                                         a.tx_map, a.rx_map, b.tx_map, b.rx_map));
    mlane_keep_table();
  end

  $display("takeover during a commit, worst %0d link cycles (aim %0d, limit %0d)", worst,
           TAKEOVER2_AIM, MLANE_TAKEOVER_LIMIT);
  report_mismatches("failure during a commit");
  mlane_finish("failure during a commit", start, 60);
endtask

// Far-end link reset in the middle of a lane-set exchange

localparam int FAR_RESET_AUTOMATIC = 0;
localparam int FAR_RESET_MANUAL = 1;
localparam int FAR_RESET_TAGS = 2;
localparam int FAR_RESET_ONE_WAY = 3;

// ALIGN pairs that A sends, with the low bits of the tag of each
bit far_reset_pairs_on = 1'b0;
realtime far_reset_pair_time[$];
logic [3:0] far_reset_pair_tag[$];

always @(posedge link_clk) begin
  logic [31:0] word;
  if (far_reset_pairs_on) begin
    for (int l = 0; l < LANES; l++) begin
      if (phy_tx_quiet[END_A][l] || phy_pd[END_A][l] || phy_tx_k[END_A][l] != 4'b0001) continue;
      word = phy_tx_data[END_A][l];
      if (word[7:0] != 8'h3C || word[23] || crc8(word) != word[31:24]) continue;
      far_reset_pair_time.push_back($realtime);
      far_reset_pair_tag.push_back(word[19:16]);
      break;
    end
  end
end

// A takes B's first request after B's reset as new: an accept of it switches A, whose ALIGN
// pairs then carry its tag. An accept given again to a tag that B used before the reset leaves
// A's pairs on A's own tag.
task automatic far_reset_first_answer(input string what, input realtime since);
  int request;
  int answer;
  bit switched;
  request = -1;
  answer = -1;
  foreach (mlane_lsets[i]) begin
    if (mlane_lsets[i].seen < since) continue;
    if (request < 0 && mlane_lsets[i].sender == END_B &&
        mlane_lsets[i].kind == MLANE_LSET_KIND_REQUEST)
      request = i;
    if (request >= 0 && answer < 0 && mlane_lsets[i].sender == END_A &&
        mlane_lsets[i].kind != MLANE_LSET_KIND_REQUEST &&
        mlane_lsets[i].tag == mlane_lsets[request].tag)
      answer = i;
  end
  if (request < 0 || answer < 0)
    fail($sformatf("%s: no request of B after its reset, or no answer of A to it", what));
  $display("  %s: B's first request after its reset is %s at link cycle %0d, answered by %s",
           what, mlane_lset_text(mlane_lsets[request]),
           link_cycles(0, mlane_lsets[request].seen), mlane_lset_text(mlane_lsets[answer]));
  if (mlane_lsets[answer].kind != MLANE_LSET_KIND_ACCEPT) return;
  switched = 1'b0;
  foreach (far_reset_pair_time[i])
    if (far_reset_pair_time[i] >= mlane_lsets[request].seen &&
        far_reset_pair_tag[i] == mlane_lsets[request].tag[3:0])
      switched = 1'b1;
  if (!switched)
    fail($sformatf("%s: A accepted tag %02x of B but sent no ALIGN pair with it", what,
                   mlane_lsets[request].tag));
endtask

// Let every packet accepted so far at either end be lost to a link reset
function automatic void far_reset_mark_all();
  for (int e = 0; e < ENDS; e++)
    for (int v = 0; v < VCS; v++)
      for (int n = 0; n <= env.sb.accepted[e][v]; n++) env.sb.loss.mark(e, v, n);
endfunction

// Reset one end's link domain under traffic, with the checks off and every packet accepted so
// far allowed to be lost. The lanes in `sending` keep sending through the reset.
task automatic link_reset_under_traffic(input string what, input int reset_end,
                                        input logic [7:0] sending);
  enable_checks(1'b0);
  far_reset_mark_all();
  sink_withdraw_ok[reset_end] = 1'b1;
  $display("  %s: link-domain reset of %s at link cycle %0d", what, end_name(reset_end),
           mlane_cycle());
  link_reset_once(reset_end, 1'b1, sending);
endtask

// Restart the checks once the counts of a link reset are made
task automatic link_reset_checks_on(input int reset_end);
  sink_withdraw_ok[reset_end] = 1'b0;
  enable_checks(1'b1);
  clear_all_counters();
endtask

// Reset B's link domain under traffic, then wait for the link and for the counts of the reset.
// The lane-set watch, which reads B's link registers, must be stopped before. The lanes in
// `sending` are outbound only from A and keep sending through the reset.
task automatic far_reset_b(input string what, input logic [7:0] sending = '0);
  longint cycles_taken;
  link_reset_under_traffic(what, END_B, sending);
  wait_link_up(20000, cycles_taken);
  far_reset_mark_all();
  $display("  %s: link up again %0d link cycles after the reset ended", what, cycles_taken);
  run_link(RESET_COUNT_CYCLES + 200);
  link_reset_checks_on(END_B);
  mlane_start_watch();
endtask

// Commit the full table at both ends: each commit ends as done or refused, never pending
task automatic far_reset_commit_full(input string what);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int outcome;
  longint cycles_taken;
  mlane_default_table(roles, directions);
  for (int e = 0; e < ENDS; e++) begin
    mlane_write_table(e, roles, directions);
    mlane_commit(e, outcome, cycles_taken);
    $display("  %s: commit of the full table at %s %s after %0d link cycles", what, end_name(e),
             mlane_outcome_text(outcome), cycles_taken);
    if (outcome != MLANE_COMMIT_DONE && outcome != MLANE_COMMIT_REFUSED)
      fail($sformatf("%s: commit of the full table at %s %s after %0d link cycles", what,
                     end_name(e), mlane_outcome_text(outcome), cycles_taken));
  end
endtask

// The highest lane made a hot spare, lane 0 failed from A to B and the spare takes over, then
// lane 0 back in the full table
task automatic far_reset_takeover(input string what);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  longint takeover;
  realtime fail_time;
  logic [7:0] all_lanes;
  logic [7:0] spare_out;
  all_lanes = 8'((1 << LANES) - 1);
  spare_out = all_lanes & ~(8'(1) << (LANES - 1));
  mlane_default_table(roles, directions);
  roles[LANES-1] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect({what, ", hot spare"}, END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", hot spare"}, spare_out, spare_out, MLANE_SETTLE_WAIT);
  mlane_run(1000);
  mlane_fail_lane({what, ", lane 0 fails"}, AB, 0, 1'b0, 0, takeover, fail_time);
  mlane_expect_maps({what, ", spare took over"}, all_lanes & ~8'b1, all_lanes & ~8'b1,
                    MLANE_SETTLE_WAIT);
  for (int e = 0; e < ENDS; e++) mlane_wait_active(e, 0, MLANE_REINIT_LIMIT + 1000);
  mlane_run(500);
  mlane_default_table(roles, directions);
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect({what, ", full table again"}, END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", full table again"}, all_lanes, all_lanes, MLANE_SETTLE_WAIT);
endtask

// B sends a request that takes one lane out of the full set, and resets its link domain a number
// of cycles after the request left, before A's accept can reach it
task automatic far_reset_trial(input string what, input bit manual, input int lane,
                               input int delay);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int outcome;
  bit commit_done;
  longint sent;
  $display("phase: %s", what);
  mlane_wait_up(what);
  mlane_stop_watch();
  mlane_lsets.delete();
  mlane_log_on = 1'b1;
  commit_done = 1'b1;
  if (manual) begin
    mlane_default_table(roles, directions);
    roles[lane] = MLANE_ROLE_HOT;
    mlane_write_table(END_B, roles, directions);
    commit_done = 1'b0;
    fork
      begin
        longint unused;
        mlane_commit(END_B, outcome, unused);
        commit_done = 1'b1;
      end
    join_none
    mlane_wait_lset(END_B, 1'b0, sent);
  end else begin
    mlane_touched[lane] = 1'b1;
    u_link.lose_lock(AB, lane, MLANE_LOCK_CYCLES);
    mlane_wait_lset(END_B, 1'b0, sent, 1'b1);
  end
  mlane_wait_cycle(sent + delay);
  far_reset_b(what);
  while (!commit_done) run_link(8);
  mlane_log_on = 1'b0;
  mlane_print_lsets();
  if (manual) $display("  %s: commit at B %s", what, mlane_outcome_text(outcome));

  // Both ends hold the table of the reset LANE_CFG, answer commits and still take over
  mlane_default_table(roles, directions);
  mlane_check_tables({what, ", after the reset"}, roles, directions);
  far_reset_commit_full(what);
  far_reset_takeover(what);
endtask

// B's tags start again after its reset, so its first request repeats a tag that A has answered
// before. A must take it as new. B's first request is manual in round 0 and automatic in round 1.
task automatic far_reset_tags_round(input int round, input int lane);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  logic [7:0] all_lanes;
  logic [7:0] lane_out;
  realtime since;
  string what;
  all_lanes = 8'((1 << LANES) - 1);
  lane_out = all_lanes & ~(8'(1) << lane);
  what = $sformatf("%s request of B after its reset repeats a tag", pick(round == 0, "manual",
                                                                          "automatic"));
  $display("phase: %s", what);
  mlane_wait_up(what);

  // Start B's tags from the first, so that its request below takes the tag it takes again after
  // the next reset
  mlane_stop_watch();
  if (round > 0) begin
    far_reset_b({what, ", B's tags start again"});
    mlane_stop_watch();
  end
  mlane_lsets.delete();
  mlane_log_on = 1'b1;
  mlane_default_table(roles, directions);
  roles[lane] = MLANE_ROLE_HOT;
  mlane_write_table(END_B, roles, directions);
  mlane_commit_expect({what, ", B makes a hot spare"}, END_B, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", B makes a hot spare"}, lane_out, lane_out, MLANE_SETTLE_WAIT);
  mlane_default_table(roles, directions);
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect({what, ", A restores the full table"}, END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", A restores the full table"}, all_lanes, all_lanes,
                    MLANE_SETTLE_WAIT);
  mlane_run(500);
  mlane_stop_watch();
  far_reset_pair_time.delete();
  far_reset_pair_tag.delete();
  far_reset_pairs_on = 1'b1;
  since = now();
  far_reset_b(what);
  mlane_default_table(roles, directions);
  mlane_check_tables({what, ", after the reset"}, roles, directions);

  // B's first request after its reset takes the lane out again
  if (round == 0) begin
    roles[lane] = MLANE_ROLE_HOT;
    mlane_write_table(END_B, roles, directions);
    mlane_commit_expect({what, ", B's first request"}, END_B, MLANE_COMMIT_DONE);
    mlane_expect_maps({what, ", B's first request"}, lane_out, lane_out, MLANE_SETTLE_WAIT);
    mlane_check_tables({what, ", B's first request"}, roles, directions);
  end else begin
    mlane_touched[lane] = 1'b1;
    u_link.lose_lock(AB, lane, MLANE_LOCK_CYCLES);
    run_link(1);
    u_link.stuck(AB, lane, 1'b1);
    mlane_expect_maps({what, ", B's first request"}, lane_out, lane_out, MLANE_SETTLE_WAIT);
    roles[lane] = MLANE_ROLE_HOT;
    mlane_check_tables({what, ", B's first request"}, roles, directions);
    u_link.stuck(AB, lane, 1'b0);
    for (int e = 0; e < ENDS; e++) mlane_wait_active(e, lane, MLANE_REINIT_LIMIT + 1000);
  end
  mlane_log_on = 1'b0;
  far_reset_pairs_on = 1'b0;
  mlane_print_lsets();
  far_reset_first_answer(what, since);
  far_reset_commit_full(what);
  mlane_expect_maps({what, ", full table again"}, all_lanes, all_lanes, MLANE_SETTLE_WAIT);
  far_reset_takeover(what);
endtask

// A lane outbound only from A, then B resets its link domain. That lane stays ACTIVE at A until
// B's INIT words reach it, while the other lanes of A restart as soon as B goes quiet, so the
// lanes of A see B's link-reset flag at different times.
task automatic far_reset_one_way_trial(input int lane);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  logic [7:0] all_lanes;
  string what;
  all_lanes = 8'((1 << LANES) - 1);
  what = $sformatf("B resets with lane %0d outbound only from A", lane);
  $display("phase: %s", what);
  mlane_wait_up(what);
  mlane_default_table(roles, directions);
  directions[lane] = MLANE_DIR_OUT;
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect({what, ", one-way lane"}, END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", one-way lane"}, all_lanes, all_lanes & ~(8'(1) << lane),
                    MLANE_SETTLE_WAIT);
  mlane_run(1000);
  mlane_stop_watch();
  far_reset_b(what, 8'(1) << lane);
  mlane_default_table(roles, directions);
  mlane_check_tables({what, ", after the reset"}, roles, directions);
  far_reset_commit_full(what);
  far_reset_takeover(what);
endtask

// B resets its link domain during a lane-set exchange, under traffic both ways on every VC
task automatic test_mlane_far_reset();
  int kind;
  int delays[$];
  string text;
  realtime start;
  if (LANES < 3) fail("mlane_far_reset runs at LANES=3 or more");
  if (!$value$plusargs("FAR_KIND=%d", kind)) kind = FAR_RESET_AUTOMATIC;
  if (!$value$plusargs("DELAYS=%s", text))
    text = kind == FAR_RESET_MANUAL ? "6,11,17,22,28,34,39,45,50,56,62,67,73,78,84,90" :
        "6,18,30,42,54,66,78,90";
  mlane_parse_list(text, delays);
  mlane_bring_up();

  // Make B the master, so that its automatic request beats the one that A makes for the same
  // failure and A accepts it. B's commits of the full table keep the bit after B's resets.
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(ALIGN_INTERVAL), 8'h00});
  mlane_commit_expect("master bit off at A", END_A, MLANE_COMMIT_DONE);
  apb_write(END_B, REG_LINK_CFG, {16'h0000, 8'(ALIGN_INTERVAL), 8'h01});
  mlane_commit_expect("master bit at B", END_B, MLANE_COMMIT_DONE);
  mlane_print_skew();
  env.sb.loss = new(LANES);
  mlane_background_traffic(600, 80);
  mlane_start_watch();
  start = now();
  if (kind == FAR_RESET_TAGS) begin
    far_reset_tags_round(0, 1);
    far_reset_tags_round(1, 2);
  end else if (kind == FAR_RESET_ONE_WAY) begin
    for (int lane = 0; lane < LANES - 1; lane++) far_reset_one_way_trial(lane);
  end else begin
    foreach (delays[i])
      far_reset_trial($sformatf("B resets %0d cycles after its %s request to drop lane %0d",
                                delays[i], pick(kind == FAR_RESET_MANUAL, "manual", "automatic"),
                                1 + i % (LANES - 2)),
                      kind == FAR_RESET_MANUAL, 1 + i % (LANES - 2), delays[i]);
  end
  report_mismatches("far-end link reset");
  mlane_finish("far-end link reset", start, 40);
endtask

// Link reset of either end while a retired lane has failed for good

// A lane of the table in force that is not ACTIVE a reinitialization after the first lane is
// failed, and the link must then resume within the takeover target
localparam int RETIRED_RESUME_LIMIT = MLANE_REINIT_LIMIT + MLANE_TAKEOVER_LIMIT;
localparam int RETIRED_WAIT = 12000;

// Misses of the resume limit, reported once delivery has been checked
string retired_problems[$];

// Link cycle at which a lane of each end first reached ACTIVE after all of its lanes had left it
bit retired_active_armed = 1'b0;
bit retired_lanes_left[ENDS];
longint retired_first_active[ENDS];

for (genvar e = 0; e < ENDS; e++) begin : gen_retired_active
  always @(posedge link_clk) begin
    if (retired_active_armed && retired_first_active[e] < 0) begin
      if (gen_end[e].u_dut.lane_active == '0) retired_lanes_left[e] = 1'b1;
      else if (retired_lanes_left[e]) retired_first_active[e] = mlane_cycle();
    end
  end
end

// Watch for the first lane in ACTIVE, from lanes that are ACTIVE now or from lanes in reset
function automatic void retired_arm_active(input bit lanes_down);
  for (int e = 0; e < ENDS; e++) begin
    retired_lanes_left[e] = lanes_down;
    retired_first_active[e] = -1;
  end
  retired_active_armed = 1'b1;
endfunction

// Check the first new beat at both ends against the first lane in ACTIVE at either end
function automatic void retired_check_resume(input string what, input realtime released);
  longint first;
  longint taken;
  retired_active_armed = 1'b0;
  first = -1;
  for (int e = 0; e < ENDS; e++) begin
    if (retired_first_active[e] >= 0) begin
      $display("  %s: first lane ACTIVE at %s %0d link cycles after the reset ended", what,
               end_name(e), retired_first_active[e] - link_cycles(0, released));
      if (first < 0 || retired_first_active[e] < first) first = retired_first_active[e];
    end
  end
  if (first < 0) begin
    retired_problems.push_back($sformatf("%s: no lane reached ACTIVE at either end", what));
    return;
  end
  for (int e = 0; e < ENDS; e++) begin
    taken = link_cycles(0, mlane_resume_time[e]) - first;
    $display("  %s: first new beat at %s %0d link cycles after the first lane ACTIVE (limit %0d)",
             what, end_name(e), taken, RETIRED_RESUME_LIMIT);
    if (taken > RETIRED_RESUME_LIMIT)
      retired_problems.push_back($sformatf(
                                 "%s: first new beat at %s %0d link cycles after the first lane ACTIVE, limit %0d",
                                 what,
                                 end_name(e),
                                 taken,
                                 RETIRED_RESUME_LIMIT
                                 ));
  end
endfunction

// Arm the resume watch at both ends from a time, and wait for a new beat at both or for a limit
task automatic retired_wait_resume(input realtime since, input int limit, output bit resumed);
  mlane_fail_time = since + CHANNEL_LATENCY * LINK_PERIOD;
  for (int e = 0; e < ENDS; e++) begin
    mlane_resume_seen[e]  = 1'b0;
    mlane_resume_armed[e] = 1'b1;
  end
  while (!(mlane_resume_seen[END_A] && mlane_resume_seen[END_B]) &&
         link_cycles(since, now()) < limit)
    run_link(1);
  for (int e = 0; e < ENDS; e++) mlane_resume_armed[e] = 1'b0;
  resumed = mlane_resume_seen[END_A] && mlane_resume_seen[END_B];
endtask

// Print LINK_STATUS, lane states and the table in force at both ends
task automatic retired_print_state(input string what);
  logic [31:0] table_value;
  report_link_state();
  for (int e = 0; e < ENDS; e++) begin
    apb_read(e, MLANE_REG_LANE_TABLE, table_value);
    $display("  %s: LANE_TABLE at %s %08x", what, end_name(e), table_value);
  end
endtask

// Reset one end's link domain under traffic and time the first new beat at both ends
task automatic retired_reset(input string what, input int reset_end, input int retired);
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int outcome;
  bit resumed;
  longint cycles_taken;
  realtime released;
  logic [31:0] status;
  $display("phase: %s", what);
  mlane_wait_up(what);
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;

  // The failed lane of the far end never loses lock on its stuck port, so it may keep sending
  retired_arm_active(1'b0);
  link_reset_under_traffic(what, reset_end, 8'(1) << retired);
  released = now();

  // Traffic must come back on the other lanes without software, with the failed lane a hot spare
  retired_wait_resume(released, RETIRED_WAIT, resumed);
  retired_print_state(what);
  if (resumed) begin
    retired_check_resume(what, released);
    mlane_default_table(roles, directions);
    roles[retired] = MLANE_ROLE_HOT;
    mlane_check_tables(what, roles, directions);
  end else begin
    retired_active_armed = 1'b0;
    retired_problems.push_back($sformatf("%s: no new beat at%s%s within %0d link cycles of the reset, limit %0d",
                                         what, pick(mlane_resume_seen[END_A], "", " A"),
                                         pick(mlane_resume_seen[END_B], "", " B"), RETIRED_WAIT,
                                         RETIRED_RESUME_LIMIT));
    for (int e = 0; e < ENDS; e++) begin
      apb_read(e, REG_LINK_STATUS, status);
      $display("  %s: link %s at %s after %0d link cycles", what, status[24] ? "up" : "down",
               end_name(e), RETIRED_WAIT);
    end

    // Retire the lane again by software, which must bring the traffic back
    mlane_default_table(roles, directions);
    roles[retired] = MLANE_ROLE_OFF;
    for (int e = 0; e < ENDS; e++) mlane_write_table(e, roles, directions);
    released = now();
    mlane_commit(END_A, outcome, cycles_taken);
    $display("  %s: commit at A of a table without lane %0d %s after %0d link cycles", what,
             retired, mlane_outcome_text(outcome), cycles_taken);
    retired_wait_resume(released, RETIRED_WAIT, resumed);
    if (!resumed) begin
      retired_print_state(what);
      fail($sformatf("%s: no new beat within %0d link cycles of a commit without lane %0d", what,
                     RETIRED_WAIT, retired));
    end
    $display("  %s: first new beat at A %0d and at B %0d link cycles after that commit", what,
             link_cycles(released, mlane_resume_time[END_A]),
             link_cycles(released, mlane_resume_time[END_B]));
  end
  mlane_track_on = 1'b0;

  // Let the counts of the reset be made, then restart the checks
  far_reset_mark_all();
  run_link(RESET_COUNT_CYCLES + 200);
  far_reset_mark_all();
  link_reset_checks_on(reset_end);
endtask

// LANES=4: the highest lane is retired by a commit at both ends and then fails for good in both
// directions, or fails while active and the next lane down takes its place as the hot spare
// (+RETIRE=SPARE). Then one end resets its link domain under traffic (+RESET_END=A or B).
task automatic test_mlane_retired_reset();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int retired;
  int reset_end;
  bit by_spare;
  string text;
  realtime start;
  logic [7:0] kept;
  logic [7:0] spare_out;
  if (LANES < 3) fail("mlane_retired_reset runs at LANES=3 or more");
  if (!$value$plusargs("RESET_END=%s", text)) text = "B";
  reset_end = text == "A" ? END_A : END_B;
  if (!$value$plusargs("RETIRE=%s", text)) text = "COMMIT";
  by_spare = text == "SPARE";
  retired = LANES - 1;
  kept = 8'((1 << LANES) - 1) & ~(8'(1) << retired);
  spare_out = 8'((1 << LANES) - 1) & ~(8'(1) << (retired - 1));
  mlane_bring_up();
  mlane_print_skew();
  env.sb.loss = new(LANES);
  mlane_background_traffic(600, 80);
  start = now();
  mlane_run(2000);

  if (by_spare) begin
    // Make the next lane down a hot spare, then let it take over from the failed lane
    $display("phase: lane %0d made a hot spare", retired - 1);
    mlane_default_table(roles, directions);
    roles[retired-1] = MLANE_ROLE_HOT;
    mlane_write_table(END_A, roles, directions);
    mlane_commit_expect("hot spare at A", END_A, MLANE_COMMIT_DONE);
    mlane_expect_maps("hot spare", spare_out, spare_out, MLANE_SETTLE_WAIT);
    mlane_run(1000);
  end else begin
    // Retire the lane at both ends
    $display("phase: lane %0d retired by a commit at both ends", retired);
    mlane_default_table(roles, directions);
    roles[retired] = MLANE_ROLE_OFF;
    for (int e = 0; e < ENDS; e++) mlane_write_table(e, roles, directions);
    mlane_commit_expect("lane retired at A", END_A, MLANE_COMMIT_DONE);
    mlane_expect_maps("lane retired", kept, kept, MLANE_SETTLE_WAIT);
    mlane_commit_expect("lane retired at B", END_B, MLANE_COMMIT_DONE);
    mlane_check_tables("lane retired", roles, directions);
    mlane_run(1000);
  end

  // Fail the lane for good in both directions. The PHY model locks again whenever its lane is
  // powered up, so the lane is stuck rather than left without lock.
  $display("phase: lane %0d stuck for good in both directions", retired);
  mlane_touched[retired] = 1'b1;
  u_link.stuck(AB, retired, 1'b1);
  u_link.stuck(BA, retired, 1'b1);
  mlane_run(2000);
  mlane_expect_maps(pick(by_spare, "spare took over", "retired lane failed"), kept, kept,
                    MLANE_SETTLE_WAIT);

  retired_reset($sformatf("link-domain reset of %s with lane %0d %s", end_name(reset_end),
                          retired, pick(by_spare, "failed and replaced by the spare",
                                        "retired and failed")), reset_end, retired);
  mlane_run(3000);
  mlane_finish("link reset with a retired lane", start, 40);
  foreach (retired_problems[i]) env.mismatches.push_back(retired_problems[i]);
  report_mismatches("link reset with a retired lane");
endtask

// A lane of the reset table (+DEAD_LANE, lane 1 unless given) without lock at both ends from
// power-up, with traffic both ways from the first cycle: the link must come up on the other
// lanes without software, with the dead lane a hot spare at both ends and nothing lost
task automatic test_mlane_dead_power_up();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int dead;
  bit resumed;
  string what;
  realtime start;
  logic [7:0] kept;
  if (!$value$plusargs("DEAD_LANE=%d", dead)) dead = 1;
  if (LANES < 2 || dead < 0 || dead >= LANES)
    fail($sformatf("mlane_dead_power_up: lane %0d at LANES=%0d", dead, LANES));
  kept = 8'((1 << LANES) - 1) & ~(8'(1) << dead);
  what = $sformatf("power-up with lane %0d without lock at both ends", dead);
  $display("phase: %s", what);

  // Kill the lane before either end leaves reset
  run_link(1);
  u_link.dead(AB, dead, 1'b1);
  u_link.dead(BA, dead, 1'b1);
  mlane_touched[dead] = 1'b1;
  mlane_print_skew();

  // Release both ends with traffic queued at once
  fork
    release_link_reset(END_A, 8);
    release_link_reset(END_B, 8);
    release_user_reset(END_A, 8);
    release_user_reset(END_B, 8);
  join
  start = now();
  retired_arm_active(1'b1);
  monitor_enable = 1'b1;
  env.running = 1'b1;
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  mlane_background_traffic(600, 80);

  // Traffic must flow both ways without software
  retired_wait_resume(start, RETIRED_WAIT, resumed);
  mlane_track_on = 1'b0;
  retired_print_state(what);
  if (!resumed) begin
    fail($sformatf("%s: no beat at%s%s within %0d link cycles of the reset, limit %0d after the first lane ACTIVE",
                   what, pick(mlane_resume_seen[END_A], "", " A"),
                   pick(mlane_resume_seen[END_B], "", " B"), RETIRED_WAIT,
                   RETIRED_RESUME_LIMIT));
  end
  retired_check_resume(what, start);
  mlane_wait_up(what);
  enable_checks(1'b1);
  mlane_expect_maps(what, kept, kept, MLANE_SETTLE_WAIT);
  mlane_default_table(roles, directions);
  roles[dead] = MLANE_ROLE_HOT;
  mlane_check_tables(what, roles, directions);
  mlane_start_watch();
  mlane_run(3000);
  mlane_finish(what, start, 40);
  foreach (retired_problems[i]) env.mismatches.push_back(retired_problems[i]);
  report_mismatches(what);
endtask

`LDG_TB_TEST(mlane_one_active)
`LDG_TB_TEST(mlane_fail_in_commit)
`LDG_TB_TEST(mlane_far_reset)
`LDG_TB_TEST(mlane_retired_reset)
`LDG_TB_TEST(mlane_dead_power_up)
