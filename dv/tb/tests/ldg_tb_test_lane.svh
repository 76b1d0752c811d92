// Lane tests: reinitialization and standby start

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

// A lane disconnects and reinitializes under traffic, nothing lost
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

// End B waits in standby, end A starts later and the link comes up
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
