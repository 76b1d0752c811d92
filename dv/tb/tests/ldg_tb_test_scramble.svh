// Scrambling tests: constant payload and a lane stuck on IDLE

localparam int SCRAMBLE_RECOVERY_LIMIT = 234;
localparam int SCRAMBLE_TAKEOVER_LIMIT = 312;
localparam int SCRAMBLE_INJECTIONS = 8;

// Arrival at B of the first beat of each packet's second frame, by packet number
bit scramble_beats_on = 1'b0;
realtime scramble_second_frame[int];
int scramble_beat_index = 0;
int scramble_beat_number = 0;

always @(posedge user_clk[END_B]) begin
  if (scramble_beats_on && rx_tvalid[END_B][0] && rx_tready[END_B][0]) begin
    if (scramble_beat_index == 0) scramble_beat_number = int'(rx_tdata[END_B][0][27:16]);
    if (scramble_beat_index == FRAME_ROWS)
      scramble_second_frame[scramble_beat_number] = $realtime;
    scramble_beat_index = rx_tlast[END_B][0] ? 0 : scramble_beat_index + 1;
  end
end

// Damage one word from A to B and time the first resent beat of its frame at B's AXI port
task automatic scramble_measure(input int lane, input word_kind_e kind, input logic [31:0] mask,
                                input logic [31:0] value, output longint cycles);
  realtime damage_time;
  realtime hit_time;
  realtime start;
  frame_record_t record;
  frame_record_t first;
  int frame_id;
  int position;
  int number;
  wait_fault_idle(AB, lane);
  u_link.burst(AB, lane, 1, kind, 0, mask, value);
  run_link(3);
  start = now();
  while (!u_link.damage_seen[AB][lane]) begin
    if (link_cycles(start, now()) > 5000) fail($sformatf("no %s word on lane %0d", kind.name(), lane));
    run_link(1);
  end
  damage_time = u_link.damage_time[AB][lane];
  hit_time = u_link.hit_time[AB][lane];
  if (!env.link.locate(END_A, lane, hit_time, frame_id, position))
    fail($sformatf("damaged word on lane %0d is not a frame word", lane));

  // Wait for the damaged frame to end at A, and find the packet it belongs to
  start = now();
  while (!env.link.find_frame(END_A, frame_id, record)) begin
    if (link_cycles(start, now()) > 1000) fail("the damaged frame never ended at A");
    run_link(1);
  end
  if (record.first) begin
    first = record;
  end else if (!env.link.find_frame(END_A, frame_id - 1, first) || !first.first ||
               first.vc != record.vc) begin
    fail($sformatf("frame %0d before the damaged frame is not the start of its packet", frame_id - 1));
  end
  number = int'(first.first_word[27:16]);

  // Time the first beat of the damaged frame
  start = now();
  forever begin
    if (record.first && env.sb.first_beat_time[END_A][record.vc].exists(number) &&
        env.sb.first_beat_time[END_A][record.vc][number] > damage_time) begin
      cycles = link_cycles(damage_time, env.sb.first_beat_time[END_A][record.vc][number]);
      break;
    end
    if (!record.first && scramble_second_frame.exists(number) &&
        scramble_second_frame[number] > damage_time) begin
      cycles = link_cycles(damage_time, scramble_second_frame[number]);
      break;
    end
    if (link_cycles(start, now()) > 5000)
      fail($sformatf("frame of packet %0d not delivered within 5000 link cycles", number));
    run_link(1);
  end
  $display("  lane %0d, %s at frame word %0d (%s frame of packet %0d), link cycle %0d: %0d link cycles",
           lane, kind.name(), position, pick(record.first, "first", "second"), number,
           link_cycles(0, damage_time), cycles);
endtask

// One phase of single-word damage on a lane, with the worst recovery checked
task automatic scramble_damage_phase(input string what, input int lane, input word_kind_e kind,
                                     input logic [31:0] mask, input logic [31:0] value,
                                     inout int injections);
  longint cycles;
  longint worst;
  worst = 0;
  $display("phase: %s", what);
  for (int i = 0; i < SCRAMBLE_INJECTIONS; i++) begin
    run_link(300 + test_rng.below(200));
    scramble_measure(lane, kind, mask, value, cycles);
    injections++;
    if (cycles > worst) worst = cycles;
  end
  $display("  %s: worst recovery %0d link cycles, limit %0d", what, worst,
           SCRAMBLE_RECOVERY_LIMIT);
  if (worst > SCRAMBLE_RECOVERY_LIMIT)
    env.mismatches.push_back($sformatf("%s: worst recovery %0d link cycles, limit %0d", what, worst,
                                       SCRAMBLE_RECOVERY_LIMIT));
endtask

// Constant payload with single-word errors: no lane disconnects and recovery stays in budget
task automatic test_scramble_constant();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int injections;
  realtime start;
  expected_t expected_a;
  expected_t expected_b;
  test_rng = new(env.cfg.seed, 32'h601);
  packet_c::constant_payload = 1'b1;
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  if (LANES > 1) mlane_bring_up();
  else bring_up();
  raise_error_threshold();
  $display("payload: word 0 names the packet, every other word is zero");
  start = now();
  injections = 0;
  scramble_beats_on = 1'b1;
  env.cfg.packets[END_A][0] = -1;
  run_link(3000);

  if (LANES == 1) begin
    // A damaged SOF of a second frame leaves 32 zero words outside a frame
    scramble_damage_phase("SOF of a second frame damaged", 0, KIND_SOF, 32'h0000_4000, 32'h0, injections);
    scramble_damage_phase("SOF of a first frame damaged", 0, KIND_SOF, 32'h0000_4000, 32'h0000_4000,
                          injections);
  end else begin
    scramble_damage_phase($sformatf("one data word damaged on lane 1, %0d lanes active", LANES), 1,
                          KIND_DATA, '0, '0, injections);

    // With a hot spare, slot 1 carries two frames' worth of payload in a row
    mlane_default_table(roles, directions);
    roles[LANES-1] = MLANE_ROLE_HOT;
    mlane_write_table(END_A, roles, directions);
    $display("phase: lane %0d made a hot spare", LANES - 1);
    mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
    mlane_expect_maps("hot spare", 8'((1 << (LANES - 1)) - 1), 8'((1 << (LANES - 1)) - 1),
                      MLANE_SETTLE_WAIT);
    run_link(2000);
    scramble_damage_phase($sformatf("one data word damaged on lane 1, %0d lanes active and a hot spare",
                                    LANES - 1), 1, KIND_DATA, '0, '0, injections);
  end
  report_mismatches("constant payload recovery");
  scramble_beats_on = 1'b0;
  finish_traffic("constant payload", start);
  packet_c::constant_payload = 1'b0;

  // Damage spreads to the next two words of a lane, which can fail a frame's CRC-16 that the
  // lane-error count does not name, so CRC counts are left out
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = injections;
  expected_a.retry_max = 2 * injections;
  expected_b.check_crc8 = 1'b0;
  expected_b.check_crc16 = 1'b0;
  check_both(expected_a, expected_b);
endtask

// Commit one ALIGN interval at A, which B takes by LSET, then the same table at B, which is
// then the table in force. Every commit carries the lane table, so both ends get the table in
// force.
task automatic scramble_set_interval(input int interval, input int roles[TB_MAX_LANES],
                                     input int directions[TB_MAX_LANES]);
  mlane_write_table(END_A, roles, directions);
  mlane_write_table(END_B, roles, directions);
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(interval), 8'h01});
  apb_write(END_B, REG_LINK_CFG, {16'h0000, 8'(interval), 8'h00});
  mlane_commit_expect("ALIGN interval at A", END_A, MLANE_COMMIT_DONE);
  mlane_commit_expect("ALIGN interval at B", END_B, MLANE_COMMIT_DONE);
  align_interval = interval;
  $display("ALIGN_INTERVAL %0d at both ends", interval);
endtask

// Clear the counters and restart the reference counts, which stop at a lane's disconnect
task automatic scramble_fresh_counts();
  for (int d = 0; d < 2; d++) for (int l = 0; l < LANES; l++) check_enable[d][l] = 1'b0;
  run_link(1);
  for (int d = 0; d < 2; d++) for (int l = 0; l < LANES; l++) check_enable[d][l] = 1'b1;
  run_link(1);
  clear_all_counters();
  mlane_touched = '0;
endtask

// An IDLE word at a receive port, in any byte rotation
function automatic bit scramble_idle_at(input int end_id, input int lane);
  int comma;
  comma = -1;
  if (phy_rx_lol[end_id][lane] !== 1'b0 || phy_rx_cv[end_id][lane] !== 4'b0000) return 1'b0;
  for (int b = 0; b < 4; b++) begin
    if (phy_rx_k[end_id][lane] == 4'(1 << b) && phy_rx_data[end_id][lane][8*b+:8] == 8'hBC)
      comma = b;
  end
  if (comma < 0) return 1'b0;
  for (int b = 0; b < 4; b++) begin
    if (b != comma && !(phy_rx_data[end_id][lane][8*b+:8] inside {8'h00, 8'h08})) return 1'b0;
  end
  return 1'b1;
endfunction

// Freeze a lane on IDLE or on a data word and time the first beat sent after the failure.
// With an error lane, a damaged data word there starts a recovery 17 cycles before.
task automatic scramble_stick(input string what, input int direction, input int lane,
                             input bit on_idle, input int error_lane, output longint takeover);
  int rx_end;
  realtime fail_time;
  realtime damage_time;
  realtime start;
  rx_end = direction == AB ? END_B : END_A;
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  run_link(300);
  if (error_lane >= 0) begin
    wait_fault_idle(direction, error_lane);
    u_link.burst(direction, error_lane, 1, KIND_DATA);
    run_link(3);
    start = now();
    while (!u_link.damage_seen[direction][error_lane]) begin
      if (link_cycles(start, now()) > 5000) fail($sformatf("no data word on lane %0d", error_lane));
      run_link(1);
    end
    damage_time = u_link.damage_time[direction][error_lane];
    while (link_cycles(damage_time, now()) < 17) run_link(1);
  end
  do begin
    run_link(1);
    #1ps;
  end while (on_idle ? !scramble_idle_at(rx_end, lane) :
             (phy_rx_k[rx_end][lane] != 4'b0000 || phy_rx_lol[rx_end][lane] !== 1'b0));
  if (error_lane >= 0)
    $display("  lane %0d sticks %0d link cycles after the damaged word on lane %0d", lane,
             link_cycles(damage_time, now()), error_lane);
  u_link.stuck(direction, lane, 1'b1);
  run_link(1);
  fail_time = now();
  mlane_fail_time = fail_time;
  mlane_touched[lane] = 1'b1;
  mlane_resume_seen[rx_end] = 1'b0;
  mlane_resume_armed[rx_end] = 1'b1;
  while (!mlane_resume_seen[rx_end] && link_cycles(fail_time, now()) < 20000) run_link(1);
  mlane_resume_armed[rx_end] = 1'b0;
  mlane_track_on = 1'b0;
  if (!mlane_resume_seen[rx_end]) begin
    report_link_state();
    fail($sformatf("%s: no new beat at %s within 20000 link cycles", what, end_name(rx_end)));
  end
  takeover = link_cycles(fail_time, mlane_resume_time[rx_end]);
  $display("  %s: lane %0d stuck on %s at link cycle %0d, first new beat at %s after %0d link cycles, limit %0d",
           what, lane, pick(on_idle, "IDLE", "a data word"), link_cycles(0, fail_time),
           end_name(rx_end), takeover, SCRAMBLE_TAKEOVER_LIMIT);
  if (takeover > SCRAMBLE_TAKEOVER_LIMIT)
    env.mismatches.push_back($sformatf("%s: traffic resumed after %0d link cycles, limit %0d", what,
                                       takeover, SCRAMBLE_TAKEOVER_LIMIT));
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
endtask

// Hot-spare takeover from a lane stuck on IDLE at several ALIGN intervals, then from a lane that
// sticks on a data word while a recovery is running
task automatic test_scramble_stuck_idle();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int intervals[3] = '{40, 128, 255};
  int spare;
  int lane;
  longint takeover;
  realtime start;
  logic [7:0] all;
  if (LANES < 2) fail("the stuck-on-IDLE test needs a hot spare, so LANES 2 or more");
  all = 8'((1 << LANES) - 1);
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;

  // Light load, so that IDLE words are common on every lane
  env.cfg.gap_percent = 70;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_start_watch();
  start = now();

  spare = LANES - 1;
  mlane_default_table(roles, directions);
  roles[spare] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d made a hot spare", spare);
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", all & ~(8'(1) << spare), all & ~(8'(1) << spare),
                    MLANE_SETTLE_WAIT);
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;

  foreach (intervals[i]) begin
    lane = (spare + 1) % LANES;
    scramble_set_interval(intervals[i], roles, directions);
    mlane_run(3 * intervals[i] + 1000);
    scramble_fresh_counts();

    $display("phase: ALIGN_INTERVAL %0d, active lane %0d stuck on IDLE, B to A", intervals[i], lane);
    scramble_stick($sformatf("ALIGN_INTERVAL %0d", intervals[i]), BA, lane, 1'b1, -1, takeover);
    mlane_expect_maps("after the stuck lane", all & ~(8'(1) << lane), all & ~(8'(1) << lane),
                      MLANE_SETTLE_WAIT);
    mlane_run(2000);

    // The lane recovers and comes back as the hot spare
    u_link.stuck(BA, lane, 1'b0);
    mlane_expect_maps("lane back", all & ~(8'(1) << lane), all & ~(8'(1) << lane),
                      MLANE_SETTLE_WAIT);
    mlane_run(3000);
    mlane_check_counters(40);
    roles[lane] = MLANE_ROLE_HOT;
    roles[spare] = MLANE_ROLE_ACTIVE;
    spare = lane;
  end

  // Heavier load, so that the lane carries data, and an error on another active lane first
  env.cfg.gap_percent = 10;
  lane = (spare + 1) % LANES;
  scramble_fresh_counts();
  $display("phase: active lane %0d sticks on a data word during a recovery, B to A", lane);
  scramble_stick("stuck during a recovery", BA, lane, 1'b0, (spare + LANES - 1) % LANES, takeover);
  mlane_expect_maps("after the stuck lane", all & ~(8'(1) << lane), all & ~(8'(1) << lane),
                    MLANE_SETTLE_WAIT);
  mlane_run(2000);
  u_link.stuck(BA, lane, 1'b0);
  mlane_expect_maps("lane back", all & ~(8'(1) << lane), all & ~(8'(1) << lane),
                    MLANE_SETTLE_WAIT);
  mlane_run(3000);
  report_mismatches("stuck on IDLE");
  mlane_finish("stuck on IDLE", start, 40);
endtask
