// Deskew tests: bursts that remove an ALIGN pair, and one active lane with a later hot spare

localparam int DESKEW_RECOVERY_LIMIT = 234;
localparam int MLANE_ROLE_OFF = 3;

// Mask and value of the first word of an ALIGN pair (second-word bit clear)
localparam logic [31:0] DESKEW_FIRST_ALIGN_MASK = 32'h0080_0000;

// Data words that A sends on the watched lane, with their send times
bit deskew_sent_on = 1'b0;
int deskew_sent_lane;
logic [31:0] deskew_sent_word[$];
realtime deskew_sent_time[$];

always @(posedge link_clk) begin
  if (deskew_sent_on && phy_tx_k[END_A][deskew_sent_lane] == 4'b0000 &&
      !phy_tx_quiet[END_A][deskew_sent_lane] && !phy_pd[END_A][deskew_sent_lane]) begin
    deskew_sent_word.push_back(phy_tx_plain[END_A][deskew_sent_lane]);
    deskew_sent_time.push_back($realtime);
  end
end

// Arrival at B's AXI port of one payload word, found by its tag
bit deskew_tag_armed = 1'b0;
bit deskew_tag_seen;
logic [31:0] deskew_tag;
realtime deskew_tag_time;

always @(posedge user_clk[END_B]) begin
  if (deskew_tag_armed && !deskew_tag_seen) begin
    for (int v = 0; v < VCS; v++) begin
      if (rx_tvalid[END_B][v] && rx_tready[END_B][v]) begin
        for (int w = 0; w < LANES; w++) begin
          if (rx_tkeep[END_B][v][4*w] && rx_tdata[END_B][v][32*w+:32] == deskew_tag) begin
            deskew_tag_seen = 1'b1;
            deskew_tag_time = $realtime;
          end
        end
      end
    end
  end
end

function automatic string deskew_slip_name(input int slip);
  case (slip)
    1: return "PHY drops a word of the pair";
    2: return "PHY repeats a word of the pair";
    default: return "no elastic event";
  endcase
endfunction

// One burst from A to B, timed from the first damaged word at B's PHY port to a payload word at
// B's AXI port: the first that A sent on the lane after the target word, or with `resent` the
// first word of the first frame that A sends again after the damage (the first resent beat)
task automatic deskew_trial(input int lane, input word_kind_e kind, input logic [31:0] mask,
                            input logic [31:0] value, input int length, input int lead,
                            input int slip, input bit resent, output longint cycles,
                            output bit hit);
  realtime start;
  realtime damage_time;
  realtime hit_time;
  int index;
  wait_fault_idle(AB, lane);

  // Arm the burst and the watch of the lane's data words
  deskew_sent_word.delete();
  deskew_sent_time.delete();
  deskew_sent_lane = lane;
  deskew_sent_on   = 1'b1;
  u_link.burst(AB, lane, length, kind, 0, mask, value, lead, slip);
  run_link(3);
  start = now();
  hit   = 1'b1;
  while (!u_link.damage_seen[AB][lane]) begin
    if (link_cycles(start, now()) > 3000) begin
      u_link.cancel(AB, lane);
      run_link(128);
      hit = u_link.damage_seen[AB][lane];
      break;
    end
    run_link(1);
  end
  if (!hit) begin
    deskew_sent_on = 1'b0;
    return;
  end
  damage_time = u_link.damage_time[AB][lane];
  hit_time = u_link.hit_time[AB][lane];

  // Find the first data word sent after the target word
  index = -1;
  start = now();
  while (index < 0) begin
    foreach (deskew_sent_time[i]) begin
      if (deskew_sent_time[i] > hit_time) begin
        index = i;
        break;
      end
    end
    if (index >= 0) break;
    if (link_cycles(start, now()) > 1000) begin
      fail($sformatf("no data word on lane %0d within 1000 link cycles of the burst", lane));
      return;
    end
    run_link(1);
  end
  deskew_tag = deskew_sent_word[index];
  deskew_sent_on = 1'b0;

  // Take the first replayed frame instead, once it has ended at A
  if (resent) begin
    bit found;
    found = 1'b0;
    start = now();
    while (!found) begin
      foreach (env.link.frames[END_A][i]) begin
        if (env.link.frames[END_A][i].replay && env.link.frames[END_A][i].sof_time > damage_time) begin
          deskew_tag = env.link.frames[END_A][i].first_word;
          found = 1'b1;
          break;
        end
      end
      if (found) break;
      if (link_cycles(start, now()) > 1000) begin
        fail($sformatf("no frame sent again within 1000 link cycles of the burst on lane %0d", lane
             ));
        return;
      end
      run_link(1);
    end
  end

  // Wait for that word at B's AXI port
  deskew_tag_seen = 1'b0;
  deskew_tag_armed = 1'b1;
  start = now();
  while (!deskew_tag_seen) begin
    if (link_cycles(start, now()) > 5000) begin
      deskew_tag_armed = 1'b0;
      report_link_state();
      fail($sformatf("%s not delivered within 5000 link cycles", describe_tag(deskew_tag)));
      return;
    end
    run_link(1);
  end
  deskew_tag_armed = 1'b0;
  cycles = link_cycles(damage_time, deskew_tag_time);
  $display(
      "  lane %0d, burst of %0d from %0d words before the target, %s: %s%s delivered %0d link cycles after the damage",
      lane, length, lead, deskew_slip_name(slip), describe_tag(deskew_tag), pick(
      resent, " (first resent)", ""), cycles);
endtask

// Bursts of 2 to 4 words that cover both words of an ALIGN pair on each lane in turn, starting
// up to two words before the pair, with and without an elastic event on the damaged pair
task automatic test_mlane_pair_burst();
  longint cycles;
  longint worst[3];
  longint worst_all;
  string worst_case[3];
  int trials;
  int withdrawn;
  bit hit;
  realtime start;
  test_rng = new(env.cfg.seed, 32'h701);
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  raise_error_threshold();
  mlane_start_watch();
  start = now();
  env.cfg.packets[END_A][0] = -1;
  mlane_run(3000);
  mlane_measure_arrival(AB);
  trials = 0;
  withdrawn = 0;
  worst = '{0, 0, 0};
  worst_all = 0;
  for (int slip = 0; slip < 3; slip++) begin
    $display("phase: bursts over an ALIGN pair from A to B, %s", deskew_slip_name(slip));
    for (int lane = 0; lane < LANES; lane++) begin
      for (int lead = 0; lead <= 2; lead++) begin
        int length;
        length = test_rng.range(2 + lead, 4);
        deskew_trial(lane, KIND_ALIGN, DESKEW_FIRST_ALIGN_MASK, '0, length, lead, slip, 1'b0,
                     cycles, hit);
        if (!hit) begin
          withdrawn++;
          continue;
        end
        trials++;
        if (cycles > worst[slip]) begin
          worst[slip] = cycles;
          worst_case[slip] = $sformatf(
              "lane %0d at skew %0d, burst of %0d from %0d words before",
              lane,
              u_link.skew[AB][lane],
              length,
              lead
          );
        end
        // Undo the forced slip at a later pair, so the lane's delay stays in the elastic range
        if (slip != 0) u_link.slip_next_pair(AB, lane, 3 - slip);
        mlane_run(300 + test_rng.below(200));
      end
    end
    $display("  %s: worst %0d link cycles (%s), limit %0d", deskew_slip_name(slip), worst[slip],
             worst_case[slip], DESKEW_RECOVERY_LIMIT);
    if (worst[slip] > DESKEW_RECOVERY_LIMIT)
      env.mismatches.push_back($sformatf(
                               "%s: worst %0d link cycles (%s), limit %0d",
                               deskew_slip_name(
                                   slip
                               ),
                               worst[slip],
                               worst_case[slip],
                               DESKEW_RECOVERY_LIMIT
                               ));
    if (worst[slip] > worst_all) worst_all = worst[slip];
  end
  $display("pair bursts: %0d trials, worst %0d link cycles, limit %0d", trials, worst_all,
           DESKEW_RECOVERY_LIMIT);
  if (withdrawn > 0)
    env.mismatches.push_back($sformatf("%0d bursts found no ALIGN pair", withdrawn));
  report_mismatches("bursts over an ALIGN pair");
  mlane_finish("pair bursts", start, 2 * trials);
endtask

// One active lane with a hot spare, the other lanes off: a damaged SOF or a burst from a SOF on
// the active lane, timed to the first resent beat at B's AXI port
task automatic test_mlane_spare_lag();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  longint cycles;
  longint worst;
  string worst_case;
  int trials;
  bit hit;
  realtime start;
  if (LANES < 2) fail("mlane_spare_lag needs a hot spare");
  test_rng = new(env.cfg.seed, 32'h702);
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  raise_error_threshold();
  mlane_start_watch();
  mlane_default_table(roles, directions);
  roles[1] = MLANE_ROLE_HOT;
  for (int l = 2; l < LANES; l++) roles[l] = MLANE_ROLE_OFF;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane 0 active, lane 1 its hot spare, the others off");
  mlane_commit_expect("one active lane", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("one active lane", 8'b01, 8'b01, MLANE_SETTLE_WAIT);

  // A lane turned off may count a disconnect at the end that powers it down last
  for (int l = 2; l < LANES; l++) mlane_touched[l] = 1'b1;
  start = now();
  env.cfg.packets[END_A][0] = -1;
  mlane_run(3000);
  trials = 0;
  worst  = 0;
  for (int length = 1; length <= 4; length++) begin
    $display("phase: %0d damaged words from a SOF on lane 0", length);
    for (int i = 0; i < 6; i++) begin
      logic [31:0] first;
      first = i % 2 == 0 ? 32'h0000_4000 : 32'h0;
      deskew_trial(0, KIND_SOF, 32'h0000_4000, first, length, 0, 0, 1'b1, cycles, hit);
      if (!hit) fail("no SOF on lane 0 within 3000 link cycles");
      trials++;
      if (cycles > worst) begin
        worst = cycles;
        worst_case = $sformatf("%0d words from the SOF of a %s frame", length,
                               pick(i % 2 == 0, "first", "second"));
      end
      mlane_run(300 + test_rng.below(200));
    end
  end
  $display(
      "one active lane at %0d link cycles and its spare at %0d: %0d trials, worst %0d link cycles (%s), limit %0d",
      CHANNEL_LATENCY + u_link.skew[AB][0], CHANNEL_LATENCY + u_link.skew[AB][1], trials, worst,
      worst_case, DESKEW_RECOVERY_LIMIT);
  if (worst > DESKEW_RECOVERY_LIMIT)
    env.mismatches.push_back($sformatf(
                             "one active lane: worst %0d link cycles (%s), limit %0d",
                             worst,
                             worst_case,
                             DESKEW_RECOVERY_LIMIT
                             ));
  report_mismatches("one active lane with a hot spare");
  mlane_finish("one active lane", start, 2 * trials);
endtask
