// Takeover tests: one active lane with a hot spare, and a failure during a commit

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

`LDG_TB_TEST(mlane_one_active)
`LDG_TB_TEST(mlane_fail_in_commit)
