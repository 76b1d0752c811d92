// Traffic tests: clean runs, credit and packet lengths

// Random traffic both ways on every VC, every counter stays zero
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

// Every length mod 4 and mod 4*LANES, then lengths around a full frame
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
