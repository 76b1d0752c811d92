// Multi-lane tests: striping, throughput, lane failures and lane-set changes

localparam int MLANE_ROLE_ACTIVE = 0;
localparam int MLANE_ROLE_HOT = 1;
localparam int MLANE_ROLE_COLD = 2;
localparam int MLANE_DIR_BOTH = 0;
localparam int MLANE_DIR_OUT = 1;
localparam int MLANE_DIR_IN = 2;
localparam int MLANE_COMMIT_PENDING = 1;
localparam int MLANE_COMMIT_DONE = 2;
localparam int MLANE_COMMIT_REFUSED = 3;
localparam int MLANE_TAKEOVER_LIMIT = 312;
localparam int MLANE_REINIT_LIMIT = 2343;
localparam int MLANE_COMMIT_WAIT = 8000;
localparam int MLANE_SETTLE_WAIT = 8000;
localparam int MLANE_DISAGREE_LIMIT = 2000;
localparam logic [11:0] MLANE_REG_VC_THRESHOLD = 12'h084;
localparam logic [11:0] MLANE_REG_LANE_TABLE = 12'h10C;
localparam logic [11:0] MLANE_REG_LANE_INTERVAL = 12'h110;

typedef struct {
  logic [7:0] tx_map;
  logic [7:0] rx_map;
  logic [7:0] active;
  bit up;
} mlane_status_t;

// Lane-set agreement watch
bit mlane_watch_on = 1'b0;
longint mlane_longest_disagreement = 0;
int mlane_watch_samples = 0;

// Send times of frame words, for finding the first beat sent after a failure
bit mlane_track_on = 1'b0;
realtime mlane_sent[ENDS][int unsigned];
realtime mlane_fail_time;
bit mlane_resume_armed[ENDS];
bit mlane_resume_seen[ENDS];
realtime mlane_resume_time[ENDS];
realtime mlane_resume_sent[ENDS];

// Lanes a test has failed, left out of the RX_ERROR comparison
logic [7:0] mlane_touched = '0;

// Lane state poll started with a failure
bit mlane_back_done;
bit mlane_back_ok;
realtime mlane_back_time;

// Link-down events, seen on o_irq with only the link-down status bit enabled
localparam logic [31:0] MLANE_IRQ_LINK_DOWN = 32'h0000_0010;
bit mlane_irq_on = 1'b0;
int mlane_link_downs[ENDS] = '{0, 0};
realtime mlane_link_down_at[ENDS];

task automatic mlane_irq_watch(input int end_id);
  while (mlane_irq_on) begin
    if (irq[end_id] === 1'b1) begin
      mlane_link_downs[end_id]++;
      mlane_link_down_at[end_id] = now();
      $display("  end %s: link down (IRQ_STATUS bit 4) seen at link cycle %0d", end_name(end_id),
               link_cycles(0, now()));
      apb_write(end_id, REG_IRQ_STATUS, MLANE_IRQ_LINK_DOWN);
      run_link(4);
    end else begin
      run_link(1);
    end
  end
endtask

task automatic mlane_start_irq_watch();
  for (int e = 0; e < ENDS; e++) begin
    apb_write(e, REG_IRQ_STATUS, 32'hFF);
    apb_write(e, REG_IRQ_ENABLE, MLANE_IRQ_LINK_DOWN);
  end
  mlane_irq_on = 1'b1;
  fork
    mlane_irq_watch(END_A);
    mlane_irq_watch(END_B);
  join_none
endtask

// Wait until LINK_STATUS shows the link up at both ends
task automatic mlane_wait_up(input string what);
  logic [31:0] status[ENDS];
  realtime start;
  start = now();
  forever begin
    for (int e = 0; e < ENDS; e++) apb_read(e, REG_LINK_STATUS, status[e]);
    if (status[END_A][24] && status[END_B][24]) break;
    if (link_cycles(start, now()) > MLANE_SETTLE_WAIT) begin
      report_link_state();
      fail($sformatf("%s: link not up at both ends within %0d link cycles", what, MLANE_SETTLE_WAIT));
    end
    run_link(16);
  end
endtask

// Note every data word sent on a lane that is not quiet
always @(posedge link_clk) begin
  if (mlane_track_on) begin
    for (int e = 0; e < ENDS; e++) begin
      for (int l = 0; l < LANES; l++) begin
        if (phy_tx_k[e][l] == 4'b0000 && phy_tx_quiet[e][l] == 1'b0 && phy_pd[e][l] == 1'b0)
          mlane_sent[e][int'(phy_tx_plain[e][l])] = $realtime;
      end
    end
  end
end

// Catch the first beat whose first word left the far end after the failure had reached the line
for (genvar e = 0; e < ENDS; e++) begin : gen_mlane_resume
  always @(posedge user_clk[e]) begin
    int unsigned tag;
    if (mlane_resume_armed[e] && !mlane_resume_seen[e]) begin
      for (int v = 0; v < VCS; v++) begin
        if (rx_tvalid[e][v] && rx_tready[e][v]) begin
          tag = int'(rx_tdata[e][v][31:0]);
          if (mlane_sent[1-e].exists(tag) &&
              mlane_sent[1-e][tag] >= mlane_fail_time - CHANNEL_LATENCY * LINK_PERIOD) begin
            mlane_resume_seen[e] = 1'b1;
            mlane_resume_time[e] = $realtime;
            mlane_resume_sent[e] = mlane_sent[1-e][tag];
          end
        end
      end
    end
  end
end

function automatic string mlane_map_text(input logic [7:0] map);
  string text;
  text = "";
  for (int l = LANES - 1; l >= 0; l--) text = {text, map[l] ? "1" : "0"};
  return text;
endfunction

task automatic mlane_status(input int end_id, output mlane_status_t status);
  logic [31:0] value;
  apb_read(end_id, REG_LINK_STATUS, value);
  status.active = value[7:0];
  status.tx_map = value[15:8];
  status.rx_map = value[23:16];
  status.up = value[24];
endtask

// Poll both ends and fail when their maps disagree for too long
task automatic mlane_watch();
  mlane_status_t a;
  mlane_status_t b;
  realtime since;
  bit apart;
  apart = 1'b0;
  while (mlane_watch_on) begin
    mlane_status(END_A, a);
    mlane_status(END_B, b);
    mlane_watch_samples++;
    if (a.tx_map != b.rx_map || b.tx_map != a.rx_map) begin
      if (!apart) since = now();
      apart = 1'b1;
      if (link_cycles(since, now()) > mlane_longest_disagreement)
        mlane_longest_disagreement = link_cycles(since, now());
      if (link_cycles(since, now()) > MLANE_DISAGREE_LIMIT)
        fail($sformatf(
             "lane sets disagree for %0d link cycles: A sends on %s and B receives on %s, B sends on %s and A receives on %s",
             link_cycles(
                 since, now()
             ),
             mlane_map_text(
                 a.tx_map
             ),
             mlane_map_text(
                 b.rx_map
             ),
             mlane_map_text(
                 b.tx_map
             ),
             mlane_map_text(
                 a.rx_map
             )
             ));
    end else begin
      apart = 1'b0;
    end
    run_link(64);
  end
endtask

task automatic mlane_start_watch();
  mlane_watch_on = 1'b1;
  fork
    mlane_watch();
  join_none
endtask

task automatic mlane_stop_watch();
  mlane_watch_on = 1'b0;
  run_link(200);
  $display("  lane-set watch: %0d samples, longest disagreement %0d link cycles",
           mlane_watch_samples, mlane_longest_disagreement);
endtask

// Wait until A sends on a_tx and receives on a_rx, and B mirrors both
task automatic mlane_expect_maps(input string what, input logic [7:0] a_tx, input logic [7:0] a_rx,
                                 input int max_cycles);
  mlane_status_t a;
  mlane_status_t b;
  realtime start;
  start = now();
  forever begin
    mlane_status(END_A, a);
    mlane_status(END_B, b);
    if (a.tx_map == a_tx && b.rx_map == a_tx && a.rx_map == a_rx && b.tx_map == a_rx) break;
    if (link_cycles(start, now()) > max_cycles) begin
      report_link_state();
      fail($sformatf(
           "%s: lane maps not reached within %0d link cycles, A sends on %s and receives on %s, B sends on %s and receives on %s, expected A %s and %s",
           what,
           max_cycles,
           mlane_map_text(
               a.tx_map
           ),
           mlane_map_text(
               a.rx_map
           ),
           mlane_map_text(
               b.tx_map
           ),
           mlane_map_text(
               b.rx_map
           ),
           mlane_map_text(
               a_tx
           ),
           mlane_map_text(
               a_rx
           )
           ));
      return;
    end
    run_link(16);
  end
  $display("  %s: A sends on %s and receives on %s, B mirrors it, after %0d link cycles", what,
           mlane_map_text(a_tx), mlane_map_text(a_rx), link_cycles(start, now()));
endtask

// Wait until the ends agree, A sends on a_tx and receives on either of two maps
task automatic mlane_wait_rejoin(input string what, input logic [7:0] a_tx,
                                 input logic [7:0] a_rx_one, input logic [7:0] a_rx_other);
  mlane_status_t a;
  mlane_status_t b;
  realtime start;
  start = now();
  forever begin
    mlane_status(END_A, a);
    mlane_status(END_B, b);
    if (a.tx_map == a_tx && b.rx_map == a_tx && b.tx_map == a.rx_map &&
        (a.rx_map == a_rx_one || a.rx_map == a_rx_other))
      break;
    if (link_cycles(start, now()) > MLANE_SETTLE_WAIT) begin
      report_link_state();
      fail($sformatf("%s: lane maps not reached within %0d link cycles", what, MLANE_SETTLE_WAIT));
      return;
    end
    run_link(16);
  end
  $display("  %s: A sends on %s and receives on %s, B mirrors it", what, mlane_map_text(
           a.tx_map), mlane_map_text(a.rx_map));
endtask

function automatic logic [31:0] mlane_lane_cfg(input int role, input int direction);
  return 32'((direction << 2) | role);
endfunction

// Write a whole role table at one end
task automatic mlane_write_table(input int end_id, input int roles[TB_MAX_LANES],
                                 input int directions[TB_MAX_LANES]);
  for (int l = 0; l < LANES; l++)
    apb_write(end_id, REG_LANE_CFG + 12'(4 * l), mlane_lane_cfg(roles[l], directions[l]));
endtask

// Commit at one end and wait for the outcome
task automatic mlane_commit(input int end_id, output int outcome, output longint cycles_taken);
  logic [31:0] status;
  realtime start;
  apb_write(end_id, REG_COMMIT, 1);
  start = now();
  do begin
    run_link(8);
    apb_read(end_id, REG_COMMIT_STATUS, status);
  end while (status[1:0] == 2'(MLANE_COMMIT_PENDING) && link_cycles(
      start, now()
  ) < MLANE_COMMIT_WAIT);
  outcome = int'(status[1:0]);
  cycles_taken = link_cycles(start, now());
endtask

function automatic string mlane_outcome_text(input int outcome);
  case (outcome)
    MLANE_COMMIT_PENDING: return "still pending";
    MLANE_COMMIT_DONE: return "done";
    MLANE_COMMIT_REFUSED: return "refused";
    default: return "none";
  endcase
endfunction

task automatic mlane_commit_expect(input string what, input int end_id, input int expected);
  int outcome;
  longint cycles_taken;
  mlane_commit(end_id, outcome, cycles_taken);
  $display("  %s: commit at %s %s after %0d link cycles", what, end_name(end_id),
           mlane_outcome_text(outcome), cycles_taken);
  if (outcome != expected)
    fail($sformatf(
         "%s: COMMIT_STATUS at %s is %s, expected %s",
         what,
         end_name(
             end_id
         ),
         mlane_outcome_text(
             outcome
         ),
         mlane_outcome_text(
             expected
         )
         ));
endtask

function automatic logic [7:0] mlane_mask(input int roles[TB_MAX_LANES], input int role);
  logic [7:0] mask;
  mask = '0;
  for (int l = 0; l < LANES; l++) if (roles[l] == role) mask[l] = 1'b1;
  return mask;
endfunction

// Default table: every lane active and bidirectional
task automatic mlane_default_table(output int roles[TB_MAX_LANES],
                                   output int directions[TB_MAX_LANES]);
  for (int l = 0; l < TB_MAX_LANES; l++) begin
    roles[l] = MLANE_ROLE_ACTIVE;
    directions[l] = MLANE_DIR_BOTH;
  end
endtask

// Bring the link up and make A the master, as the two ends' master bits must differ
task automatic mlane_bring_up();
  bring_up();
  apb_write(END_A, REG_LINK_CFG, {16'h0000, 8'(ALIGN_INTERVAL), 8'h01});
  mlane_commit_expect("master bit at A", END_A, MLANE_COMMIT_DONE);
endtask

// Make the backlogged VC 0 free to use the whole link, with babbling detection off
task automatic mlane_open_vc0();
  for (int e = 0; e < ENDS; e++) apb_write(e, MLANE_REG_VC_THRESHOLD, 0);
  commit_both(REG_VC_CFG, 32'h0000_FF00);
  $display("VC 0 at both ends: reservation 255/256, babbling threshold 0 (detection off)");
endtask

// Fail one lane direction and time the first beat sent after the failure
task automatic mlane_fail_lane(input string what, input int direction, input int lane,
                               input bit stuck, input int limit, output longint takeover,
                               output realtime fail_time, input bit poll_state = 1'b0,
                               input bit hold_down = 1'b0);
  int rx_end;
  rx_end = direction == AB ? END_B : END_A;
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  run_link(300);

  // Poll the lane state from before the failure, so a quick return is not missed
  mlane_back_done = 1'b0;
  if (poll_state) begin
    fork
      begin
        realtime back;
        bit ok;
        wait_lane_back(rx_end, lane, 20000, back, ok);
        mlane_back_time = back;
        mlane_back_ok = ok;
        mlane_back_done = 1'b1;
      end
    join_none
  end

  // A stuck lane freezes its receive port on a data word, so the lane-error rules see it
  if (stuck) begin
    do begin
      run_link(1);
      #1ps;
    end while (phy_rx_k[rx_end][lane] != 4'b0000 || phy_rx_lol[rx_end][lane]);
    u_link.stuck(direction, lane, 1'b1);
  end else begin
    u_link.lose_lock(direction, lane, 300);
  end
  run_link(1);
  fail_time = now();

  // Keep a lane that lost lock from coming back until the test releases it
  if (hold_down && !stuck) u_link.stuck(direction, lane, 1'b1);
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
  $display("  %s: %s on lane %0d %s at link cycle %0d, first new beat at %s after %0d link cycles%s",
           what, stuck ? "stuck lane" : "loss of lock", lane, direction == AB ? "A to B" : "B to A",
           link_cycles(0, fail_time), end_name(rx_end), takeover, limit > 0 ? $sformatf(
           ", limit %0d", limit) : "");
  if (limit > 0 && takeover > limit)
    env.mismatches.push_back($sformatf(
                             "%s: traffic resumed after %0d link cycles, limit %0d",
                             what,
                             takeover,
                             limit
                             ));
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
endtask

// Wait for the poll started with the failure, and time the lane's return
task automatic mlane_time_reinit(input string what, input int end_id, input int lane,
                                 input realtime lost_time, input int limit);
  realtime back;
  bit ok;
  while (!mlane_back_done) run_link(8);
  back = mlane_back_time;
  ok = mlane_back_ok;
  if (!ok) begin
    report_link_state();
    fail($sformatf("%s: lane %0d of %s not ACTIVE again", what, lane, end_name(end_id)));
  end
  $display("  %s: lane %0d of %s ACTIVE again %0d link cycles after the disconnect, limit %0d",
           what, lane, end_name(end_id), link_cycles(lost_time, back), limit);
  if (link_cycles(lost_time, back) > limit)
    env.mismatches.push_back($sformatf(
                             "%s: reinitialization took %0d link cycles, limit %0d",
                             what,
                             link_cycles(
                                 lost_time, back
                             ),
                             limit
                             ));
endtask

// Counters after lane failures: untouched lanes exact, nothing dropped, failed lanes printed
task automatic mlane_check_counters(input int retry_max);
  counters_t c;
  int direction;
  int reference;
  string name;
  for (int e = 0; e < ENDS; e++) begin
    name = end_name(e);
    direction = (e == END_B) ? AB : BA;
    read_counters(e, c);
    print_counters(e, c);
    for (int l = 0; l < LANES; l++) begin
      if (mlane_touched[l]) continue;
      reference = lane_errors[direction][l] - lane_error_base[direction][l];
      expect_equal($sformatf("end %s RX_ERROR[%0d]", name, l), c.rx_error[l], reference);
      expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", name, l), c.lane_disconnect[l], 0);
    end
    expect_range($sformatf("end %s RETRY", name), c.retry, 0, retry_max);
    expect_equal($sformatf("end %s EDAC_CORRECT", name), c.edac_correct, 0);
    expect_equal($sformatf("end %s EDAC_FAIL", name), c.edac_fail, 0);
    expect_equal($sformatf("end %s DROP_TX_RESET", name), c.drop_tx_reset, 0);
    expect_equal($sformatf("end %s DROP_RX_RESET", name), c.drop_rx_reset, 0);
    expect_equal($sformatf("end %s DROP_CONTINUATION", name), c.drop_continuation, 0);
    expect_equal($sformatf("end %s BABBLE", name), c.babble, 0);
  end
  report_mismatches("statistics");
endtask

// Random traffic both ways on every VC, without end
task automatic mlane_background_traffic(input int length_max, input int ready);
  env.cfg.length_min = 1;
  env.cfg.length_max = length_max;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = ready;
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
endtask

// Drain, then check delivery, credit and the lane-set watch
task automatic mlane_finish(input string what, input realtime start, input int retry_max);
  stop_traffic();
  wait_delivered(what);
  mlane_stop_watch();
  print_traffic(start);
  check_credit_returned();
  mlane_check_counters(retry_max);
endtask

// Run with traffic for a while under the AXI watchdog
task automatic mlane_run(input int cycles);
  note_progress();
  watchdog_armed = 1'b1;
  run_link(cycles);
  watchdog_armed = 1'b0;
endtask

function automatic void mlane_print_skew();
  string text;
  for (int d = 0; d < 2; d++) begin
    text = "";
    for (int l = 0; l < LANES; l++) text = {text, $sformatf(" %0d", u_link.skew[d][l])};
    $display("  skew %s in words, lane 0 first:%s", d == AB ? "A to B" : "B to A", text);
  end
endfunction

// Striping and deskew: random and multi-frame packets over skewed lanes
task automatic test_mlane_stripe();
  realtime start;
  int lost[ENDS];
  int packets;
  expected_t expected_a;
  expected_t expected_b;
  if (!$value$plusargs("PACKETS=%d", packets)) packets = 400 / VCS;
  env.cfg.gap_percent = 5;
  env.cfg.ready_percent = 80;
  env.cfg.random_keep = 1'b1;
  env.cfg.tuser_percent = 5;
  bring_up();
  mlane_print_skew();
  start = now();

  // Lengths across one to three frames
  env.cfg.length_min = 1;
  env.cfg.length_max = 3 * 4 * FRAME_WORDS + 4 * LANES;
  set_traffic(END_A, packets);
  set_traffic(END_B, packets);
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = 20;
  $display("phase: %0d packets per VC each way of 1 to %0d bytes, 5%% with tuser", packets,
           env.cfg.length_max);
  wait_delivered("random lengths");

  // Two frames and up to one row either side, so the last frame ends anywhere in a row
  env.cfg.length_min = 2 * 4 * FRAME_WORDS - 4 * LANES;
  env.cfg.length_max = 2 * 4 * FRAME_WORDS + 4 * LANES;
  env.cfg.tuser_percent = 0;
  set_traffic(END_A, env.sb.accepted[END_A][0] + 2 * 8 * LANES);
  set_traffic(END_B, env.sb.accepted[END_B][0] + 2 * 8 * LANES);
  $display("phase: lengths %0d to %0d bytes", env.cfg.length_min, env.cfg.length_max);
  wait_delivered("two-frame lengths");
  print_traffic(start);
  check_credit_returned();
  settle_broadcast(lost);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.bcast_drop = lost[END_B];
  expected_b.bcast_drop = lost[END_A];
  check_both(expected_a, expected_b);
endtask

// What holds a transmitting end back while the rate is measured
bit mlane_sample_on = 1'b0;
longint mlane_sample_cycles;
longint mlane_window_cycles;
longint mlane_credit_cycles;
longint mlane_rtt_sum;
int mlane_rtt_count;
int mlane_rtt_max;
longint mlane_user_cycles;
longint mlane_user_idle;
longint mlane_user_held;

// Count user cycles in which A's VC 0 source has nothing to offer or is held by the port
always @(posedge user_clk[END_A]) begin
  if (mlane_sample_on) begin
    mlane_user_cycles++;
    if (!tx_tvalid[END_A][0]) mlane_user_idle++;
    else if (!tx_tready[END_A][0]) mlane_user_held++;
  end
end

// Sample window, credit and ACK round trip of VC 0 from A, as the link monitor sees them. The
// monitor takes an ACK or FCT as known at A after the channel latency alone, without skew or
// A's own receive pipeline, so both limits look more open than they are.
task automatic mlane_sample_limits();
  realtime sof_time[SEQ_COUNT];
  int last_new;
  int last_ack;
  int outstanding;
  int headroom;
  int rtt;
  mlane_sample_cycles = 0;
  mlane_window_cycles = 0;
  mlane_credit_cycles = 0;
  mlane_rtt_sum = 0;
  mlane_rtt_count = 0;
  mlane_rtt_max = 0;
  mlane_user_cycles = 0;
  mlane_user_idle = 0;
  mlane_user_held = 0;
  last_new = env.link.next_new_seq[END_A];
  last_ack = env.link.last_ack[END_B];
  while (mlane_sample_on) begin
    run_link(1);

    // Time each new SOF and each ACK that moves
    if (env.link.next_new_seq[END_A] != last_new) begin
      sof_time[(env.link.next_new_seq[END_A]+SEQ_COUNT-1)%SEQ_COUNT] = now();
      last_new = env.link.next_new_seq[END_A];
    end
    if (env.link.last_ack[END_B] != last_ack) begin
      last_ack = env.link.last_ack[END_B];
      rtt = int'(link_cycles(sof_time[(last_ack+SEQ_COUNT-1)%SEQ_COUNT], now()));
      mlane_rtt_sum += rtt;
      mlane_rtt_count++;
      if (rtt > mlane_rtt_max) mlane_rtt_max = rtt;
    end

    // Count cycles with a full retry window or too little credit for a whole frame
    env.link.deliver_acks(END_A, now());
    outstanding = (env.link.next_new_seq[END_A] - env.link.known_ack[END_A] + SEQ_COUNT) % SEQ_COUNT;
    headroom = (env.link.known_limit[END_A][0] - env.link.charged[END_A][0] + CREDIT_MODULO) %
        CREDIT_MODULO;
    mlane_sample_cycles++;
    if (outstanding >= 16) mlane_window_cycles++;
    if (headroom < env.link.limit_rows(END_A) + 1) mlane_credit_cycles++;
  end
endtask

// Payload rate of a backlogged VC 0 over a window, in percent of the line rate
task automatic mlane_measure_rate(input int cycles, input bit both, output real rate[ENDS]);
  longint unsigned bytes_before[ENDS];
  int acks_before[ENDS];
  int fcts_before[ENDS];
  int nacks_before[ENDS];
  realtime start;
  longint window;
  for (int e = 0; e < ENDS; e++) begin
    bytes_before[e] = env.sb.bytes_delivered[e];
    acks_before[e] = env.link.acks[e];
    fcts_before[e] = env.link.fcts[e];
    nacks_before[e] = env.link.nacks[e];
  end
  start = now();
  mlane_sample_on = 1'b1;
  fork
    mlane_sample_limits();
  join_none
  for (int step = 0; step < 10; step++) begin
    mlane_run(cycles / 10);
    $display("  %0d%% of the window, A to B %0d bytes so far", 10 * (step + 1),
             env.sb.bytes_delivered[END_A] - bytes_before[END_A]);
  end
  mlane_sample_on = 1'b0;
  window = link_cycles(start, now());
  run_link(2);
  $display(
      "  A to B: ACK round trip from new SOF to the ACK that covers it %0d link cycles on average, %0d at most",
      mlane_rtt_count > 0 ? mlane_rtt_sum / mlane_rtt_count : 0, mlane_rtt_max);
  $display(
      "  with ACK and FCT counted at the channel latency alone, 16 frames unacknowledged in %0.1f%% of the window, VC 0 credit below a frame in %0.1f%%",
      100.0 * real'(mlane_window_cycles) / real'(mlane_sample_cycles),
      100.0 * real'(mlane_credit_cycles) / real'(mlane_sample_cycles));
  $display("  A's VC 0 transmit port: no beat offered in %0.1f%% of user cycles, beat held in %0.1f%%",
           100.0 * real'(mlane_user_idle) / real'(mlane_user_cycles),
           100.0 * real'(mlane_user_held) / real'(mlane_user_cycles));
  for (int e = 0; e < ENDS; e++) begin
    rate[e] = 100.0 * real'(env.sb.bytes_delivered[e] - bytes_before[e]) /
        (real'(window) * 4.0 * LANES);
    if (!both && e == END_B) continue;
    $display(
        "  %s to %s: %0.2f%% of the line rate over %0d link cycles, %0d frames at most unacknowledged",
        end_name(e), end_name(1 - e), rate[e], window, env.link.max_outstanding[e]);
    $display("    control words sent back by %s: %0d ACK, %0d FCT, %0d NACK, %0.2f%% of its lane slots",
             end_name(1 - e), env.link.acks[1-e] - acks_before[1-e],
             env.link.fcts[1-e] - fcts_before[1-e], env.link.nacks[1-e] - nacks_before[1-e],
             100.0 * real'(env.link.acks[1-e] - acks_before[1-e] + env.link.fcts[1-e] -
                           fcts_before[1-e] + env.link.nacks[1-e] - nacks_before[1-e]) /
                 (real'(window) * LANES));
  end
endtask

// Payload rate with one backlogged VC of 256-byte packets, one way and then both ways
task automatic test_mlane_throughput();
  int cycles;
  real rate[ENDS];
  longint unsigned corrections;
  realtime start;
  int directions;
  if (!$value$plusargs("WINDOW=%d", cycles)) cycles = 40000;
  if (!$value$plusargs("DIRECTIONS=%d", directions)) directions = 1;
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  clear_all_counters();
  start = now();

  if (directions != 3) begin
    $display("phase: A to B, VC 0 backlogged with 256-byte packets, %0d-cycle window", cycles);
    env.cfg.packets[END_A][0] = -1;
    mlane_run(3000);
    mlane_measure_rate(cycles, 1'b0, rate);
    if (rate[END_A] < 90.0)
      env.mismatches.push_back($sformatf(
                               "one way: payload %0.2f%% of the line rate, limit 90%%", rate[END_A]
                               ));
  end else begin
    $display("phase: both ways, VC 0 backlogged at each end with 256-byte packets, %0d-cycle window",
             cycles);
    env.cfg.packets[END_A][0] = -1;
    env.cfg.packets[END_B][0] = -1;
    mlane_run(3000);
    mlane_measure_rate(cycles, 1'b1, rate);
  end
  for (int e = 0; e < ENDS; e++)
    if (directions == 3 && rate[e] < 90.0)
      env.mismatches.push_back($sformatf(
                               "both ways: payload %s to %s %0.2f%% of the line rate, limit 90%%",
                               end_name(
                                   e
                               ),
                               end_name(
                                   1 - e
                               ),
                               rate[e]
                               ));

  // The run must have had clock correction, or the check means nothing
  corrections = 0;
  for (int d = 0; d < 2; d++)
    for (int l = 0; l < LANES; l++)
      corrections += u_link.stats[d][l].align_dropped + u_link.stats[d][l].align_repeated;
  $display("  clock correction: %0d ALIGN words dropped or repeated", corrections);
  if (corrections == 0) env.mismatches.push_back("no ALIGN word was dropped or repeated");
  report_mismatches("payload rate");
  finish_traffic("throughput", start);
  check_both(clean_expectation(), clean_expectation());
endtask

// Hot spare takes over from a lane that loses lock, then from a stuck lane
task automatic test_mlane_hot_spare();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  longint takeover;
  realtime fail_time;
  realtime start;
  logic [7:0] all;
  all = 8'((1 << LANES) - 1);
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_start_watch();
  start = now();

  // Highest lane as hot spare, committed at A alone
  mlane_default_table(roles, directions);
  roles[LANES-1] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d made a hot spare", LANES - 1);
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", all & ~(8'(1) << (LANES - 1)), all & ~(8'(1) << (LANES - 1)),
                    MLANE_SETTLE_WAIT);
  clear_all_counters();

  // VC 0 backlogged both ways, other VCs idle, so every frame spans every lane
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(3000);

  // Loss of lock on lane 1 from A to B; the lane comes back as a hot spare
  $display("phase: loss of lock on active lane 1, A to B");
  mlane_fail_lane("loss of lock", AB, 1, 1'b0, MLANE_TAKEOVER_LIMIT, takeover, fail_time, 1'b1);
  mlane_time_reinit("loss of lock", END_B, 1, fail_time, MLANE_REINIT_LIMIT);
  mlane_expect_maps("after loss of lock", all & ~8'b0010, all & ~8'b0010, MLANE_SETTLE_WAIT);
  mlane_run(3000);

  // Stuck lane 0 from B to A, lane 1 takes over
  $display("phase: stuck active lane 0, B to A");
  mlane_fail_lane("stuck lane", BA, 0, 1'b1, MLANE_TAKEOVER_LIMIT, takeover, fail_time);
  mlane_expect_maps("after stuck lane", all & ~8'b0001, all & ~8'b0001, MLANE_SETTLE_WAIT);
  mlane_run(3000);

  // The stuck lane recovers and comes back as a hot spare
  $display("phase: lane 0 released");
  u_link.stuck(BA, 0, 1'b0);
  mlane_expect_maps("lane 0 back", all & ~8'b0001, all & ~8'b0001, MLANE_SETTLE_WAIT);
  mlane_run(3000);
  report_mismatches("takeover");
  mlane_finish("hot spare", start, 40);
endtask

// Lanes fail one by one under traffic until one is left, then all come back
task automatic test_mlane_degrade();
  longint takeover;
  realtime fail_time;
  realtime start;
  logic [7:0] map;
  int order[3];
  int direction[3];
  order = '{3, 1, 0};
  direction = '{AB, BA, AB};
  mlane_bring_up();
  mlane_print_skew();
  mlane_start_watch();
  mlane_start_irq_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(3000);
  map = 8'((1 << LANES) - 1);

  foreach (order[i]) begin
    $display("phase: lane %0d stuck with %0d lanes active", order[i], $countones(map));
    mlane_fail_lane($sformatf("lane %0d stuck", order[i]), direction[i], order[i], 1'b1, 0,
                    takeover, fail_time);
    map[order[i]] = 1'b0;
    mlane_expect_maps($sformatf("lane %0d dropped", order[i]), map, map, MLANE_SETTLE_WAIT);
    mlane_run(4000);
  end

  // Release every lane: the set is below its committed size, so all rejoin with the link up
  $display("phase: every lane released");
  mlane_wait_up("before the rejoins");
  mlane_link_downs = '{0, 0};
  foreach (order[i]) u_link.stuck(direction[i], order[i], 1'b0);
  mlane_expect_maps("all lanes back", 8'((1 << LANES) - 1), 8'((1 << LANES) - 1),
                    MLANE_REINIT_LIMIT + MLANE_SETTLE_WAIT);
  mlane_run(4000);
  for (int e = 0; e < ENDS; e++)
    expect_equal($sformatf("link-down events at %s during the rejoins", end_name(e)),
                 mlane_link_downs[e], 0);
  report_mismatches("rejoins");
  mlane_irq_on = 1'b0;
  mlane_finish("degrade", start, 60);
endtask

// A cold spare is powered down, then promoted to active by one commit
task automatic test_mlane_cold_spare();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  realtime start;
  logic [7:0] all;
  bit down;
  all = 8'((1 << LANES) - 1);
  mlane_bring_up();
  mlane_start_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // Highest lane as cold spare
  mlane_default_table(roles, directions);
  roles[LANES-1] = MLANE_ROLE_COLD;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d made a cold spare from A", LANES - 1);
  mlane_commit_expect("cold spare", END_A, MLANE_COMMIT_DONE);
  mlane_touched[LANES-1] = 1'b1;
  mlane_expect_maps("cold spare", all & ~(8'(1) << (LANES - 1)), all & ~(8'(1) << (LANES - 1)),
                    MLANE_SETTLE_WAIT);
  run_link(500);
  down = phy_pd[END_A][LANES-1] && phy_pd[END_B][LANES-1];
  $display("  lane %0d powered down: A %0d, B %0d", LANES - 1, phy_pd[END_A][LANES-1],
           phy_pd[END_B][LANES-1]);
  if (!down) fail($sformatf("cold spare lane %0d is not powered down at both ends", LANES - 1));
  mlane_run(2000);

  // One commit promotes it to active
  roles[LANES-1] = MLANE_ROLE_ACTIVE;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d promoted to active by one commit at A", LANES - 1);
  mlane_commit_expect("promotion", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("promotion", all, all, MLANE_REINIT_LIMIT + MLANE_SETTLE_WAIT);
  mlane_run(2000);

  // The same from B, on lane 0
  mlane_default_table(roles, directions);
  roles[0] = MLANE_ROLE_COLD;
  mlane_write_table(END_B, roles, directions);
  $display("phase: lane 0 made a cold spare from B");
  mlane_commit_expect("cold spare from B", END_B, MLANE_COMMIT_DONE);
  mlane_touched[0] = 1'b1;
  mlane_expect_maps("cold spare from B", all & ~8'b0001, all & ~8'b0001, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  roles[0] = MLANE_ROLE_ACTIVE;
  mlane_write_table(END_B, roles, directions);
  $display("phase: lane 0 promoted to active by one commit at B");
  mlane_commit_expect("promotion from B", END_B, MLANE_COMMIT_DONE);
  mlane_expect_maps("promotion from B", all, all, MLANE_REINIT_LIMIT + MLANE_SETTLE_WAIT);
  mlane_run(2000);
  mlane_finish("cold spare", start, 20);
endtask

// A lane outbound only from A, its reinitialization, and a lane turned to receive
task automatic test_mlane_one_way();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  realtime start;
  realtime fail_time;
  longint takeover;
  logic [7:0] all;
  logic [7:0] top_lane;
  bit quiet;
  all = 8'((1 << LANES) - 1);
  top_lane = 8'(1) << (LANES - 1);
  mlane_bring_up();
  mlane_start_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // Highest lane outbound only at A, so inbound only at B
  mlane_default_table(roles, directions);
  directions[LANES-1] = MLANE_DIR_OUT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d outbound only from A", LANES - 1);
  mlane_commit_expect("one-way lane", END_A, MLANE_COMMIT_DONE);
  mlane_touched[LANES-1] = 1'b1;
  mlane_expect_maps("one-way lane", all, all & ~top_lane, MLANE_SETTLE_WAIT);
  mlane_run(1000);
  quiet = 1'b1;
  repeat (200) begin
    @(posedge link_clk);
    if (!phy_tx_quiet[END_B][LANES-1] && !phy_pd[END_B][LANES-1]) quiet = 1'b0;
  end
  $display("  B's transmitter on lane %0d %s", LANES - 1, quiet ? "quiet" : "not quiet");
  if (!quiet) fail($sformatf("B still sends on lane %0d, which is inbound only at B", LANES - 1));
  mlane_run(3000);

  // Loss of lock on the used direction: the lane reinitializes and rejoins one-way
  $display("phase: loss of lock on the one-way lane, A to B");
  mlane_fail_lane("one-way loss of lock", AB, LANES - 1, 1'b0, 0, takeover, fail_time, 1'b1);
  mlane_time_reinit("one-way lane", END_B, LANES - 1, fail_time, MLANE_REINIT_LIMIT);

  // The specification does not say whether a lane that rejoins keeps its committed direction
  mlane_wait_rejoin("one-way lane back", all, all & ~top_lane, all);
  mlane_run(3000);

  // Lane 0 turned to receive only at A, by one commit
  directions[0] = MLANE_DIR_IN;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane 0 inbound only at A");
  mlane_commit_expect("lane turned to receive", END_A, MLANE_COMMIT_DONE);
  mlane_touched[0] = 1'b1;
  mlane_expect_maps("lane turned to receive", all & ~8'b0001, all & ~top_lane, MLANE_SETTLE_WAIT);
  mlane_run(3000);

  // Back to both directions everywhere
  mlane_default_table(roles, directions);
  mlane_write_table(END_A, roles, directions);
  $display("phase: every lane both ways again");
  mlane_commit_expect("both ways", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("both ways", all, all, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  mlane_finish("one-way", start, 20);
endtask

// LSET header fields: byte 1 bits [1:0] give request, accept or refuse
localparam logic [31:0] MLANE_LSET_TYPE_MASK = 32'h0000_0300;
localparam logic [31:0] MLANE_LSET_REQUEST = 32'h0000_0100;
localparam logic [31:0] MLANE_LSET_ACCEPT = 32'h0000_0200;
localparam logic [31:0] MLANE_LSET_REFUSE = 32'h0000_0300;

// Arm one damaged word of a kind, narrowed by a mask, on every lane that is up in one direction
task automatic mlane_arm_kind(input int direction, input word_kind_e kind,
                              input logic [7:0] lanes_up, input logic [31:0] mask = '0,
                              input logic [31:0] value = '0);
  for (int l = 0; l < LANES; l++) begin
    if (!lanes_up[l]) continue;
    wait_fault_idle(direction, l);
    u_link.burst(direction, l, 1, kind, 0, mask, value);
  end
  run_link(3);
endtask

// Count the lanes the armed fault has hit, and withdraw the rest
task automatic mlane_disarm(input int direction, input logic [7:0] lanes_up, output int hit);
  hit = 0;
  for (int l = 0; l < LANES; l++) begin
    if (!lanes_up[l]) continue;
    if (u_link.damage_seen[direction][l]) hit++;
    else u_link.cancel(direction, l);
  end
  run_link(2);
endtask

// Every kind of LSET word damaged on every lane once during a change
task automatic test_mlane_lset_damage();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int roles_b[TB_MAX_LANES];
  int outcome[ENDS];
  longint cycles_taken[ENDS];
  realtime start;
  logic [7:0] all;
  logic [7:0] active;
  word_kind_e kinds[5] = '{KIND_LSET, KIND_LSET_ROLE, KIND_LSET_DIR, KIND_LSET_INTERVAL, KIND_LSET};
  int kind_direction[5] = '{AB, AB, AB, BA, BA};
  logic [31:0] kind_mask[5] = '{MLANE_LSET_TYPE_MASK, 32'h0, 32'h0, 32'h0, MLANE_LSET_TYPE_MASK};
  logic [31:0] kind_value[5] = '{MLANE_LSET_REQUEST, 32'h0, 32'h0, 32'h0, MLANE_LSET_ACCEPT};
  string kind_text[5] = '{"request header", "roles word", "directions word",
                          "accept's interval word", "accept"};
  int hit;
  int spare;
  int other;
  all = 8'((1 << LANES) - 1);
  spare = LANES - 1;
  other = LANES - 2;
  mlane_bring_up();
  mlane_start_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);
  mlane_default_table(roles, directions);
  roles[spare] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d made a hot spare", spare);
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  active = mlane_mask(roles, MLANE_ROLE_ACTIVE);
  mlane_expect_maps("hot spare", active, active, MLANE_SETTLE_WAIT);
  clear_all_counters();

  // Swap the two highest lanes from A, with one word of the exchange damaged on every lane
  foreach (kinds[k]) begin
    int swap;
    swap = roles[spare];
    roles[spare] = roles[other];
    roles[other] = swap;
    mlane_write_table(END_A, roles, directions);
    $display("phase: swap lanes %0d and %0d from A, %s damaged on every lane %s", other, spare,
             kind_text[k], kind_direction[k] == AB ? "A to B" : "B to A");
    mlane_arm_kind(kind_direction[k], kinds[k], all, kind_mask[k], kind_value[k]);
    mlane_commit_expect($sformatf("swap with the %s damaged", kind_text[k]), END_A,
                        MLANE_COMMIT_DONE);
    mlane_disarm(kind_direction[k], all, hit);
    $display("  %0d lanes carried a damaged %s", hit, kind_text[k]);
    if (hit == 0) fail($sformatf("no %s was damaged", kind_text[k]));
    active = mlane_mask(roles, MLANE_ROLE_ACTIVE);
    mlane_expect_maps("swap", active, active, MLANE_SETTLE_WAIT);
    mlane_run(1500);
  end

  // Both ends ask at once with A as master, and A's refusal of B's request is damaged
  $display("phase: both ends ask at once with A as master, A's refusal damaged on every lane");
  roles[spare] = MLANE_ROLE_HOT;
  roles[other] = MLANE_ROLE_ACTIVE;
  mlane_write_table(END_B, roles, directions);
  for (int e = 0; e < ENDS; e++) begin
    apb_write(e, REG_LINK_CFG, {16'h0000, 8'(ALIGN_INTERVAL), 7'd0, 1'(e == END_A)});
    mlane_commit_expect("master bit at A", e, MLANE_COMMIT_DONE);
  end
  active = mlane_mask(roles, MLANE_ROLE_ACTIVE);
  mlane_expect_maps("before the collision", active, active, MLANE_SETTLE_WAIT);
  roles_b = roles;
  roles_b[0] = MLANE_ROLE_HOT;
  roles_b[spare] = MLANE_ROLE_ACTIVE;
  roles[other] = MLANE_ROLE_HOT;
  roles[spare] = MLANE_ROLE_ACTIVE;
  mlane_write_table(END_A, roles, directions);
  mlane_write_table(END_B, roles_b, directions);
  mlane_arm_kind(AB, KIND_LSET, all, MLANE_LSET_TYPE_MASK, MLANE_LSET_REFUSE);
  fork
    mlane_commit(END_A, outcome[END_A], cycles_taken[END_A]);
    mlane_commit(END_B, outcome[END_B], cycles_taken[END_B]);
  join
  mlane_disarm(AB, all, hit);
  for (int e = 0; e < ENDS; e++)
    $display("  commit at %s %s after %0d link cycles", end_name(e), mlane_outcome_text(outcome[e]),
             cycles_taken[e]);
  $display("  %0d lanes carried a damaged refusal", hit);
  if (hit == 0) fail("A's refusal was never damaged");
  if (outcome[END_A] != MLANE_COMMIT_DONE || outcome[END_B] != MLANE_COMMIT_REFUSED)
    fail($sformatf(
         "commit at A %s and at B %s, expected A's done and B's refused",
         mlane_outcome_text(
             outcome[END_A]
         ),
         mlane_outcome_text(
             outcome[END_B]
         )
         ));
  active = mlane_mask(roles, MLANE_ROLE_ACTIVE);
  mlane_expect_maps("after the refusal", active, active, MLANE_SETTLE_WAIT);
  mlane_write_table(END_B, roles, directions);
  mlane_run(3000);
  mlane_finish("LSET damage", start, 20);
endtask

// A manual change from one end meets a lane failure seen at either end
task automatic test_mlane_fail_in_change();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  realtime start;
  logic [7:0] all;
  logic [7:0] expected;
  int outcome;
  int lsets_before;
  longint cycles_taken;
  realtime asked;
  all = 8'((1 << LANES) - 1);
  mlane_bring_up();
  mlane_start_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // Lane 3 hot spare, lanes 0 to 2 active
  mlane_default_table(roles, directions);
  roles[3] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", 8'b0111, 8'b0111, MLANE_SETTLE_WAIT);
  mlane_run(2000);

  // A asks to swap lanes 2 and 3 and lane 0 sticks from A to B as the request goes out
  $display("phase: A swaps lanes 2 and 3 while lane 0 fails from A to B");
  roles[2] = MLANE_ROLE_HOT;
  roles[3] = MLANE_ROLE_ACTIVE;
  mlane_write_table(END_A, roles, directions);
  lsets_before = env.link.lsets[END_A];
  asked = now();
  fork
    mlane_commit(END_A, outcome, cycles_taken);
    begin
      while (env.link.lsets[END_A] == lsets_before && link_cycles(asked, now()) < MLANE_COMMIT_WAIT)
        run_link(1);
      u_link.stuck(AB, 0, 1'b1);
      mlane_touched[0] = 1'b1;
    end
  join
  $display("  A's commit %s after %0d link cycles", mlane_outcome_text(outcome), cycles_taken);
  if (outcome != MLANE_COMMIT_DONE && outcome != MLANE_COMMIT_REFUSED)
    fail($sformatf("A's commit ended %s", mlane_outcome_text(outcome)));

  // Either way lane 0 is replaced by the lowest hot spare, which leaves lanes 1 to 3
  mlane_expect_maps("manual change and failure", 8'b1110, 8'b1110, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  u_link.stuck(AB, 0, 1'b0);
  $display("phase: lane 0 released, back as a hot spare");
  run_link(MLANE_REINIT_LIMIT);
  mlane_expect_maps("lane 0 back", 8'b1110, 8'b1110, MLANE_SETTLE_WAIT);
  mlane_run(2000);

  // B asks to swap lanes 0 and 3 and lane 1 sticks from A to B, which B itself sees
  $display("phase: B swaps lanes 0 and 3 while lane 1 fails from A to B");
  roles[0] = MLANE_ROLE_ACTIVE;
  roles[1] = MLANE_ROLE_ACTIVE;
  roles[2] = MLANE_ROLE_ACTIVE;
  roles[3] = MLANE_ROLE_HOT;
  mlane_write_table(END_B, roles, directions);
  lsets_before = env.link.lsets[END_B];
  asked = now();
  fork
    mlane_commit(END_B, outcome, cycles_taken);
    begin
      while (env.link.lsets[END_B] == lsets_before && link_cycles(asked, now()) < MLANE_COMMIT_WAIT)
        run_link(1);
      u_link.stuck(AB, 1, 1'b1);
      mlane_touched[1] = 1'b1;
    end
  join
  $display("  B's commit %s after %0d link cycles", mlane_outcome_text(outcome), cycles_taken);
  if (outcome != MLANE_COMMIT_DONE && outcome != MLANE_COMMIT_REFUSED)
    fail($sformatf("B's commit ended %s", mlane_outcome_text(outcome)));

  // Done: lanes 0 to 2 with lane 1 replaced by 3. Refused: lanes 1 to 3 with 1 replaced by 0.
  expected = 8'b1101;
  mlane_expect_maps("second manual change and failure", expected, expected, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  u_link.stuck(AB, 1, 1'b0);
  run_link(MLANE_REINIT_LIMIT);
  mlane_expect_maps("lane 1 back", expected, expected, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  mlane_finish("failure during a change", start, 40);
endtask

// Manual changes committed at both ends in the same cycle, settled by the master bit
task automatic test_mlane_manual_both();
  int roles_a[TB_MAX_LANES];
  int roles_b[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int outcome[ENDS];
  longint cycles_taken[ENDS];
  realtime start;
  mlane_bring_up();
  mlane_start_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // Lane 3 hot spare
  mlane_default_table(roles_a, directions);
  roles_a[3] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles_a, directions);
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", 8'b0111, 8'b0111, MLANE_SETTLE_WAIT);
  mlane_write_table(END_B, roles_a, directions);

  for (int round = 0; round < 2; round++) begin
    int master;
    int winner;
    master = round == 0 ? END_A : END_B;
    winner = master;

    // Master bit at one end only, committed without a lane change
    for (int e = 0; e < ENDS; e++) begin
      apb_write(e, REG_LINK_CFG, {16'h0000, 8'(ALIGN_INTERVAL), 7'd0, 1'(e == master)});
      mlane_commit_expect($sformatf("master bit at %s", end_name(master)), e, MLANE_COMMIT_DONE);
    end
    mlane_run(1000);

    // A wants lane 3 for lane 2, B wants lane 3 for lane 1
    mlane_default_table(roles_a, directions);
    mlane_default_table(roles_b, directions);
    roles_a[2] = MLANE_ROLE_HOT;
    roles_b[1] = MLANE_ROLE_HOT;
    mlane_write_table(END_A, roles_a, directions);
    mlane_write_table(END_B, roles_b, directions);
    $display("phase: both ends commit at once, master %s", end_name(master));
    fork
      mlane_commit(END_A, outcome[END_A], cycles_taken[END_A]);
      mlane_commit(END_B, outcome[END_B], cycles_taken[END_B]);
    join
    for (int e = 0; e < ENDS; e++)
      $display("  commit at %s %s after %0d link cycles", end_name(e), mlane_outcome_text(
               outcome[e]), cycles_taken[e]);
    if (outcome[winner] != MLANE_COMMIT_DONE || outcome[1-winner] != MLANE_COMMIT_REFUSED)
      fail($sformatf(
           "master %s: commit at A %s and at B %s, expected the master's done and the other refused",
           end_name(
               master
           ),
           mlane_outcome_text(
               outcome[END_A]
           ),
           mlane_outcome_text(
               outcome[END_B]
           )
           ));
    if (winner == END_A) begin
      mlane_expect_maps("master's table", mlane_mask(roles_a, MLANE_ROLE_ACTIVE), mlane_mask(
                        roles_a, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
      mlane_write_table(END_B, roles_a, directions);
    end else begin
      mlane_expect_maps("master's table", mlane_mask(roles_b, MLANE_ROLE_ACTIVE), mlane_mask(
                        roles_b, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
      mlane_write_table(END_A, roles_b, directions);
    end
    mlane_run(2000);

    // Back to lane 3 as the spare, from the master
    mlane_default_table(roles_a, directions);
    roles_a[3] = MLANE_ROLE_HOT;
    mlane_write_table(END_A, roles_a, directions);
    mlane_write_table(END_B, roles_a, directions);
    mlane_commit_expect("lane 3 spare again", master, MLANE_COMMIT_DONE);
    mlane_expect_maps("lane 3 spare again", 8'b0111, 8'b0111, MLANE_SETTLE_WAIT);
  end
  mlane_finish("manual changes from both ends", start, 20);
endtask

// LSET requests seen at the transmit ports, for the tie-breaks that use the tag
bit mlane_capture_on = 1'b0;
bit mlane_request_seen[ENDS];
logic [7:0] mlane_request_tag[ENDS];
bit mlane_request_automatic[ENDS];

// Note the first request each end sends while the capture is on
always @(posedge link_clk) begin
  logic [31:0] word;
  if (mlane_capture_on) begin
    for (int e = 0; e < ENDS; e++) begin
      for (int l = 0; l < LANES; l++) begin
        word = phy_tx_data[e][l];
        if (mlane_request_seen[e] || phy_tx_quiet[e][l] || phy_pd[e][l]) continue;
        if (phy_tx_k[e][l] == 4'b0001 && word[7:0] == 8'h9C && word[9:8] == 2'd1 &&
            crc8(word) == word[31:24]) begin
          mlane_request_seen[e] = 1'b1;
          mlane_request_tag[e] = word[23:16];
          mlane_request_automatic[e] = word[10];
        end
      end
    end
  end
end

function automatic string mlane_request_kind(input int end_id);
  string kind;
  kind = mlane_request_automatic[end_id] ? "automatic" : "manual";
  return kind;
endfunction

task automatic mlane_start_capture();
  for (int e = 0; e < ENDS; e++) mlane_request_seen[e] = 1'b0;
  mlane_capture_on = 1'b1;
endtask

// A table as one number: roles above directions, lane 0 lowest, lanes past LANES off
function automatic logic [31:0] mlane_table_value(input int roles[TB_MAX_LANES],
                                                  input int directions[TB_MAX_LANES]);
  logic [15:0] role_field;
  logic [15:0] direction_field;
  for (int l = 0; l < TB_MAX_LANES; l++) begin
    role_field[2*l+:2] = l < LANES ? 2'(roles[l]) : 2'd3;
    direction_field[2*l+:2] = l < LANES && roles[l] == MLANE_ROLE_ACTIVE ? 2'(directions[l]) : 2'd0;
  end
  return {role_field, direction_field};
endfunction

// Compare LANE_TABLE at both ends with a table that is its own mirror image
task automatic mlane_check_tables(input string what, input int roles[TB_MAX_LANES],
                                  input int directions[TB_MAX_LANES]);
  logic [31:0] seen[ENDS];
  logic [31:0] expected;
  for (int l = 0; l < TB_MAX_LANES; l++) begin
    if (l >= LANES) expected[4*l+:4] = 4'h3;
    else if (roles[l] == MLANE_ROLE_ACTIVE) expected[4*l+:4] = 4'((directions[l] << 2) | roles[l]);
    else expected[4*l+:4] = 4'(roles[l]);
  end
  for (int e = 0; e < ENDS; e++) apb_read(e, MLANE_REG_LANE_TABLE, seen[e]);
  $display("  %s: LANE_TABLE A %08x, B %08x, expected %08x", what, seen[END_A], seen[END_B],
           expected);
  if (seen[END_A] != expected || seen[END_B] != expected)
    fail($sformatf(
         "%s: LANE_TABLE A %08x and B %08x, expected %08x at both ends",
         what,
         seen[END_A],
         seen[END_B],
         expected
         ));
endtask

// Both ends commit at once with equal master bits, and the table and tag rules pick the outcome
task automatic mlane_collide(input string what, input int roles_a[TB_MAX_LANES],
                             input int roles_b[TB_MAX_LANES], inout int in_force[TB_MAX_LANES]);
  int directions[TB_MAX_LANES];
  int unused[TB_MAX_LANES];
  int outcome[ENDS];
  int expected[ENDS];
  longint cycles_taken[ENDS];
  logic [31:0] table_value[ENDS];
  int winner;
  logic [7:0] active;
  mlane_default_table(unused, directions);
  mlane_write_table(END_A, roles_a, directions);
  mlane_write_table(END_B, roles_b, directions);
  table_value[END_A] = mlane_table_value(roles_a, directions);
  table_value[END_B] = mlane_table_value(roles_b, directions);
  $display("phase: %s, both ends commit at once with master bits 0", what);
  mlane_start_capture();
  fork
    mlane_commit(END_A, outcome[END_A], cycles_taken[END_A]);
    mlane_commit(END_B, outcome[END_B], cycles_taken[END_B]);
  join
  mlane_capture_on = 1'b0;
  for (int e = 0; e < ENDS; e++) begin
    if (!mlane_request_seen[e]) begin
      fail($sformatf("%s: no LSET request seen from %s", what, end_name(e)));
      return;
    end
    $display("  %s asked for table %08x with tag %02x, %s", end_name(e), table_value[e],
             mlane_request_tag[e], mlane_request_kind(e));
  end

  // Lower table first, then lower tag, and a full tie of manual requests refuses both
  if (table_value[END_A] != table_value[END_B])
    winner = table_value[END_A] < table_value[END_B] ? END_A : END_B;
  else if (mlane_request_tag[END_A] != mlane_request_tag[END_B])
    winner = mlane_request_tag[END_A] < mlane_request_tag[END_B] ? END_A : END_B;
  else winner = -1;
  for (int e = 0; e < ENDS; e++) begin
    expected[e] = e == winner ? MLANE_COMMIT_DONE : MLANE_COMMIT_REFUSED;
    $display("  commit at %s %s after %0d link cycles, expected %s", end_name(e),
             mlane_outcome_text(outcome[e]), cycles_taken[e], mlane_outcome_text(expected[e]));
  end
  if (outcome[END_A] != expected[END_A] || outcome[END_B] != expected[END_B])
    fail($sformatf(
         "%s: commit at A %s and at B %s, expected A %s and B %s",
         what,
         mlane_outcome_text(
             outcome[END_A]
         ),
         mlane_outcome_text(
             outcome[END_B]
         ),
         mlane_outcome_text(
             expected[END_A]
         ),
         mlane_outcome_text(
             expected[END_B]
         )
         ));
  if (winner == END_A) in_force = roles_a;
  else if (winner == END_B) in_force = roles_b;
  active = mlane_mask(in_force, MLANE_ROLE_ACTIVE);
  mlane_expect_maps(what, active, active, MLANE_SETTLE_WAIT);
  mlane_check_tables(what, in_force, directions);

  // Keep LANE_CFG at both ends equal to the table in force
  mlane_write_table(END_A, in_force, directions);
  mlane_write_table(END_B, in_force, directions);
endtask

// Fail one lane in both directions at once
task automatic mlane_fail_both_ways(input int lane);
  u_link.lose_lock(AB, lane, 300);
  u_link.lose_lock(BA, lane, 300);
  mlane_touched[lane] = 1'b1;
endtask

// Equal master bits: ties settled by the lower table and then the lower tag, with lane failures
task automatic test_mlane_equal_masters();
  int roles[TB_MAX_LANES];
  int roles_a[TB_MAX_LANES];
  int roles_b[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int in_force[TB_MAX_LANES];
  int outcome[ENDS];
  longint cycles_taken[ENDS];
  int states[TB_MAX_LANES];
  realtime start;
  bring_up();
  mlane_start_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // Lane 3 hot spare, from A alone
  mlane_default_table(roles, directions);
  roles[3] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  mlane_write_table(END_B, roles, directions);
  $display("phase: lane 3 made a hot spare from A");
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", 8'b0111, 8'b0111, MLANE_SETTLE_WAIT);
  in_force = roles;
  mlane_check_tables("hot spare", in_force, directions);
  mlane_run(1000);

  // B's table is lower: lane 1 to the spare against lane 2
  mlane_default_table(roles_a, directions);
  mlane_default_table(roles_b, directions);
  roles_a[2] = MLANE_ROLE_HOT;
  roles_b[1] = MLANE_ROLE_HOT;
  mlane_collide("lower table at B", roles_a, roles_b, in_force);
  mlane_run(1500);

  // A's table is lower: lane 0 to the spare against lane 2
  mlane_default_table(roles_a, directions);
  mlane_default_table(roles_b, directions);
  roles_a[0] = MLANE_ROLE_HOT;
  roles_b[2] = MLANE_ROLE_HOT;
  mlane_collide("lower table at A", roles_a, roles_b, in_force);
  mlane_run(1500);

  // Equal tables: the tags decide
  mlane_default_table(roles_a, directions);
  roles_a[3] = MLANE_ROLE_HOT;
  mlane_collide("equal tables", roles_a, roles_a, in_force);
  mlane_run(1500);

  // Two changes from A alone move its tag on, then equal tables again
  for (int change = 0; change < 2; change++) begin
    mlane_default_table(roles, directions);
    roles[change+1] = MLANE_ROLE_HOT;
    mlane_write_table(END_A, roles, directions);
    mlane_write_table(END_B, roles, directions);
    $display("phase: change %0d from A alone", change + 1);
    mlane_commit_expect("change from A", END_A, MLANE_COMMIT_DONE);
    mlane_expect_maps("change from A", mlane_mask(roles, MLANE_ROLE_ACTIVE), mlane_mask(
                      roles, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
    in_force = roles;
    mlane_run(1000);
  end
  mlane_collide("equal tables after changes from A", roles_a, roles_a, in_force);
  if (mlane_request_tag[END_A] == mlane_request_tag[END_B])
    $display("  the two requests carried the same tag, so the lower-tag rule was not reached");
  mlane_run(1500);

  // Lane 3 the spare again, from A alone, which is done at once if it is in force already
  mlane_default_table(roles, directions);
  roles[3] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  mlane_write_table(END_B, roles, directions);
  mlane_commit_expect("lane 3 spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("lane 3 spare", 8'b0111, 8'b0111, MLANE_SETTLE_WAIT);
  mlane_run(1500);

  // Lane 1 fails both ways: both ends ask to replace it with lane 3
  $display("phase: lane 1 loses lock in both directions");
  mlane_start_capture();
  mlane_fail_both_ways(1);
  mlane_expect_maps("lane 1 replaced", 8'b1101, 8'b1101, MLANE_SETTLE_WAIT);
  mlane_capture_on = 1'b0;
  for (int e = 0; e < ENDS; e++)
    if (mlane_request_seen[e])
      $display("  %s asked with tag %02x, %s", end_name(e), mlane_request_tag[e],
               mlane_request_kind(e));
  run_link(MLANE_REINIT_LIMIT);
  for (int e = 0; e < ENDS; e++) begin
    lane_states(e, states);
    if (states[1] != LANE_STATE_ACTIVE)
      fail($sformatf("lane 1 of %s not ACTIVE again (state %0d)", end_name(e), states[1]));
  end
  mlane_expect_maps("lane 1 back", 8'b1101, 8'b1101, MLANE_SETTLE_WAIT);
  mlane_default_table(in_force, directions);
  in_force[1] = MLANE_ROLE_HOT;
  mlane_check_tables("lane 1 back as the spare", in_force, directions);
  mlane_write_table(END_A, in_force, directions);
  mlane_write_table(END_B, in_force, directions);
  mlane_run(1500);

  // Lane 0 fails both ways as both ends commit. A's table is the lower, but B sees lane 0 down,
  // so B's commit is refused whatever comes first, and either way lane 1 replaces lane 0.
  mlane_default_table(roles_a, directions);
  mlane_default_table(roles_b, directions);
  roles_a[2] = MLANE_ROLE_HOT;
  roles_b[3] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles_a, directions);
  mlane_write_table(END_B, roles_b, directions);
  $display("phase: lane 0 loses lock in both directions as both ends commit");
  fork
    mlane_commit(END_A, outcome[END_A], cycles_taken[END_A]);
    mlane_commit(END_B, outcome[END_B], cycles_taken[END_B]);
    mlane_fail_both_ways(0);
  join
  for (int e = 0; e < ENDS; e++)
    $display("  commit at %s %s after %0d link cycles", end_name(e), mlane_outcome_text(
             outcome[e]), cycles_taken[e]);
  if (!(outcome[END_A] inside {MLANE_COMMIT_DONE, MLANE_COMMIT_REFUSED}) ||
      outcome[END_B] != MLANE_COMMIT_REFUSED)
    fail($sformatf(
         "commits during the failure: A %s and B %s, expected A done or refused and B refused",
         mlane_outcome_text(
             outcome[END_A]
         ),
         mlane_outcome_text(
             outcome[END_B]
         )
         ));
  mlane_expect_maps("lane 0 replaced", 8'b1110, 8'b1110, MLANE_SETTLE_WAIT);
  run_link(MLANE_REINIT_LIMIT);
  mlane_expect_maps("lane 0 back", 8'b1110, 8'b1110, MLANE_SETTLE_WAIT);
  mlane_default_table(in_force, directions);
  in_force[0] = MLANE_ROLE_HOT;
  mlane_check_tables("lane 0 back as the spare", in_force, directions);
  mlane_run(2000);
  mlane_finish("equal master bits", start, 40);
endtask

// LSET rows and ALIGN pairs seen at the transmit ports
localparam int MLANE_LSET_KIND_REQUEST = 1;
localparam int MLANE_LSET_KIND_ACCEPT = 2;
localparam int MLANE_LSET_KIND_REFUSE = 3;

typedef struct {
  realtime seen;
  int sender;
  int kind;
  bit automatic_bit;
  bit warm_up;
  logic [7:0] tag;
} mlane_lset_t;

bit mlane_log_on = 1'b0;
mlane_lset_t mlane_lsets[$];
realtime mlane_pair_time[ENDS];
realtime mlane_pair_before[ENDS];
logic [3:0] mlane_pair_tag[ENDS];
bit mlane_pair_new_tag[ENDS];
bit mlane_pair_switching[ENDS];
int mlane_pairs[ENDS] = '{0, 0};

// Regular pairs alone, which keep their pitch whatever switching pairs come between them
realtime mlane_regular_time[ENDS];
int mlane_regular_pairs[ENDS] = '{0, 0};

// Log one LSET header per row, and note where each ALIGN pair starts
always @(posedge link_clk) begin
  logic [31:0] word;
  bit lset_done;
  bit align_done;
  for (int e = 0; e < ENDS; e++) begin
    lset_done  = 1'b0;
    align_done = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (phy_tx_quiet[e][l] || phy_pd[e][l] || phy_tx_k[e][l] != 4'b0001) continue;
      word = phy_tx_data[e][l];
      if (crc8(word) != word[31:24]) continue;
      if (word[7:0] == 8'h9C && mlane_log_on && !lset_done) begin
        lset_done = 1'b1;
        mlane_lsets.push_back('{$realtime, e, int'(word[9:8]), word[10], word[12], word[23:16]});
      end
      if (word[7:0] == 8'h3C && !word[23] && !align_done) begin
        align_done = 1'b1;
        mlane_pair_before[e] = mlane_pair_time[e];
        mlane_pair_time[e] = $realtime;
        mlane_pair_new_tag[e] = mlane_pairs[e] > 0 && word[19:16] != mlane_pair_tag[e];
        mlane_pair_tag[e] = word[19:16];
        mlane_pair_switching[e] = word[22];
        mlane_pairs[e]++;
        if (!word[22]) begin
          mlane_regular_time[e] = $realtime;
          mlane_regular_pairs[e]++;
        end
      end
    end
  end
end

function automatic string mlane_lset_text(input mlane_lset_t lset);
  string kind;
  case (lset.kind)
    MLANE_LSET_KIND_REQUEST: kind = "request";
    MLANE_LSET_KIND_ACCEPT: kind = "accept";
    MLANE_LSET_KIND_REFUSE: kind = "refuse";
    default: kind = "invalid";
  endcase
  return $sformatf("%s %s%s%s tag %02x", end_name(lset.sender), pick(lset.automatic_bit,
                   "automatic ", ""), pick(lset.warm_up, "warm-up ", ""), kind, lset.tag);
endfunction

// Print the LSET exchange of a phase, one line per run of equal rows
function automatic void mlane_print_lsets();
  int copies;
  for (int i = 0; i < mlane_lsets.size(); i += copies) begin
    copies = 1;
    while (i + copies < mlane_lsets.size() && mlane_lsets[i+copies].sender == mlane_lsets[i].sender &&
           mlane_lsets[i+copies].kind == mlane_lsets[i].kind &&
           mlane_lsets[i+copies].tag == mlane_lsets[i].tag)
      copies++;
    $display("    LSET %s at link cycle %0d%s", mlane_lset_text(mlane_lsets[i]), link_cycles(
             0, mlane_lsets[i].seen), pick(copies > 1, $sformatf(", %0d rows", copies), ""));
  end
endfunction

// A refusal whose tag is that of an automatic request from the other end, other than the loser
// of a collision with an automatic request that the refusing end sent before
function automatic bit mlane_automatic_refused(output string text);
  bit collided;
  foreach (mlane_lsets[i]) begin
    if (mlane_lsets[i].kind != MLANE_LSET_KIND_REFUSE) continue;
    collided = 1'b0;
    for (int j = 0; j < i; j++)
    if (mlane_lsets[j].kind == MLANE_LSET_KIND_REQUEST && mlane_lsets[j].automatic_bit &&
        mlane_lsets[j].sender == mlane_lsets[i].sender)
      collided = 1'b1;
    if (collided) continue;
    foreach (mlane_lsets[j]) begin
      if (mlane_lsets[j].kind == MLANE_LSET_KIND_REQUEST && mlane_lsets[j].automatic_bit &&
          mlane_lsets[j].sender != mlane_lsets[i].sender && mlane_lsets[j].tag == mlane_lsets[i].tag)
      begin
        text = $sformatf("%s at link cycle %0d answers %s", mlane_lset_text(mlane_lsets[i]),
                         link_cycles(0, mlane_lsets[i].seen), mlane_lset_text(mlane_lsets[j]));
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// Answers of one kind with distinct tags, as repeats of a request get the same answer again
function automatic int mlane_count_lsets(input int kind);
  bit seen[ENDS][256];
  int count;
  count = 0;
  foreach (mlane_lsets[i]) begin
    if (mlane_lsets[i].kind != kind || seen[mlane_lsets[i].sender][mlane_lsets[i].tag]) continue;
    seen[mlane_lsets[i].sender][mlane_lsets[i].tag] = 1'b1;
    count++;
  end
  return count;
endfunction

// Open a phase: link up at both ends, counters, link-down events and the LSET log cleared
task automatic mlane_phase_begin(input string what);
  mlane_wait_up(what);
  clear_all_counters();
  mlane_link_downs = '{0, 0};
  mlane_lsets.delete();
  mlane_log_on = 1'b1;
endtask

// Close a phase in which no fault was injected: the link stayed up at both ends, nothing was
// replayed, and the lanes in `fresh` (back from a failure) counted no lane error
task automatic mlane_phase_check(input string what, input logic [7:0] fresh, input int accepts_min,
                                 input int accepts_max, input int retry_max = 0);
  counters_t c;
  int direction;
  int reference;
  string name;
  string text;
  int accepts;
  mlane_log_on = 1'b0;
  mlane_print_lsets();
  for (int e = 0; e < ENDS; e++) begin
    name = end_name(e);
    if (mlane_link_downs[e] != 0)
      env.mismatches.push_back($sformatf(
                               "link down at end %s %0d times, last at link cycle %0d",
                               name,
                               mlane_link_downs[e],
                               link_cycles(
                                   0, mlane_link_down_at[e]
                               )
                               ));
    direction = (e == END_B) ? AB : BA;
    read_counters(e, c);
    print_counters(e, c);
    for (int l = 0; l < LANES; l++) begin
      reference = fresh[l] ? 0 : lane_errors[direction][l] - lane_error_base[direction][l];
      expect_equal($sformatf("end %s RX_ERROR[%0d]", name, l), c.rx_error[l], reference);
      expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", name, l), c.lane_disconnect[l], 0);
    end
    expect_range($sformatf("end %s RETRY", name), c.retry, 0, retry_max);
    expect_equal($sformatf("end %s CRC8_ERR", name), c.crc8, 0);
    expect_equal($sformatf("end %s CRC16_ERR", name), c.crc16, 0);
  end
  if (mlane_automatic_refused(text)) env.mismatches.push_back({"automatic request refused: ", text});
  accepts = mlane_count_lsets(MLANE_LSET_KIND_ACCEPT);
  if (accepts < accepts_min || accepts > accepts_max)
    env.mismatches.push_back($sformatf(
                             "%0d LSET accepts, expected %0d to %0d", accepts, accepts_min, accepts_max
                             ));
  report_mismatches(what);
  $display("  %s: link up throughout at both ends, at most %0d replays, no lane error", what,
           retry_max);
endtask

// Wait until LANE_STATE shows one lane ACTIVE
task automatic mlane_wait_active(input int end_id, input int lane, input int max_cycles);
  int states[TB_MAX_LANES];
  realtime start;
  start = now();
  forever begin
    lane_states(end_id, states);
    if (states[lane] == LANE_STATE_ACTIVE) break;
    if (link_cycles(start, now()) > max_cycles) begin
      report_link_state();
      fail($sformatf("lane %0d of %s not ACTIVE within %0d link cycles", lane, end_name(end_id),
                     max_cycles));
    end
    run_link(8);
  end
endtask

// Fail one active lane under traffic, wait for the drop, then let it come back and rejoin
task automatic mlane_rejoin_round(input int lane, input int direction, input bit stuck);
  logic [7:0] all;
  logic [7:0] map;
  longint takeover;
  realtime fail_time;
  string what;
  all = 8'((1 << LANES) - 1);
  map = all & ~(8'(1) << lane);
  what = $sformatf("lane %0d %s %s", lane, pick(stuck, "stuck", "loses lock"), pick(
                   direction == AB, "from A to B", "from B to A"));
  $display("phase: %s with every lane active", what);
  mlane_fail_lane(what, direction, lane, stuck, 0, takeover, fail_time, 1'b0, 1'b1);
  mlane_expect_maps($sformatf("lane %0d dropped", lane), map, map, MLANE_SETTLE_WAIT);
  run_link(400);

  // The rejoin starts with the link up at both ends
  mlane_phase_begin(what);
  $display("  lane %0d released at link cycle %0d", lane, link_cycles(0, now()));
  u_link.stuck(direction, lane, 1'b0);
  mlane_expect_maps($sformatf("lane %0d rejoined", lane), all, all,
                    MLANE_REINIT_LIMIT + MLANE_SETTLE_WAIT);
  mlane_run(2000);
  // The transmitter replays from the oldest unacknowledged frame after an automatic switch
  mlane_phase_check($sformatf("rejoin of lane %0d", lane), map ^ all, 1, 2, 1);
endtask

// Failed lanes rejoin with the link kept up, then a hot spare takes over and comes back
task automatic test_mlane_rejoin();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  logic [7:0] all;
  logic [7:0] active;
  logic [7:0] map;
  longint takeover;
  realtime fail_time;
  realtime start;
  int spare;
  all = 8'((1 << LANES) - 1);
  spare = LANES - 1;
  mlane_bring_up();
  mlane_print_skew();
  mlane_start_watch();
  mlane_start_irq_watch();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // Every lane once, both directions, stuck and loss of lock
  for (int round = 0; round < LANES; round++)
    mlane_rejoin_round((3 * round + 1) % LANES, round % 2 == 0 ? AB : BA, (round / 2) % 2 == 0);

  // Highest lane as hot spare
  mlane_default_table(roles, directions);
  roles[spare] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d made a hot spare", spare);
  mlane_phase_begin("hot spare");
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  active = all & ~(8'(1) << spare);
  mlane_expect_maps("hot spare", active, active, MLANE_SETTLE_WAIT);
  mlane_run(1000);
  mlane_phase_check("hot spare made", '0, 1, 1);

  // Active lane 1 loses lock from B to A and the spare takes over: the failure may take each
  // end's link down once, and the switch must not take it down again
  $display("phase: active lane 1 loses lock from B to A, lane %0d takes over", spare);
  mlane_phase_begin("takeover");
  mlane_fail_lane("takeover", BA, 1, 1'b0, MLANE_TAKEOVER_LIMIT, takeover, fail_time, 1'b0, 1'b1);
  map = all & ~8'b0010;
  mlane_expect_maps("takeover", map, map, MLANE_SETTLE_WAIT);
  mlane_log_on = 1'b0;
  mlane_print_lsets();
  for (int e = 0; e < ENDS; e++) begin
    $display("  end %s: %0d link-down events during the takeover", end_name(e),
             mlane_link_downs[e]);
    if (mlane_link_downs[e] > 1)
      env.mismatches.push_back($sformatf(
                               "takeover: link down at end %s %0d times, at most once for the failure",
                               end_name(
                                   e
                               ),
                               mlane_link_downs[e]
                               ));
  end
  report_mismatches("takeover");

  // Lane 1 comes back as a hot spare, which needs no LSET
  mlane_phase_begin("lane 1 back as a hot spare");
  u_link.stuck(BA, 1, 1'b0);
  run_link(200);
  mlane_wait_active(END_A, 1, MLANE_REINIT_LIMIT);
  mlane_wait_active(END_B, 1, MLANE_REINIT_LIMIT);
  mlane_run(2000);
  mlane_expect_maps("lane 1 a hot spare", map, map, MLANE_SETTLE_WAIT);
  mlane_phase_check("lane 1 back as a hot spare", 8'b0010, 0, 0);

  // Both spares made active again by one commit from B
  mlane_default_table(roles, directions);
  mlane_write_table(END_B, roles, directions);
  $display("phase: every lane active again, committed at B");
  mlane_phase_begin("every lane active");
  mlane_commit_expect("every lane active", END_B, MLANE_COMMIT_DONE);
  mlane_expect_maps("every lane active", all, all, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  mlane_phase_check("every lane active", '0, 1, 1);
  mlane_irq_on = 1'b0;
  mlane_finish("rejoin", start, 40);
endtask

// Delivery gaps of VC 0 at each RX AXI port, and the first beat sent after a switch
bit mlane_gap_on = 1'b0;
realtime mlane_last_beat[ENDS];
longint mlane_longest_gap[ENDS];
realtime mlane_longest_gap_at[ENDS];
realtime mlane_switch_at[ENDS];
bit mlane_new_beat_armed[ENDS] = '{1'b0, 1'b0};
realtime mlane_new_beat_at[ENDS];

for (genvar e = 0; e < ENDS; e++) begin : gen_mlane_gap
  always @(posedge user_clk[e]) begin
    int unsigned tag;
    if (rx_tvalid[e][0] === 1'b1 && rx_tready[e][0] === 1'b1) begin
      if (mlane_gap_on && link_cycles(mlane_last_beat[e], $realtime) > mlane_longest_gap[e]) begin
        mlane_longest_gap[e] = link_cycles(mlane_last_beat[e], $realtime);
        mlane_longest_gap_at[e] = mlane_last_beat[e];
      end
      mlane_last_beat[e] = $realtime;
      tag = int'(rx_tdata[e][0][31:0]);
      if (mlane_new_beat_armed[e] && mlane_sent[1-e].exists(tag) &&
          mlane_sent[1-e][tag] > mlane_switch_at[1-e]) begin
        mlane_new_beat_armed[e] = 1'b0;
        mlane_new_beat_at[e] = $realtime;
      end
    end
  end
end

task automatic mlane_gap_start();
  for (int e = 0; e < ENDS; e++) begin
    mlane_longest_gap[e] = 0;
    mlane_last_beat[e]   = now();
  end
  mlane_gap_on = 1'b1;
endtask

// Longest gap of either end since the start, printed per end
task automatic mlane_gap_stop(input string what, output longint worst);
  mlane_gap_on = 1'b0;
  worst = 0;
  for (int e = 0; e < ENDS; e++) begin
    $display("  %s: longest gap of VC 0 at %s's RX port %0d link cycles, after the beat at link cycle %0d",
             what, end_name(e), mlane_longest_gap[e], link_cycles(0, mlane_longest_gap_at[e]));
    if (mlane_longest_gap[e] > worst) worst = mlane_longest_gap[e];
  end
endtask

localparam int MLANE_STALL_LIMIT = 156;

// Frame limit with a number of active lanes
function automatic int mlane_limit_words(input int active_lanes);
  int limit;
  limit = 32 * active_lanes < FRAME_WORDS ? 32 * active_lanes : FRAME_WORDS;
  return limit - limit % LANES;
endfunction
localparam int MLANE_GAP_WINDOW = 4000;

// One committed change that moves the frame limit, timed from the commit to the first beat
// sent after the switch, and its longest delivery gap less the longer baseline around it
task automatic mlane_limit_change(input string what, input int roles[TB_MAX_LANES],
                                  input logic [7:0] active, input longint baseline_before,
                                  output longint baseline_after, output longint stall);
  int directions[TB_MAX_LANES];
  int unused[TB_MAX_LANES];
  realtime commit_at;
  realtime switch_seen[ENDS];
  longint across;
  mlane_default_table(unused, directions);
  mlane_write_table(END_A, roles, directions);
  $display("phase: %s, committed at A", what);
  for (int e = 0; e < ENDS; e++) begin
    mlane_sent[e].delete();
    mlane_switch_at[e] = 0;
  end
  mlane_track_on = 1'b1;
  mlane_phase_begin(what);
  mlane_gap_start();
  commit_at = now();
  fork
    mlane_commit_expect(what, END_A, MLANE_COMMIT_DONE);

    // Take each end's first ALIGN pair with a new tag as its switch
    for (int e = 0; e < ENDS; e++) begin
      automatic int end_id = e;
      fork
        begin
          int pairs;
          pairs = mlane_pairs[end_id];
          while (!(mlane_pairs[end_id] != pairs && mlane_pair_new_tag[end_id]) &&
                 link_cycles(commit_at, now()) < MLANE_COMMIT_WAIT) begin
            pairs = mlane_pairs[end_id];
            run_link(1);
          end
          switch_seen[end_id] = mlane_pair_time[end_id];
          mlane_switch_at[end_id] = switch_seen[end_id];
          mlane_new_beat_armed[1-end_id] = 1'b1;
        end
      join_none
    end
  join
  mlane_expect_maps(what, active, active, MLANE_SETTLE_WAIT);
  while ((mlane_new_beat_armed[END_A] || mlane_new_beat_armed[END_B]) &&
         link_cycles(commit_at, now()) < MLANE_COMMIT_WAIT)
    run_link(1);
  for (int e = 0; e < ENDS; e++) begin
    if (mlane_new_beat_armed[e] || mlane_switch_at[1-e] == 0) begin
      mlane_new_beat_armed[e] = 1'b0;
      fail($sformatf("%s: no beat at %s sent after %s's switch", what, end_name(e), end_name(1 - e)));
    end
    $display("  %s: %s switched at link cycle %0d, %0d after the commit, first beat sent after it at %s's RX port %0d link cycles after the commit",
             what, end_name(1 - e), link_cycles(0, mlane_switch_at[1-e]), link_cycles(
             commit_at, mlane_switch_at[1-e]), end_name(e), link_cycles(commit_at,
                                                                         mlane_new_beat_at[e]));
  end
  mlane_run(MLANE_GAP_WINDOW);
  mlane_track_on = 1'b0;
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_gap_stop({what, ", across the change"}, across);
  mlane_phase_check(what, '0, 1, 1);

  // The baseline after the change, with the new lane set
  mlane_gap_start();
  mlane_run(MLANE_GAP_WINDOW);
  mlane_gap_stop({what, ", after it"}, baseline_after);
  stall = across - (baseline_before > baseline_after ? baseline_before : baseline_after);
  $display("  %s: stall %0d link cycles (gap %0d across, baselines %0d before and %0d after), limit %0d",
           what, stall, across, baseline_before, baseline_after, MLANE_STALL_LIMIT);
  if (stall > MLANE_STALL_LIMIT)
    env.mismatches.push_back($sformatf(
                             "%s: VC 0 stalled %0d link cycles, limit %0d",
                             what,
                             stall,
                             MLANE_STALL_LIMIT
                             ));
endtask

// Stall of a backlogged VC across lane-set switches that change the frame limit
task automatic test_mlane_limit_stall();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  longint baseline[3];
  longint stall;
  realtime start;
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_start_watch();
  mlane_start_irq_watch();
  start = now();
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(2000);

  // Lanes 0 and 1 active and the rest hot spares, so the limit is that of two lanes
  mlane_default_table(roles, directions);
  for (int l = 2; l < LANES; l++) roles[l] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lanes 0 and 1 active, limit %0d words", mlane_limit_words(2));
  mlane_commit_expect("two lanes", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("two lanes", 8'b0000_0011, 8'b0000_0011, MLANE_SETTLE_WAIT);
  mlane_run(2000);
  mlane_gap_start();
  mlane_run(MLANE_GAP_WINDOW);
  mlane_gap_stop("two lanes, no change", baseline[0]);

  // Two lanes to one lowers the limit, and back raises it
  roles[1] = MLANE_ROLE_HOT;
  $display("frame limit %0d words with one lane", mlane_limit_words(1));
  mlane_limit_change("lane 1 to hot spare", roles, 8'b0000_0001, baseline[0], baseline[1], stall);
  roles[1] = MLANE_ROLE_ACTIVE;
  mlane_limit_change("lane 1 active again", roles, 8'b0000_0011, baseline[1], baseline[2], stall);
  report_mismatches("stall");
  mlane_irq_on = 1'b0;
  mlane_finish("limit stall", start, 0);
endtask

// The joining lane at one end of the skew range and every other lane at the other, so that it
// trails the set from A to B and leads it from B to A
for (genvar l = 0; l < LANES; l++) begin : gen_mlane_join_skew
  initial begin
    int lane;
    if ($value$plusargs("JOIN_SKEW_LANE=%d", lane)) begin
      u_link.gen_lane[l].u_a_to_b.set_skew(l == lane ? MAX_SKEW : 0);
      u_link.gen_lane[l].u_b_to_a.set_skew(l == lane ? 0 : MAX_SKEW);
    end
  end
end

// Joining lane as seen at the transmit ports: when each end starts sending on it again after
// a restart, and where the ALIGN pairs on it start
int mlane_join_lane = -1;
bit mlane_join_down[ENDS];
bit mlane_join_up[ENDS];
longint mlane_join_up_at[ENDS];
longint mlane_join_pairs[ENDS][$];
bit mlane_join_sending[ENDS] = '{1'b0, 1'b0};
bit mlane_join_trace = 1'b0;

always @(posedge link_clk) begin
  logic [31:0] word;
  bit init_word;
  if (mlane_join_lane >= 0) begin
    for (int e = 0; e < ENDS; e++) begin
      word = phy_tx_data[e][mlane_join_lane];
      init_word = phy_tx_k[e][mlane_join_lane] == 4'b0001 && word[7:0] == 8'hBC && word[9:8] != 2'b00;
      if (phy_tx_quiet[e][mlane_join_lane] || phy_pd[e][mlane_join_lane] || init_word) begin
        if (mlane_join_trace && mlane_join_sending[e])
          $display("  lane %0d of %s stops sending at link cycle %0d", mlane_join_lane, end_name(e),
                   link_cycles(0, $realtime));
        mlane_join_sending[e] = 1'b0;
        mlane_join_down[e] = 1'b1;
      end else begin
        if (mlane_join_trace && !mlane_join_sending[e])
          $display("  lane %0d of %s sends again at link cycle %0d", mlane_join_lane, end_name(e),
                   link_cycles(0, $realtime));
        mlane_join_sending[e] = 1'b1;
        if (mlane_join_down[e] && !mlane_join_up[e]) begin
          mlane_join_up[e] = 1'b1;
          mlane_join_up_at[e] = link_cycles(0, $realtime);
        end
      end
      if (!phy_tx_quiet[e][mlane_join_lane] && phy_tx_k[e][mlane_join_lane] == 4'b0001 &&
          word[7:0] == 8'h3C && !word[23] && mlane_join_up[e])
        mlane_join_pairs[e].push_back(link_cycles(0, $realtime));
    end
  end
end

localparam int MLANE_PAIR_ROWS = ALIGN_INTERVAL + 2;
localparam int MLANE_JOIN_VARIANTS = 4;

// Sweep state: delays measured in earlier trials and the offsets reached
longint mlane_up_delay[ENDS];
longint mlane_trigger_delay[MLANE_JOIN_VARIANTS];
bit mlane_trigger_seen[MLANE_JOIN_VARIANTS];
longint mlane_trigger_delays[MLANE_JOIN_VARIANTS][$];

// The delay seen most often so far, the shorter one of a tie
function automatic longint mlane_common_delay(input int variant);
  int count[longint];
  longint best;
  foreach (mlane_trigger_delays[variant][i]) begin
    if (!count.exists(mlane_trigger_delays[variant][i])) count[mlane_trigger_delays[variant][i]] = 0;
    count[mlane_trigger_delays[variant][i]]++;
  end
  void'(count.first(best));
  foreach (count[delay]) if (count[delay] > count[best]) best = delay;
  return best;
endfunction
bit mlane_reached[MLANE_JOIN_VARIANTS][3][64];

// Aim correction in rows for each attempt at one offset: none for the first three, then one
// and two rows to either side in turn
function automatic int mlane_nudge(input int attempt);
  int steps[4] = '{1, -1, 2, -2};
  if (attempt < 3) return 0;
  return steps[(attempt - 3) % 4];
endfunction

function automatic string mlane_variant_text(input int variant);
  return $sformatf("%s switch from %s", pick(variant < 2, "manual", "automatic"), pick(
                   variant % 2 == 0, "A (lane trails at B)", "B (lane leads at A)"));
endfunction

function automatic longint mlane_cycle();
  return link_cycles(0, now());
endfunction

task automatic mlane_wait_cycle(input longint cycle);
  while (mlane_cycle() < cycle) run_link(1);
endtask

// The lowest lane of one role other than the joining lane
function automatic int mlane_lowest(input int roles[TB_MAX_LANES], input int role);
  for (int l = 0; l < LANES; l++) if (l != mlane_join_lane && roles[l] == role) return l;
  return -1;
endfunction

// Counters since the last clear: lanes in `failed` disconnected once at each end, none other
// did, lane errors only where the reference counts them, and replays up to a bound
task automatic mlane_join_counters(input string what, input logic [7:0] failed, input int retry_max);
  counters_t c;
  int direction;
  for (int e = 0; e < ENDS; e++) begin
    direction = (e == END_B) ? AB : BA;
    read_counters(e, c);
    for (int l = 0; l < LANES; l++) begin
      expect_equal($sformatf("%s: end %s RX_ERROR[%0d]", what, end_name(e), l), c.rx_error[l],
                   failed[l] || l == mlane_join_lane ? 0 :
                   lane_errors[direction][l] - lane_error_base[direction][l]);
      expect_equal($sformatf("%s: end %s LANE_DISCONNECT[%0d]", what, end_name(e), l),
                   c.lane_disconnect[l], failed[l] ? 1 : 0);
    end
    expect_range($sformatf("%s: end %s RETRY", what, end_name(e)), c.retry, 0, retry_max);
    expect_range($sformatf("%s: end %s CRC16_ERR", what, end_name(e)), c.crc16, 0,
                 retry_max > 0 ? 1 : 0);
    expect_equal($sformatf("%s: end %s CRC8_ERR", what, end_name(e)), c.crc8, 0);
  end
  clear_all_counters();
endtask

// Link-down events since the last call, from IRQ_STATUS bit 4, which is cleared
task automatic mlane_link_down_bits(output bit down[ENDS]);
  logic [31:0] value;
  for (int e = 0; e < ENDS; e++) begin
    apb_read(e, REG_IRQ_STATUS, value);
    down[e] = value[4];
    apb_write(e, REG_IRQ_STATUS, MLANE_IRQ_LINK_DOWN);
  end
endtask

int mlane_join_outcome;
bit mlane_join_committed;
string mlane_join_findings[$];

// One trial: restart the joining lane so that a chosen ALIGN pair of the far end is its first or
// second one, make a lane-set switch land a number of rows after that pair, then bring the
// joining lane into the active set and check that it carries data cleanly
task automatic mlane_join_trial(input int trial, input int variant, input int target_pair,
                                input int offset, inout int roles[TB_MAX_LANES]);
  int directions[TB_MAX_LANES];
  int switched[TB_MAX_LANES];
  int joined[TB_MAX_LANES];
  int tx;
  int rx;
  int direction;
  int arrival;
  int leaving;
  int spare;
  int pair_index;
  bit automatic_switch;
  bit ambiguous;
  bit down[ENDS];
  longint lead;
  longint last_pair;
  longint first_pair;
  longint lose_at;
  longint trigger_at;
  longint switch_at;
  longint regular_at;
  longint seen_offset;
  int pairs;
  int outcome;
  bit reached_new;
  longint cycles_taken;
  string what;
  logic [7:0] failed;
  tx = variant % 2 == 0 ? END_A : END_B;
  rx = 1 - tx;
  direction = tx == END_A ? AB : BA;
  automatic_switch = variant >= 2;
  arrival = CHANNEL_LATENCY + u_link.skew[direction][mlane_join_lane];
  mlane_default_table(switched, directions);
  leaving = mlane_lowest(roles, MLANE_ROLE_ACTIVE);
  spare = mlane_lowest(roles, MLANE_ROLE_HOT);
  switched = roles;
  switched[leaving] = MLANE_ROLE_HOT;
  switched[spare] = MLANE_ROLE_ACTIVE;
  what = $sformatf("trial %0d", trial);
  if (!automatic_switch) mlane_write_table(tx, switched, directions);
  clear_all_counters();
  mlane_link_down_bits(down);

  // Schedule the restart and the trigger from the regular pairs of the switching end
  lead = mlane_up_delay[tx] > mlane_up_delay[rx] - arrival ? mlane_up_delay[tx] :
      mlane_up_delay[rx] - arrival;
  last_pair = link_cycles(0, mlane_regular_time[tx]);
  first_pair = last_pair;
  do begin
    first_pair += MLANE_PAIR_ROWS;
    lose_at = first_pair - MLANE_PAIR_ROWS / 2 - lead;
    trigger_at = first_pair + MLANE_PAIR_ROWS * (target_pair - 1) + 2 + offset -
        mlane_trigger_delay[variant];
  end while (lose_at < mlane_cycle() + 8 || trigger_at < mlane_cycle() + 8);

  // Restart the joining lane, and trigger the switch
  for (int e = 0; e < ENDS; e++) begin
    mlane_join_down[e] = 1'b0;
    mlane_join_up[e] = 1'b0;
    mlane_join_pairs[e].delete();
  end
  mlane_join_committed = 1'b0;
  for (int step = 0; step < 2; step++) begin
    if ((step == 0) == (lose_at <= trigger_at)) begin
      mlane_wait_cycle(lose_at);
      u_link.lose_lock(AB, mlane_join_lane, 100);
    end else begin
      mlane_wait_cycle(trigger_at);
      pairs = mlane_pairs[tx];
      if (automatic_switch) begin
        u_link.lose_lock(direction, leaving, 100);
      end else begin
        fork
          begin
            longint unused;
            mlane_commit(tx, mlane_join_outcome, unused);
            mlane_join_committed = 1'b1;
          end
        join_none
      end
    end
  end

  // Find the switching pair and the place of the regular pair before it among the joining
  // lane's pairs at the receiving end
  while (!(mlane_pairs[tx] != pairs && mlane_pair_new_tag[tx])) begin
    pairs = mlane_pairs[tx];
    if (mlane_cycle() > trigger_at + MLANE_COMMIT_WAIT)
      fail($sformatf("%s: no switching ALIGN pair from %s", what, end_name(tx)));
    run_link(1);
  end
  switch_at = link_cycles(0, mlane_pair_time[tx]);
  regular_at = link_cycles(0, mlane_pair_before[tx]);
  seen_offset = switch_at - regular_at - 2;
  // Aim with the delay seen most often, because the delay from trial to trial takes a few
  // distinct values and an average lies between them
  mlane_trigger_delays[variant].push_back(switch_at - trigger_at);
  mlane_trigger_delay[variant] = mlane_common_delay(variant);
  mlane_trigger_seen[variant] = 1'b1;
  // Let both lanes settle
  mlane_expect_maps(what, mlane_mask(switched, MLANE_ROLE_ACTIVE), mlane_mask(
                    switched, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
  while (!(mlane_join_up[END_A] && mlane_join_up[END_B])) begin
    if (mlane_cycle() > lose_at + MLANE_REINIT_LIMIT)
      fail($sformatf("%s: lane %0d not sending again at both ends", what, mlane_join_lane));
    run_link(1);
  end
  pair_index = 0;
  ambiguous = 1'b0;
  foreach (mlane_join_pairs[tx][i]) begin
    if (mlane_join_pairs[tx][i] > regular_at) continue;
    if (mlane_join_pairs[tx][i] + arrival >= mlane_join_up_at[rx] - 3 &&
        mlane_join_pairs[tx][i] + arrival <= mlane_join_up_at[rx] + 3)
      ambiguous = 1'b1;
    if (mlane_join_pairs[tx][i] + arrival > mlane_join_up_at[rx]) pair_index++;
  end
  for (int e = 0; e < ENDS; e++)
    if (mlane_join_up[e]) mlane_up_delay[e] = mlane_join_up_at[e] - lose_at;
  reached_new = !ambiguous && pair_index > 0 && pair_index <= 2 && seen_offset > 0 &&
      seen_offset < 64 && !mlane_reached[variant][pair_index][seen_offset];
  if (reached_new) mlane_reached[variant][pair_index][seen_offset] = 1'b1;
  $display("  %s: %s %0d rows after the regular pair, which is pair %0d%s of lane %0d at %s (aimed at %0d rows after pair %0d; restart at link cycle %0d, trigger %0d, switch %0d)",
           what, mlane_variant_text(variant), seen_offset, pair_index, pick(ambiguous,
           " or next", ""), mlane_join_lane, end_name(rx), offset, target_pair, lose_at,
           trigger_at, switch_at);

  run_link(150);
  for (int e = 0; e < ENDS; e++) begin
    mlane_wait_active(e, mlane_join_lane, MLANE_REINIT_LIMIT);
    if (automatic_switch) mlane_wait_active(e, leaving, MLANE_REINIT_LIMIT);
  end
  while (!automatic_switch && !mlane_join_committed) run_link(8);
  if (!automatic_switch && mlane_join_outcome != MLANE_COMMIT_DONE)
    fail($sformatf("%s: commit at %s %s", what, end_name(tx), mlane_outcome_text(
                   mlane_join_outcome)));
  mlane_run(4 * MLANE_PAIR_ROWS);
  mlane_link_down_bits(down);
  for (int e = 0; e < ENDS; e++)
    if (!automatic_switch && down[e])
      env.mismatches.push_back($sformatf("%s: link down at %s", what, end_name(e)));
  failed = 8'(1) << mlane_join_lane;
  if (automatic_switch) failed |= 8'(1) << leaving;
  mlane_touched |= failed;
  // A takeover costs each end the replays of the failure's recovery and the replay after the
  // automatic switch. The specification gives no count, so four only catches a run of them.
  mlane_join_counters(what, failed, automatic_switch ? 4 : 0);
  roles = switched;

  // After a switch at an offset not reached before, the joining lane in the active set for a
  // while, then back to hot spare
  if (!reached_new) begin
    foreach (env.mismatches[i]) begin
      $display("  MISMATCH %s", env.mismatches[i]);
      mlane_join_findings.push_back(env.mismatches[i]);
    end
    env.mismatches.delete();
    return;
  end
  joined = roles;
  joined[mlane_join_lane] = MLANE_ROLE_ACTIVE;
  joined[mlane_lowest(roles, MLANE_ROLE_ACTIVE)] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, joined, directions);
  mlane_commit(END_A, outcome, cycles_taken);
  if (outcome == MLANE_COMMIT_DONE) begin
    mlane_expect_maps({what, ", joining lane active"}, mlane_mask(joined, MLANE_ROLE_ACTIVE),
                      mlane_mask(joined, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
  end else begin
    env.mismatches.push_back($sformatf("%s: the commit that makes lane %0d active %s", what,
                                       mlane_join_lane, mlane_outcome_text(outcome)));
  end
  mlane_run(10 * MLANE_PAIR_ROWS);
  mlane_write_table(END_A, roles, directions);
  mlane_commit_expect({what, ", joining lane hot again"}, END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps({what, ", joining lane hot again"}, mlane_mask(roles, MLANE_ROLE_ACTIVE),
                    mlane_mask(roles, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
  mlane_link_down_bits(down);
  for (int e = 0; e < ENDS; e++)
    if (down[e])
      env.mismatches.push_back($sformatf("%s, joining lane active: link down at %s", what,
                                         end_name(e)));
  mlane_join_counters({what, ", joining lane active"}, '0, 0);
  foreach (env.mismatches[i]) begin
    $display("  MISMATCH %s", env.mismatches[i]);
    mlane_join_findings.push_back(env.mismatches[i]);
  end
  env.mismatches.delete();
endtask

// Lane-set switches that land 1 to 20 rows after a regular ALIGN pair while a lane joins
task automatic test_mlane_join_switch();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int offsets;
  int tries;
  int trial;
  logic [3:0] variants;
  int attempts;
  int missing;
  realtime start;
  string text;
  if (!$value$plusargs("OFFSETS=%d", offsets)) offsets = 20;
  if (!$value$plusargs("TRIES=%d", tries)) tries = 60;
  if (!$value$plusargs("VARIANTS=%h", variants)) variants = 4'hF;
  if (!$value$plusargs("JOIN_SKEW_LANE=%d", mlane_join_lane))
    fail("mlane_join_switch needs +JOIN_SKEW_LANE");
  mlane_join_trace = $test$plusargs("LANE_TRACE");
  mlane_bring_up();
  mlane_print_skew();
  start = now();
  mlane_background_traffic(1100, 90);
  mlane_run(2000);

  // The lower half active and the rest hot spares, the joining lane among them
  mlane_default_table(roles, directions);
  for (int l = LANES / 2; l < LANES; l++) roles[l] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lanes 0 to %0d active, the others hot spares, lane %0d joins", LANES / 2 - 1,
           mlane_join_lane);
  mlane_commit_expect("half active", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("half active", mlane_mask(roles, MLANE_ROLE_ACTIVE), mlane_mask(
                    roles, MLANE_ROLE_ACTIVE), MLANE_SETTLE_WAIT);
  mlane_run(1000);

  // Delays from a restart of the joining lane until each end sends on it again
  for (int e = 0; e < ENDS; e++) begin
    mlane_join_down[e] = 1'b0;
    mlane_join_up[e]   = 1'b0;
  end
  trial = int'(mlane_cycle());
  u_link.lose_lock(AB, mlane_join_lane, 100);
  for (int e = 0; e < ENDS; e++) mlane_wait_active(e, mlane_join_lane, MLANE_REINIT_LIMIT);
  for (int e = 0; e < ENDS; e++) begin
    mlane_up_delay[e] = mlane_join_up_at[e] - trial;
    $display("  lane %0d restarted: %s sends on it again after %0d link cycles", mlane_join_lane,
             end_name(e), mlane_up_delay[e]);
  end
  mlane_run(1000);
  clear_all_counters();

  // Sweep the offset for each kind of switch, the trailing case at the first and second pair
  mlane_trigger_delay = '{250, 250, 70, 70};
  trial = 0;
  for (int variant = 0; variant < MLANE_JOIN_VARIANTS; variant++) begin
    if (!variants[variant]) continue;
    $display("phase: %s", mlane_variant_text(variant));
    for (int target_pair = 1; target_pair <= (variant % 2 == 0 ? 2 : 1); target_pair++) begin
      // Aim two rows past the last offset as well, so that it also gets the near misses. The
      // delay from trigger to switch varies from trial to trial, so an offset is aimed at again
      // until it is reached.
      for (int offset = 1; offset <= offsets + 2; offset++) begin
        attempts = 0;
        // Aim a row or two to either side on later attempts, so that an offset is still
        // reached when the delay in use is a row or two off for this position
        while (!mlane_reached[variant][target_pair][offset] &&
               attempts < (offset > offsets ? 2 : tries)) begin
          trial++;
          mlane_join_trial(trial, variant, target_pair, offset + mlane_nudge(attempts), roles);
          attempts++;
        end
        if (offset <= offsets)
          $display("  offset %0d at pair %0d: %s after %0d attempts", offset, target_pair, pick(
                   mlane_reached[variant][target_pair][offset], "reached", "NOT reached"),
                   attempts);
      end
    end
  end

  // Every offset must have been reached
  missing = 0;
  for (int variant = 0; variant < MLANE_JOIN_VARIANTS; variant++) begin
    if (!variants[variant]) continue;
    for (int target_pair = 1; target_pair <= (variant % 2 == 0 ? 2 : 1); target_pair++) begin
      text = "";
      for (int offset = 1; offset <= offsets; offset++)
        if (!mlane_reached[variant][target_pair][offset]) begin
          text = {text, $sformatf(" %0d", offset)};
          missing++;
        end
      $display("  %s at pair %0d of the joining lane: %s", mlane_variant_text(variant),
               target_pair, pick(text == "", "every offset reached", {"not reached:", text}));
    end
  end
  $display("  %0d trials, %0d mismatches", trial, mlane_join_findings.size());
  if (mlane_join_findings.size() > 0)
    fail($sformatf("%0d mismatches in %0d trials, the first: %s", mlane_join_findings.size(), trial,
                   mlane_join_findings[0]));
  if (missing > 0) fail($sformatf("%0d offsets not reached in %0d trials", missing, trial));
  mlane_finish("switch while a lane joins", start, 2 * trial);
endtask

localparam int MLANE_FAIL_LOCK = 0;
localparam int MLANE_FAIL_STUCK = 1;
localparam int MLANE_AIM_FRAME = 0;
localparam int MLANE_AIM_ALIGN = 1;
localparam int MLANE_AIM_LSET = 2;
localparam int MLANE_AIM_REPLAY = 3;
localparam int MLANE_AIM_WORD = 4;
localparam int MLANE_AIM_GROUPS = 5;
localparam int MLANE_ALIGN_AIMS = 9;
localparam int MLANE_LOCK_CYCLES = 300;
localparam int MLANE_FRAME_WORD_WAIT = 1000;


// Received words realigned to the sender's word boundary, as the far end's word alignment
// takes them, updated at every falling edge
logic [31:0] mlane_rx_word[ENDS][LANES];
logic [3:0] mlane_rx_k[ENDS][LANES];
logic [31:0] mlane_rx_last_data[ENDS][LANES];
logic [3:0] mlane_rx_last_k[ENDS][LANES];

always @(negedge link_clk) begin
  int shift;
  logic [63:0] data_pair;
  logic [7:0] k_pair;
  for (int e = 0; e < ENDS; e++) begin
    for (int l = 0; l < LANES; l++) begin
      shift = (4 - u_link.rotation[e == END_B ? AB : BA][l]) % 4;
      data_pair = {phy_rx_data[e][l], mlane_rx_last_data[e][l]} >> (8 * shift);
      k_pair = {phy_rx_k[e][l], mlane_rx_last_k[e][l]} >> shift;
      mlane_rx_word[e][l] = shift == 0 ? phy_rx_data[e][l] : data_pair[31:0];
      mlane_rx_k[e][l] = shift == 0 ? phy_rx_k[e][l] : k_pair[3:0];
      mlane_rx_last_data[e][l] = phy_rx_data[e][l];
      mlane_rx_last_k[e][l] = phy_rx_k[e][l];
    end
  end
end

// Switching ALIGN pairs of each end after the watch is armed
bit mlane_switch_watch = 1'b0;
longint mlane_switch_seen[ENDS][$];
int mlane_switch_pairs[ENDS];

always @(posedge link_clk) begin
  if (mlane_switch_watch) begin
    for (int e = 0; e < ENDS; e++) begin
      if (mlane_pairs[e] != mlane_switch_pairs[e]) begin
        mlane_switch_pairs[e] = mlane_pairs[e];
        if (mlane_pair_new_tag[e])
          mlane_switch_seen[e].push_back(link_cycles(0, mlane_pair_time[e]));
      end
    end
  end
end

task automatic mlane_arm_switch_watch();
  for (int e = 0; e < ENDS; e++) begin
    mlane_switch_seen[e].delete();
    mlane_switch_pairs[e] = mlane_pairs[e];
  end
  mlane_switch_watch = 1'b1;
endtask

// Cycles from a word leaving a lane to its first cycle at the far port, indexed [direction][lane]
int mlane_arrival[2][LANES];

// Time the first word of an ALIGN pair on every lane, in one direction or both. A new lock
// draws a new byte rotation, which moves the arrival of a realigned word by a cycle, so a
// test measures again after a lane has come back.
task automatic mlane_measure_arrival(input int only = -1, input bit verbose = 1'b1);
  int tx;
  int rx;
  int pairs;
  int left;
  longint sent;
  bit done[LANES];
  string text;
  for (int d = 0; d < 2; d++) begin
    if (only >= 0 && d != only) continue;
    tx = d == AB ? END_A : END_B;
    rx = 1 - tx;
    pairs = mlane_pairs[tx];
    while (mlane_pairs[tx] == pairs) run_link(1);
    sent = link_cycles(0, mlane_pair_time[tx]);
    left = LANES;
    for (int l = 0; l < LANES; l++) done[l] = 1'b0;
    while (left > 0 && mlane_cycle() < sent + CHANNEL_LATENCY + MAX_SKEW + 16) begin
      @(negedge link_clk);
      #1ps;
      for (int l = 0; l < LANES; l++) begin
        if (!done[l] && mlane_rx_k[rx][l] == 4'b0001 && mlane_rx_word[rx][l][7:0] == CODE_ALIGN) begin
          mlane_arrival[d][l] = int'(mlane_cycle() - sent);
          done[l] = 1'b1;
          left--;
        end
      end
    end
    text = "";
    for (int l = 0; l < LANES; l++) begin
      if (!done[l]) fail($sformatf("no ALIGN word on lane %0d at %s", l, end_name(rx)));
      text = {text, $sformatf(" %0d", mlane_arrival[d][l])};
    end
    if (verbose)
      $display("  arrival %s in link cycles, lane 0 first:%s", d == AB ? "A to B" : "B to A",
               text);
  end
endtask

// Copy the table in force into LANE_CFG at both ends, so that a commit of other settings keeps it
task automatic mlane_keep_table();
  logic [31:0] value;
  for (int e = 0; e < ENDS; e++) begin
    apb_read(e, MLANE_REG_LANE_TABLE, value);
    for (int l = 0; l < LANES; l++)
      apb_write(e, REG_LANE_CFG + 12'(4 * l), 32'(value[4*l+:4]));
  end
endtask

// Commit a new ALIGN_INTERVAL at A, the master, and then at B. Where the interval is agreed
// with the far end, B's commit finds it in force already, and two commits at once would
// collide and refuse B's.
task automatic mlane_set_interval(input int interval);
  int outcome[ENDS];
  longint cycles_taken[ENDS];
  mlane_keep_table();
  for (int e = 0; e < ENDS; e++)
    apb_write(e, REG_LINK_CFG, {16'h0000, 8'(interval), 7'd0, 1'(e == END_A)});
  mlane_commit(END_A, outcome[END_A], cycles_taken[END_A]);
  mlane_commit(END_B, outcome[END_B], cycles_taken[END_B]);
  align_interval = interval;
  for (int e = 0; e < ENDS; e++)
    if (outcome[e] != MLANE_COMMIT_DONE)
      fail($sformatf("ALIGN_INTERVAL %0d: commit at %s %s", interval, end_name(e),
                     mlane_outcome_text(outcome[e])));
  $display("phase: ALIGN_INTERVAL %0d at both ends", interval);
  mlane_run(3 * (interval + 2) + 200);

  // Check that both ends hold the interval in force and send their regular pairs at it
  for (int e = 0; e < ENDS; e++) begin
    logic [31:0] value;
    int pairs;
    realtime first;
    apb_read(e, REG_LINK_CFG, value);
    if (int'(value[15:8]) != interval)
      fail($sformatf("ALIGN_INTERVAL %0d: LINK_CFG at %s reads %08x", interval, end_name(e), value));
    apb_read(e, MLANE_REG_LANE_INTERVAL, value);
    if (value != 32'(interval))
      fail($sformatf("ALIGN_INTERVAL %0d: LANE_INTERVAL at %s reads %08x", interval, end_name(e),
                     value));
    pairs = mlane_regular_pairs[e];
    while (mlane_regular_pairs[e] == pairs) run_link(1);
    first = mlane_regular_time[e];
    pairs = mlane_regular_pairs[e];
    while (mlane_regular_pairs[e] == pairs) run_link(1);
    if (link_cycles(first, mlane_regular_time[e]) != interval + 2)
      fail($sformatf("ALIGN_INTERVAL %0d: regular pairs from %s %0d link cycles apart, expected %0d",
                     interval, end_name(e), link_cycles(first, mlane_regular_time[e]),
                     interval + 2));
  end
endtask

function automatic string mlane_aim_text(input int group, input int position, input int interval);
  int period;
  period = interval + 2;
  case (group)
    MLANE_AIM_FRAME:
    return pick(position == 0, "SOF", pick(position == 1, "mid-frame data word", "END word"));
    MLANE_AIM_ALIGN: return $sformatf("row %0d of %0d after an ALIGN pair", mlane_align_aim(
        position, interval), period);
    MLANE_AIM_LSET: begin
      case (position)
        0: return "manual request leaving A";
        1: return "manual request reaching B";
        2: return "answer leaving B";
        default: return "answer reaching A";
      endcase
    end
    MLANE_AIM_REPLAY:
    return pick(position == 0, "replayed SOF", pick(position == 1, "middle of a replayed frame",
                                                     "second replayed frame"));
    default: begin
      case (position)
        1: return $sformatf("next END word after row %0d", mlane_word_step * period /
                            mlane_word_steps);
        2: return $sformatf("next ACK word after row %0d", mlane_word_step * period /
                            mlane_word_steps);
        3: return $sformatf("next IDLE word after row %0d", mlane_word_step * period /
                            mlane_word_steps);
        default: return $sformatf("next data word after row %0d", mlane_word_step * period /
                                  mlane_word_steps);
      endcase
    end
  endcase
endfunction

// Rows after the first row of a regular pair: the pair itself, just after it, across the
// interval, and the two rows before the next pair
function automatic int mlane_align_aim(input int position, input int interval);
  int period;
  period = interval + 2;
  case (position)
    0, 1, 2, 3: return position;
    4: return period / 4;
    5: return period / 2;
    6: return 3 * period / 4;
    7: return period - 2;
    default: return period - 1;
  endcase
endfunction

function automatic int mlane_aims(input int group);
  case (group)
    MLANE_AIM_FRAME: return 3;
    MLANE_AIM_ALIGN: return MLANE_ALIGN_AIMS;
    MLANE_AIM_LSET: return 4;
    MLANE_AIM_REPLAY: return 3;
    default: return 4;
  endcase
endfunction

// Worst-figure columns: loss of lock, then a lane stuck on a data word, on a control word other
// than IDLE, and on IDLE
localparam int MLANE_COLUMNS = 4;

function automatic int mlane_column(input int kind, input word_kind_e word_kind);
  if (kind != MLANE_FAIL_STUCK) return 0;
  if (word_kind == KIND_DATA) return 1;
  if (word_kind == KIND_IDLE || word_kind == KIND_INIT) return 3;
  return 2;
endfunction

function automatic string mlane_column_text(input int column);
  case (column)
    0: return "loss of lock";
    1: return "stuck on data";
    2: return "stuck on control";
    default: return "stuck on IDLE";
  endcase
endfunction

// Freeze pattern for one word kind as the port presents it: the sent word's bytes move up by
// the lane's byte rotation, the rest of the port word coming from the word before. IDLE is
// matched after another IDLE, so that the whole repeated word is IDLE.
task automatic mlane_freeze_kind(input int direction, input int lane, input int position);
  int rotation;
  int shift;
  logic [63:0] idle_pair;
  logic [7:0] idle_k;
  logic [7:0] code;
  rotation = u_link.rotation[direction][lane];
  shift = (4 - rotation) % 4;
  if (position == 0) begin
    u_link.freeze_on(direction, lane, '0, '0, 4'b0000);
  end else if (position == 3) begin
    idle_pair = {IDLE_WORD, IDLE_WORD} >> (8 * rotation);
    idle_k = 8'b0001_0001 >> rotation;
    u_link.freeze_on(direction, lane, '1, idle_pair[31:0], idle_k[3:0]);
  end else begin
    code = position == 1 ? CODE_END : CODE_ACK;
    u_link.freeze_on(direction, lane, 32'h0000_00FF << (8 * shift), 32'(code) << (8 * shift),
                     4'b0001 << shift);
  end
endtask

// Wait for a word kind on one lane at a transmit port and return the cycle the channel takes it
task automatic mlane_wait_sent(input int tx, input int lane, input logic [7:0] code,
                               output longint sent);
  realtime start;
  start = now();
  forever begin
    run_link(1);
    #1ps;
    if (phy_tx_k[tx][lane] == 4'b0001 && phy_tx_data[tx][lane][7:0] == code &&
        !phy_tx_quiet[tx][lane] && !phy_pd[tx][lane])
      break;
    if (link_cycles(start, now()) > 5000)
      fail($sformatf("no %02x word on lane %0d of %s within 5000 link cycles", code, lane,
                     end_name(tx)));
  end
  sent = mlane_cycle() + 1;
endtask

// Wait for a frame word kind on the failing lane, or else on any lane of the end's map. With a
// steady stream of even frames every frame can start on the same lane, so a lane may carry no
// SOF for good. The failure is then aimed at the failing lane's word in the row of the SOF.
task automatic mlane_wait_frame_word(input int tx, input int lane, input logic [7:0] code,
                                     output longint sent);
  realtime start;
  bit any_lane;
  start = now();
  any_lane = 1'b0;
  forever begin
    run_link(1);
    #1ps;
    for (int l = 0; l < LANES; l++) begin
      if ((l == lane || any_lane) && phy_tx_k[tx][l] == 4'b0001 &&
          phy_tx_data[tx][l][7:0] == code && !phy_tx_quiet[tx][l] && !phy_pd[tx][l]) begin
        sent = mlane_cycle() + 1;
        if (l != lane)
          $display("  no %02x word on lane %0d of %s for %0d link cycles, aimed at the row of one on lane %0d",
                   code, lane, end_name(tx), MLANE_FRAME_WORD_WAIT, l);
        return;
      end
    end
    if (link_cycles(start, now()) > MLANE_FRAME_WORD_WAIT) any_lane = 1'b1;
    if (link_cycles(start, now()) > 5000)
      fail($sformatf("no %02x word on any lane of %s within 5000 link cycles", code, end_name(tx)));
  end
endtask

// Wait for an LSET header of one end, answers or requests of one kind, logged since the trial
// began
task automatic mlane_wait_lset(input int sender, input bit answer, output longint seen,
                               input bit automatic_request = 1'b0);
  realtime start;
  start = now();
  forever begin
    foreach (mlane_lsets[i]) begin
      if (mlane_lsets[i].sender == sender &&
          (answer ? mlane_lsets[i].kind != MLANE_LSET_KIND_REQUEST :
                    mlane_lsets[i].kind == MLANE_LSET_KIND_REQUEST &&
                    mlane_lsets[i].automatic_bit == automatic_request)) begin
        seen = link_cycles(0, mlane_lsets[i].seen);
        return;
      end
    end
    if (link_cycles(start, now()) > MLANE_COMMIT_WAIT)
      fail($sformatf("no LSET %s from %s within %0d link cycles", pick(answer, "answer", "request"),
                     end_name(sender), MLANE_COMMIT_WAIT));
    run_link(1);
  end
endtask

// Trials on one stuck word are spread over the ALIGN interval, the freeze armed at step of steps
int mlane_word_step = 0;
int mlane_word_steps = 1;
int mlane_swap_outcome;
bit mlane_swap_done;
string mlane_takeover_findings[$];

// One failure: aim it, time the takeover, wait for the failed lane to come back as the hot
// spare, and check the counters of the trial
task automatic mlane_takeover_trial(input int trial, input int kind, input int interval,
                                    input int group, input int position,
                                    input bit judge_idle, inout int roles[TB_MAX_LANES],
                                    output longint takeover, output int column);
  int directions[TB_MAX_LANES];
  int swapped[TB_MAX_LANES];
  int active[$];
  int lane;
  int spare;
  int other;
  int direction;
  int tx;
  int rx;
  int replays;
  int period;
  bit hit;
  longint aim;
  longint sent;
  longint fail_cycle;
  realtime fail_time;
  realtime damage_time;
  realtime hit_time;
  realtime frozen_before;
  longint quiet_cycle;
  logic [63:0] frozen_pair;
  logic [7:0] frozen_k_pair;
  logic [31:0] word;
  logic [3:0] word_k;
  word_kind_e word_kind;
  logic [7:0] all;
  string what;
  string text;
  counters_t c;
  int reference;
  all = 8'((1 << LANES) - 1);
  period = interval + 2;
  mlane_default_table(swapped, directions);
  for (int l = 0; l < LANES; l++) if (roles[l] == MLANE_ROLE_ACTIVE) active.push_back(l);
  spare = mlane_lowest_role(roles, MLANE_ROLE_HOT);
  lane = active[(trial / 2) % active.size()];
  direction = trial % 2 == 0 ? AB : BA;
  tx = direction == AB ? END_A : END_B;
  rx = 1 - tx;
  // With one active lane the replay is drawn on the failing lane itself
  other = active.size() < 2 ? lane : active[0] == lane ? active[1] : active[0];
  what = $sformatf("trial %0d", trial);

  // Start counting afresh, the lane checks included
  mlane_wait_up(what);
  enable_checks(1'b0);
  run_link(1);
  enable_checks(1'b1);
  clear_all_counters();
  mlane_lsets.delete();
  mlane_log_on = 1'b1;
  for (int e = 0; e < ENDS; e++) mlane_sent[e].delete();
  mlane_track_on = 1'b1;
  mlane_measure_arrival(direction, 1'b0);

  // Aim the failure at a word of the failing lane as it reaches the port
  case (group)
    MLANE_AIM_FRAME: begin
      mlane_wait_frame_word(tx, lane, position == 2 ? CODE_END : CODE_SOF, sent);
      aim = sent + mlane_arrival[direction][lane] + (position == 1 ? FRAME_ROWS / 2 : 0);
    end
    MLANE_AIM_ALIGN: begin
      aim = link_cycles(0, mlane_regular_time[tx]) + mlane_align_aim(position, interval) +
          mlane_arrival[direction][lane];
      while (aim < mlane_cycle() + 2) aim += period;
    end
    MLANE_AIM_LSET: begin
      swapped = roles;
      swapped[other] = MLANE_ROLE_HOT;
      swapped[spare] = MLANE_ROLE_ACTIVE;
      mlane_write_table(END_A, swapped, directions);
      mlane_swap_done = 1'b0;
      fork
        begin
          longint unused;
          mlane_commit(END_A, mlane_swap_outcome, unused);
          mlane_swap_done = 1'b1;
        end
      join_none
      mlane_wait_lset(position < 2 ? END_A : END_B, position >= 2, sent);
      aim = sent + (position % 2 == 1 ?
                    mlane_arrival[position < 2 ? AB : BA][lane] : 0);
    end
    MLANE_AIM_WORD: begin
      aim = link_cycles(0, mlane_regular_time[tx]) + mlane_arrival[direction][lane] +
          mlane_word_step * period / mlane_word_steps;
      while (aim < mlane_cycle() + 2) aim += period;
    end
    default: begin
      replays = env.link.replayed_frames[tx];
      inject(direction, other, INJECT_BURST, KIND_DATA, 0, 2, 3000, hit, damage_time, hit_time);
      if (!hit) fail($sformatf("%s: no data word on lane %0d to damage", what, other));
      while (env.link.replayed_frames[tx] == replays) begin
        if (link_cycles(damage_time, now()) > 3000)
          fail($sformatf("%s: no replay from %s within 3000 link cycles", what, end_name(tx)));
        run_link(1);
      end
      aim = mlane_cycle() + mlane_arrival[direction][lane] +
          (position == 1 ? FRAME_ROWS / 2 : position == 2 ? FRAME_ROWS + 2 : 0);
    end
  endcase

  // Fail the lane after the channel has presented the aimed word, and note the word as the
  // receiver realigns it
  mlane_wait_cycle(aim);
  #1ps;
  mlane_arm_switch_watch();
  if (group == MLANE_AIM_WORD) begin
    // Stick the lane on the next word of the kind, the failure starting with its first repeat
    frozen_before = u_link.frozen_time[direction][lane];
    mlane_freeze_kind(direction, lane, position);
    while (!(u_link.frozen[direction][lane] &&
             u_link.frozen_time[direction][lane] != frozen_before)) begin
      if (mlane_cycle() > aim + 20000) begin
        report_link_state();
        fail($sformatf("%s: no %s on lane %0d within 20000 link cycles", what, mlane_aim_text(
                       group, position, interval), lane));
      end
      run_link(1);
    end
    fail_time = u_link.frozen_time[direction][lane] + LINK_PERIOD;
    fail_cycle = link_cycles(0, fail_time);
    frozen_pair = {2{u_link.frozen_data[direction][lane]}} >> (8 * ((4 - u_link.rotation[
                  direction][lane]) % 4));
    frozen_k_pair = {2{u_link.frozen_k[direction][lane]}} >> ((4 - u_link.rotation[direction][
                    lane]) % 4);
    word = frozen_pair[31:0];
    word_k = frozen_k_pair[3:0];
    word_kind = classify_word(word, word_k);
  end else begin
    if (kind == MLANE_FAIL_STUCK) u_link.stuck(direction, lane, 1'b1);
    else u_link.lose_lock(direction, lane, MLANE_LOCK_CYCLES);
    fail_cycle = mlane_cycle();
    @(negedge link_clk);
    #1ps;
    word = mlane_rx_word[rx][lane];
    word_k = mlane_rx_k[rx][lane];
    run_link(1);
    fail_time = now();

    // Take a stuck lane's kind from the repeated word as the receiver realigns it, which is
    // a mix of two sent words when the lane has a byte rotation
    if (kind == MLANE_FAIL_STUCK) begin
      @(negedge link_clk);
      #1ps;
      word = mlane_rx_word[rx][lane];
      word_k = mlane_rx_k[rx][lane];
    end
    word_kind = classify_word(word, word_k);
  end
  mlane_fail_time = fail_time;
  mlane_resume_seen[rx] = 1'b0;
  mlane_resume_armed[rx] = 1'b1;
  quiet_cycle = -1;
  while (!mlane_resume_seen[rx] && link_cycles(fail_time, now()) < 20000) begin
    run_link(1);
    #1ps;

    // Note the disconnect at R, seen as its transmitter going quiet on the failed lane
    if (quiet_cycle < 0 && phy_tx_quiet[rx][lane]) quiet_cycle = link_cycles(fail_time, now());
  end
  mlane_resume_armed[rx] = 1'b0;
  mlane_track_on = 1'b0;
  if (!mlane_resume_seen[rx]) begin
    report_link_state();
    fail($sformatf("%s: no new beat at %s within 20000 link cycles", what, end_name(rx)));
  end
  takeover = link_cycles(fail_time, mlane_resume_time[rx]);
  column = mlane_column(kind, word_kind);
  mlane_switch_watch = 1'b0;

  // Print the trial and where its time went
  text = "";
  for (int i = 0; i < mlane_lsets.size(); i++) begin
    if (mlane_lsets[i].seen < fail_time) continue;
    if (i > 0 && mlane_lsets[i-1].seen >= fail_time && mlane_lsets[i-1].sender == mlane_lsets[i].sender &&
        mlane_lsets[i-1].kind == mlane_lsets[i].kind && mlane_lsets[i-1].tag == mlane_lsets[i].tag)
      continue;
    text = {text, $sformatf(", %s +%0d", mlane_lset_text(mlane_lsets[i]), link_cycles(
            fail_time, mlane_lsets[i].seen))};
  end
  for (int e = 0; e < ENDS; e++)
    foreach (mlane_switch_seen[e][i])
      text = {text, $sformatf(", switch pair from %s +%0d", end_name(e),
                              mlane_switch_seen[e][i] - link_cycles(0, fail_time))};
  $display("  %s: %s on lane %0d %s at %s (link cycle %0d, %s at the port), takeover %0d link cycles, limit %0d",
           what, pick(kind == MLANE_FAIL_STUCK, "stuck lane", "loss of lock"), lane, pick(
           direction == AB, "A to B", "B to A"), mlane_aim_text(group, position, interval),
           fail_cycle, word_kind.name(), takeover, MLANE_TAKEOVER_LIMIT);
  $display("    %s quiet on lane %0d +%0d, first new word sent +%0d%s", end_name(rx), lane,
           quiet_cycle, link_cycles(fail_time, mlane_resume_sent[rx]), text);

  // A lane stuck on IDLE is judged only where the IDLE trials are asked for
  if (column == 3 && !judge_idle)
    $display("    stuck on IDLE: printed only, judged with +STUCK_WORDS including IDLE");
  else if (takeover > MLANE_TAKEOVER_LIMIT)
    mlane_takeover_findings.push_back($sformatf(
                                      "%s: takeover %0d link cycles, limit %0d",
                                      what,
                                      takeover,
                                      MLANE_TAKEOVER_LIMIT
                                      ));

  // The spare takes the failed lane's place, and the failed lane comes back as the spare
  mlane_expect_maps({what, ", lane dropped"}, all & ~(8'(1) << lane), all & ~(8'(1) << lane),
                    MLANE_SETTLE_WAIT);
  if (kind == MLANE_FAIL_STUCK) u_link.stuck(direction, lane, 1'b0);
  for (int e = 0; e < ENDS; e++) mlane_wait_active(e, lane, MLANE_REINIT_LIMIT + 1000);
  if (group == MLANE_AIM_LSET) begin
    while (!mlane_swap_done) run_link(8);
    $display("    swap of lanes %0d and %0d committed at A: %s", other, spare, mlane_outcome_text(
             mlane_swap_outcome));
    if (mlane_swap_outcome != MLANE_COMMIT_DONE && mlane_swap_outcome != MLANE_COMMIT_REFUSED)
      env.mismatches.push_back($sformatf("%s: swap commit %s", what, mlane_outcome_text(
                               mlane_swap_outcome)));
  end
  mlane_run(3 * period + 200);
  mlane_expect_maps({what, ", spare back"}, all & ~(8'(1) << lane), all & ~(8'(1) << lane),
                    MLANE_SETTLE_WAIT);
  mlane_log_on = 1'b0;
  for (int l = 0; l < LANES; l++) roles[l] = l == lane ? MLANE_ROLE_HOT : MLANE_ROLE_ACTIVE;
  if (group == MLANE_AIM_LSET) mlane_keep_table();

  // One disconnect at each end on the failed lane, none elsewhere, lane errors as the reference.
  // RETRY is printed only, because the specification gives no count and a stuck lane can
  // damage the expected frame, or show a bad control word, in every row.
  for (int e = 0; e < ENDS; e++) begin
    read_counters(e, c);
    for (int l = 0; l < LANES; l++) begin
      if (l == lane) begin
        expect_equal($sformatf("%s: end %s LANE_DISCONNECT[%0d]", what, end_name(e), l),
                     c.lane_disconnect[l], 1);
        continue;
      end
      reference = lane_errors[e == END_B ? AB : BA][l] - lane_error_base[e == END_B ? AB : BA][l];
      expect_equal($sformatf("%s: end %s RX_ERROR[%0d]", what, end_name(e), l), c.rx_error[l],
                   reference);
      expect_equal($sformatf("%s: end %s LANE_DISCONNECT[%0d]", what, end_name(e), l),
                   c.lane_disconnect[l], 0);
    end
    expect_equal($sformatf("%s: end %s EDAC_FAIL", what, end_name(e)), c.edac_fail, 0);
    expect_equal($sformatf("%s: end %s DROP_TX_RESET", what, end_name(e)), c.drop_tx_reset, 0);
    expect_equal($sformatf("%s: end %s DROP_RX_RESET", what, end_name(e)), c.drop_rx_reset, 0);
    expect_equal($sformatf("%s: end %s DROP_CONTINUATION", what, end_name(e)),
                 c.drop_continuation, 0);
    $display("    end %s: RETRY %0d, CRC16_ERR %0d, CRC8_ERR %0d, RX_ERROR[%0d] %0d", end_name(e),
             c.retry, c.crc16, c.crc8, lane, c.rx_error[lane]);
  end
  foreach (env.mismatches[i]) begin
    $display("  MISMATCH %s", env.mismatches[i]);
    mlane_takeover_findings.push_back(env.mismatches[i]);
  end
  env.mismatches.delete();
endtask

function automatic int mlane_lowest_role(input int roles[TB_MAX_LANES], input int role);
  for (int l = 0; l < LANES; l++) if (roles[l] == role) return l;
  return -1;
endfunction

// Parse a list of numbers separated by commas
function automatic void mlane_parse_list(input string text, ref int values[$]);
  int value;
  int start;
  values.delete();
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      value = text.substr(start, i - 1).atoi();
      values.push_back(value);
      start = i + 1;
    end
  end
endfunction

// Hot-spare takeover over failure kinds, ALIGN intervals and aimed failure instants
task automatic test_mlane_takeover();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  int intervals[$];
  string text;
  logic [1:0] kinds;
  logic [4:0] groups;
  logic [3:0] stuck_words;
  longint takeover;
  int column;
  longint worst[MLANE_COLUMNS][$];
  string worst_trial[MLANE_COLUMNS][$];
  bit column_run[MLANE_COLUMNS][$];
  longint worst_all;
  string worst_what;
  int trial;
  realtime start;
  logic [7:0] all;
  all = 8'((1 << LANES) - 1);
  if (!$value$plusargs("INTERVALS=%s", text)) text = "40,64,255";
  mlane_parse_list(text, intervals);
  if (!$value$plusargs("KINDS=%h", kinds)) kinds = 2'b11;
  if (!$value$plusargs("AIMS=%h", groups)) groups = 5'h1F;
  if (!$value$plusargs("STUCK_WORDS=%h", stuck_words)) stuck_words = 4'h7;
  if (!$value$plusargs("WORD_STEPS=%d", mlane_word_steps)) mlane_word_steps = 1;
  foreach (intervals[i])
    if (intervals[i] < 40 || intervals[i] > 255) fail($sformatf("ALIGN_INTERVAL %0d outside 40 to 255",
                                                            intervals[i]));

  // An LSET exchange is aimed at by swapping the spare with a second active lane
  if (LANES < 3 && groups[MLANE_AIM_LSET]) begin
    groups[MLANE_AIM_LSET] = 1'b0;
    $display("LSET aims left out: no second active lane to swap with the spare at LANES %0d",
             LANES);
  end
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;

  // Leave gaps in the offered traffic when asked, so that an active lane carries runs of IDLE
  if ($value$plusargs("GAP_PERCENT=%d", env.cfg.gap_percent))
    $display("traffic offered with %0d%% gaps", env.cfg.gap_percent);
  mlane_bring_up();
  mlane_print_skew();
  mlane_open_vc0();
  mlane_start_watch();
  start = now();

  // Highest lane as the hot spare
  mlane_default_table(roles, directions);
  roles[LANES-1] = MLANE_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  mlane_write_table(END_B, roles, directions);
  $display("phase: lane %0d made a hot spare", LANES - 1);
  mlane_commit_expect("hot spare", END_A, MLANE_COMMIT_DONE);
  mlane_expect_maps("hot spare", all & ~(8'(1) << (LANES - 1)), all & ~(8'(1) << (LANES - 1)),
                    MLANE_SETTLE_WAIT);
  env.cfg.packets[END_A][0] = -1;
  env.cfg.packets[END_B][0] = -1;
  mlane_run(2000);
  mlane_measure_arrival();

  // Every interval, kind and instant, the failing lane and direction changing from trial to trial
  trial = 0;
  worst_all = 0;
  foreach (intervals[i]) begin
    mlane_set_interval(intervals[i]);
    for (int c = 0; c < MLANE_COLUMNS; c++) begin
      worst[c].push_back(0);
      worst_trial[c].push_back("");
      column_run[c].push_back(1'b0);
    end
    for (int kind = 0; kind < 2; kind++) begin
      if (!kinds[kind]) continue;
      $display("phase: %s, ALIGN_INTERVAL %0d", pick(kind == MLANE_FAIL_STUCK, "stuck lanes",
                                                     "loss of lock"), intervals[i]);
      for (int group = 0; group < MLANE_AIM_GROUPS; group++) begin
        if (!groups[group] || (group == MLANE_AIM_WORD && kind != MLANE_FAIL_STUCK)) continue;
        for (int position = 0; position < mlane_aims(group); position++) begin
          if (group == MLANE_AIM_WORD && !stuck_words[position]) continue;
          for (int step = 0; step < (group == MLANE_AIM_WORD ? mlane_word_steps : 1); step++) begin
            mlane_word_step = step;
            mlane_takeover_trial(trial, kind, intervals[i], group, position, stuck_words[3], roles,
                                 takeover, column);
            column_run[column][i] = 1'b1;
            if (takeover > worst[column][i]) begin
              worst[column][i] = takeover;
              worst_trial[column][i] = $sformatf("trial %0d", trial);
            end
            if (takeover > worst_all) begin
              worst_all  = takeover;
              worst_what = $sformatf("trial %0d", trial);
            end
            trial++;
          end
        end
      end
    end
  end

  // Worst figures by failure and stuck word
  $display("takeover, worst in link cycles (limit %0d):", MLANE_TAKEOVER_LIMIT);
  foreach (intervals[i]) begin
    text = "";
    for (int c = 0; c < MLANE_COLUMNS; c++)
      text = {text, $sformatf("%s%s %s", pick(c == 0, "", ", "), mlane_column_text(c), pick(
              column_run[c][i], $sformatf("%0d (%s)", worst[c][i], worst_trial[c][i]), "not run"))};
    $display("  ALIGN_INTERVAL %3d: %s", intervals[i], text);
  end
  $display("  worst of %0d trials: %0d link cycles (%s)", trial, worst_all, worst_what);
  if (mlane_takeover_findings.size() > 0)
    fail($sformatf("%0d findings in %0d trials, worst takeover %0d link cycles, the first: %s",
                   mlane_takeover_findings.size(), trial, worst_all, mlane_takeover_findings[0]));
  stop_traffic();
  wait_delivered("takeover sweep");
  mlane_stop_watch();
  print_traffic(start);
  check_credit_returned();
endtask

localparam int MLANE_STUCK_HOLD_LIMIT = 6000;
localparam int MLANE_WRAP_ARM = 56;
localparam int MLANE_WRAP_PAST = 64;
localparam int MLANE_HOLD_PAST = 96;
localparam int MLANE_CAUSE_WINDOW = 600;
localparam int MLANE_EARLY_DAMAGE = 400;
localparam int MLANE_ACK_REACH = CHANNEL_LATENCY + 16 + 30;
localparam int MLANE_ACK_STALL = 100;

typedef struct {
  realtime sent;
  int expected;
  int recovery;
} mlane_nack_t;

typedef struct {
  int starts;
  int by_nack;
  int by_switch;
  int by_timeout;
  int unexplained;
  int causes;
} mlane_replays_t;

// Causes of replays at A: B's NACKs with a new recovery number, B's ACK moves, A's map switches
bit mlane_cause_watch_on = 1'b0;
mlane_nack_t mlane_cause_nacks[$];
realtime mlane_cause_ack_moves[$];
realtime mlane_cause_switches[$];
int mlane_cause_last_ack = -1;
int mlane_cause_stuck_lane = -1;
mlane_nack_t mlane_window_acks[$];
int mlane_cause_last_recovery = -1;
logic [7:0] mlane_cause_last_map = '0;

always @(posedge link_clk) begin
  logic [31:0] word;
  bit nack_seen;
  if (mlane_cause_watch_on) begin
    nack_seen = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      word = phy_tx_data[END_B][l];
      if (phy_tx_quiet[END_B][l] || phy_tx_k[END_B][l] != 4'b0001 || crc8(word) != word[31:24])
        continue;
      if (word[7:0] == CODE_NACK && !nack_seen) begin
        nack_seen = 1'b1;
        if (int'(word[19:16]) != mlane_cause_last_recovery)
          mlane_cause_nacks.push_back('{$realtime, int'(word[13:8]), int'(word[19:16])});
        mlane_cause_last_recovery = int'(word[19:16]);
      end
      if (word[7:0] == CODE_ACK && int'(word[13:8]) != mlane_cause_last_ack) begin
        mlane_cause_last_ack = int'(word[13:8]);
        mlane_cause_ack_moves.push_back($realtime);
      end
      if (word[7:0] == CODE_ACK && l != mlane_cause_stuck_lane)
        mlane_window_acks.push_back('{$realtime, int'(word[13:8]), 0});
    end
    if (env.link.tx_map[END_A] != mlane_cause_last_map) begin
      mlane_cause_last_map = env.link.tx_map[END_A];
      mlane_cause_switches.push_back($realtime);
    end
  end
end

task automatic mlane_start_cause_watch();
  mlane_cause_nacks.delete();
  mlane_cause_ack_moves.delete();
  mlane_cause_switches.delete();
  mlane_window_acks.delete();
  mlane_cause_last_map = env.link.tx_map[END_A];
  mlane_cause_watch_on = 1'b1;
endtask

// True when A has sent frame number as a replay since the time given
function automatic bit mlane_replayed_since(input int number, input realtime since);
  if (env.link.in_frame[END_A] && env.link.current[END_A].replay &&
      env.link.current[END_A].seq == number && env.link.current[END_A].sof_time >= since)
    return 1'b1;
  for (int i = env.link.frames[END_A].size() - 1; i >= 0; i--) begin
    if (env.link.frames[END_A][i].sof_time < since) break;
    if (env.link.frames[END_A][i].replay && env.link.frames[END_A][i].seq == number) return 1'b1;
  end
  return 1'b0;
endfunction

// True while every lane of A's transmit map is up, that is neither quiet nor sending INIT words
function automatic bit mlane_a_link_up();
  logic [31:0] word;
  for (int l = 0; l < LANES; l++) begin
    if (!env.link.tx_map[END_A][l]) continue;
    word = phy_tx_data[END_A][l];
    if (phy_tx_quiet[END_A][l]) return 1'b0;
    if (phy_tx_k[END_A][l] == 4'b0001 && word[7:0] == CODE_IDLE && word[15:8] != 8'h00) return 1'b0;
  end
  return 1'b1;
endfunction

// Give every replay that A started since from a cause of its own: a NACK of B with a new
// recovery number that names the first replayed frame, a switch of A's lane map, or an ACK
// timeout. A NACK of B that only repeats the recovery number of the one before is no cause.
// A replay that a NACK abandons while its first row is still queued for the lanes leaves no
// trace at the port but counts, so RETRY is bounded by the causes rather than by the replays
// seen. A restart that steps forward looks like an ACK moving the replay on and is not seen
// either.
function automatic void mlane_count_replays(input realtime from, input bit print,
                                            output mlane_replays_t count);
  frame_record_t frame;
  frame_record_t previous;
  bit have_previous;
  bit found;
  bit acked;
  bit nack_used[];
  bit switch_used[];
  realtime window;
  realtime at;
  count = '{default: 0};
  nack_used = new[mlane_cause_nacks.size()];
  switch_used = new[mlane_cause_switches.size()];
  window = MLANE_CAUSE_WINDOW * LINK_PERIOD;
  have_previous = 1'b0;
  foreach (env.link.frames[END_A][i]) begin
    frame = env.link.frames[END_A][i];
    at = frame.sof_time;
    // An ACK moves a replay on past acknowledged frames, so only a step back starts a new one
    if (at >= from && frame.replay && (!have_previous || !previous.replay ||
                                       (frame.seq - previous.seq + SEQ_COUNT) % SEQ_COUNT == 0 ||
                                       (frame.seq - previous.seq + SEQ_COUNT) % SEQ_COUNT > 16)) begin
      count.starts++;
      found = 1'b0;
      foreach (mlane_cause_nacks[n]) begin
        if (!found && !nack_used[n] && mlane_cause_nacks[n].expected == frame.seq &&
            mlane_cause_nacks[n].sent <= at && mlane_cause_nacks[n].sent + window >= at) begin
          nack_used[n] = 1'b1;
          found = 1'b1;
          count.by_nack++;
        end
      end
      foreach (mlane_cause_switches[s]) begin
        if (!found && !switch_used[s] && mlane_cause_switches[s] <= at &&
            mlane_cause_switches[s] + window >= at) begin
          switch_used[s] = 1'b1;
          found = 1'b1;
          count.by_switch++;
        end
      end

      // Take an ACK timeout when B moved its ACK at no time that could have reached A in time
      if (!found) begin
        acked = 1'b0;
        foreach (mlane_cause_ack_moves[m])
          if (mlane_cause_ack_moves[m] > at - (ACK_TIMEOUT - 100) * LINK_PERIOD &&
              mlane_cause_ack_moves[m] <= at - CHANNEL_LATENCY * LINK_PERIOD)
            acked = 1'b1;
        if (!acked) begin
          found = 1'b1;
          count.by_timeout++;
        end
      end
      if (!found) begin
        count.unexplained++;
        if (print)
          $display("    replay from frame %0d at link cycle %0d has no cause of its own", frame.seq,
                   link_cycles(0, at));
      end
    end
    previous = frame;
    have_previous = 1'b1;
  end
  foreach (mlane_cause_nacks[n]) if (mlane_cause_nacks[n].sent >= from) count.causes++;
  foreach (mlane_cause_switches[s]) if (mlane_cause_switches[s] >= from) count.causes++;
  count.causes += count.by_timeout;
endfunction

function automatic string mlane_replays_text(input mlane_replays_t count);
  return $sformatf("%0d replays started by A: %0d on a NACK, %0d on a switch, %0d on a timeout, %0d with no cause, out of %0d causes",
                   count.starts, count.by_nack, count.by_switch, count.by_timeout,
                   count.unexplained, count.causes);
endfunction

// A lane above slot 0 stuck on an ACK or a NACK of B, held while A sends 64 frames and more
// past the stuck number. The frame that brings the number back into A's window is damaged, so a
// stuck word taken then would acknowledge, or replay past, a frame that B never received.
task automatic test_mlane_stuck_ack();
  string word_name;
  bit nack;
  bit hit;
  bit early;
  bit early_done;
  bit early_cancelled;
  bit quiet_seen;
  bit wrap_seen;
  bit wrap_live;
  bit wrap_armed[LANES];
  int lane;
  int recovery_timeout;
  int ack_gap;
  int ack_timeout;
  int number;
  int target;
  int ahead;
  int past;
  int most_past;
  int past_at_quiet;
  int past_at_hit;
  int hit_lane;
  int frames_at_freeze;
  int acked;
  int longest_stall;
  int longest_nack_wait;
  int nack_index;
  int nack_number;
  int hits_before[LANES];
  int delivered_before[ENDS];
  int reference;
  logic [7:0] code;
  logic [7:0] all;
  logic [31:0] word;
  word_kind_e word_kind;
  realtime start;
  realtime watch_from;
  realtime frozen_at;
  realtime quiet_at;
  realtime wrap_at;
  realtime hit_at;
  realtime room_since;
  realtime stall_at;
  bit room_waiting;
  bit nack_waiting;
  realtime nack_since;
  realtime nack_stall_at;
  int frames_seen;
  realtime damage_time;
  realtime hit_time;
  counters_t c;
  mlane_replays_t replays;
  if (!$value$plusargs("STUCK_WORD=%s", word_name)) word_name = "ACK";
  nack = word_name == "NACK";
  if (!nack && word_name != "ACK") fail($sformatf("+STUCK_WORD=%s, expected ACK or NACK", word_name));
  if (!$value$plusargs("STUCK_LANE=%d", lane)) lane = LANES - 1;
  if (lane < 1 || lane >= LANES)
    fail($sformatf("+STUCK_LANE=%0d, expected a lane from 1 to %0d", lane, LANES - 1));
  code = nack ? CODE_NACK : CODE_ACK;
  all = 8'((1 << LANES) - 1);

  // Take the stuck lane's words without rotation, so that the repeated word is whole
  u_link.set_rotation(BA, lane, 0);
  mlane_bring_up();
  mlane_print_skew();
  if (u_link.rotation[BA][lane] != 0)
    fail($sformatf("lane %0d from B to A locked with rotation %0d", lane, u_link.rotation[BA][lane]));
  mlane_set_interval(255);
  raise_error_threshold();

  // Shorten A's recovery timeout and B's ACK gap when asked, so that B sends more frame rows
  // and more of its ACKs follow a frame in the slot above the stuck lane
  if ($value$plusargs("RECOVERY_TIMEOUT_A=%d", recovery_timeout)) begin
    mlane_keep_table();
    apb_write(END_A, 12'h028, {4'd0, 12'(recovery_timeout), 8'd0, 8'd32});
    mlane_commit_expect($sformatf("RECOVERY_TIMEOUT %0d at A", recovery_timeout), END_A,
                        MLANE_COMMIT_DONE);
  end
  ack_gap = 8;
  ack_timeout = ACK_TIMEOUT;
  if ($value$plusargs("ACK_GAP_B=%d", ack_gap) | $value$plusargs("ACK_TIMEOUT_B=%d", ack_timeout)) begin
    mlane_keep_table();
    apb_write(END_B, 12'h024, {4'd0, 12'(ack_timeout), 8'd0, 8'(ack_gap)});
    mlane_commit_expect($sformatf("ACK_GAP %0d and ACK_TIMEOUT %0d at B", ack_gap, ack_timeout),
                        END_B, MLANE_COMMIT_DONE);
  end

  // Send 1- to 4-byte packets both ways, so that every frame is one row of three words and an
  // ACK of B can take the last slot of a row
  env.cfg.length_min = 1;
  env.cfg.length_max = 4;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  mlane_start_watch();
  start = now();
  mlane_run(3000);
  clear_all_counters();
  mlane_start_cause_watch();
  watch_from = now();

  // Freeze the lane at A on the next ACK or NACK, drawing NACKs with damaged SOFs from A to B
  $display("phase: lane %0d from B to A stuck on the next %s", lane, word_name);
  u_link.freeze_on(BA, lane, 32'h0000_00FF, 32'(code), 4'b0001);
  while (!u_link.frozen[BA][lane]) begin
    if (link_cycles(watch_from, now()) > 40000)
      fail($sformatf("no %s on lane %0d at A within 40000 link cycles", word_name, lane));
    if (nack) begin
      for (int l = 0; l < LANES && !u_link.frozen[BA][lane]; l++) begin
        if (l == lane) continue;
        inject(AB, l, INJECT_BURST, KIND_SOF, 0, 2, 500, hit, damage_time, hit_time);
        for (int wait_cycles = 0; hit && wait_cycles < 300 && !u_link.frozen[BA][lane]; wait_cycles++)
          run_link(1);
      end
    end else begin
      run_link(1);
    end
  end
  frozen_at = u_link.frozen_time[BA][lane];
  frames_at_freeze = env.link.new_frames[END_A];
  word = u_link.frozen_data[BA][lane];
  number = int'(word[13:8]);
  ahead = (env.link.next_new_seq[END_A] - number + SEQ_COUNT) % SEQ_COUNT;
  word_kind = classify_word(word, u_link.frozen_k[BA][lane]);
  $display("  lane %0d froze at link cycle %0d on %08x (K %04b): %s, sequence number %0d%s", lane,
           link_cycles(0, frozen_at), word, u_link.frozen_k[BA][lane], word_kind.name(), number,
           pick(nack, $sformatf(", recovery number %0d", word[19:16]), ""));
  $display("  A had sent %0d frames past the stuck number when the lane froze", ahead);
  if (u_link.frozen_k[BA][lane] != 4'b0001 || word[7:0] != code || crc8(word) != word[31:24] ||
      word[15:14] != 2'b00 || (!nack && word[23:16] != 8'h00) || (nack && word[23:20] != 4'h0))
    fail($sformatf("lane %0d froze on %08x, not a good %s word", lane, word, word_name));

  // Hold the lane stuck while A moves on. Damage the SOF of the frame numbered one below the
  // stuck number when A first sends it again, which puts the stuck number back in A's window.
  // A stuck NACK is acted on only after a NACK with another recovery number, so the frame that
  // A sends again on it is damaged as well, and B starts a new recovery for the same number.
  target = (number + SEQ_COUNT - 1) % SEQ_COUNT;
  most_past = ahead;
  early = 1'b0;
  early_done = !nack;
  early_cancelled = 1'b0;
  hit = 1'b0;
  hit_lane = -1;
  past_at_hit = 0;
  quiet_seen = 1'b0;
  past_at_quiet = 0;
  wrap_seen = 1'b0;
  wrap_live = 1'b0;
  foreach (wrap_armed[l]) wrap_armed[l] = 1'b0;
  longest_stall = 0;
  longest_nack_wait = 0;
  nack_waiting = 1'b0;
  nack_index = mlane_cause_nacks.size();
  room_waiting = 1'b0;
  frames_seen = env.link.new_frames[END_A];
  mlane_cause_stuck_lane = lane;
  forever begin
    run_link(1);
    #1ps;
    past = ahead + env.link.new_frames[END_A] - frames_at_freeze;
    if (past > most_past) most_past = past;

    // An ACK of B from a healthy lane that leaves A room must be followed by a new frame
    while (mlane_window_acks.size() > 0 &&
           mlane_window_acks[0].sent + MLANE_ACK_REACH * LINK_PERIOD <= now()) begin
      acked = past - (env.link.next_new_seq[END_A] - mlane_window_acks[0].expected + SEQ_COUNT) %
          SEQ_COUNT;
      if (past - acked < 16 && !room_waiting) begin
        room_waiting = 1'b1;
        room_since = now();
      end
      void'(mlane_window_acks.pop_front());
    end
    if (env.link.new_frames[END_A] != frames_seen || !mlane_a_link_up()) room_waiting = 1'b0;
    frames_seen = env.link.new_frames[END_A];
    if (room_waiting && link_cycles(room_since, now()) > longest_stall) begin
      longest_stall = int'(link_cycles(room_since, now()));
      stall_at = room_since;
    end

    // A NACK of B with a new recovery number that names a frame in A's window must start a replay
    while (nack_index < mlane_cause_nacks.size() &&
           mlane_cause_nacks[nack_index].sent + MLANE_ACK_REACH * LINK_PERIOD <= now()) begin
      if (!nack_waiting && mlane_a_link_up() &&
          (env.link.next_new_seq[END_A] - mlane_cause_nacks[nack_index].expected + SEQ_COUNT) %
          SEQ_COUNT <= 16) begin
        nack_waiting = 1'b1;
        nack_since = now();
        nack_number = mlane_cause_nacks[nack_index].expected;
      end
      nack_index++;
    end
    if (nack_waiting && (!mlane_a_link_up() ||
                         mlane_replayed_since(nack_number, nack_since - MLANE_ACK_REACH * LINK_PERIOD)))
      nack_waiting = 1'b0;
    if (nack_waiting && link_cycles(nack_since, now()) > longest_nack_wait) begin
      longest_nack_wait = int'(link_cycles(nack_since, now()));
      nack_stall_at = nack_since;
    end
    if (phy_rx_data[END_A][lane] !== word || phy_rx_k[END_A][lane] !== 4'b0001 ||
        phy_rx_cv[END_A][lane] !== 4'b0000 || phy_rx_lol[END_A][lane] !== 1'b0)
      fail($sformatf("lane %0d at A shows %08x K %04b CV %04b LOL %0d, expected the frozen %s %08x",
                     lane, phy_rx_data[END_A][lane], phy_rx_k[END_A][lane], phy_rx_cv[END_A][lane],
                     phy_rx_lol[END_A][lane], word_name, word));

    // Note the disconnect at A and the frame that brings the stuck number back
    if (!quiet_seen && phy_tx_quiet[END_A][lane]) begin
      quiet_seen = 1'b1;
      quiet_at = now();
      past_at_quiet = past;
    end
    if (!wrap_seen && past >= MLANE_WRAP_PAST) begin
      wrap_seen = 1'b1;
      wrap_at = now();
      wrap_live = !quiet_seen;
    end

    // Damage the first frame that A sends again on the stuck NACK, so that B starts a new
    // recovery for the same number while the stuck NACK still names a frame in A's window
    if (nack && !early) begin
      for (int l = 0; l < LANES; l++) begin
        hits_before[l] = u_link.hits[AB][l];
        if (!u_link.fault_idle[AB][l]) continue;
        u_link.burst(AB, l, 2, KIND_SOF, 0, 32'h00FF_00FF, {8'h00, 8'(number), 8'h00, CODE_SOF});
      end
      early = 1'b1;
    end
    for (int l = 0; l < LANES && !early_done; l++) begin
      if (u_link.hits[AB][l] != hits_before[l]) begin
        $display("  SOF of frame %0d, sent again on the stuck NACK, damaged on lane %0d %0d link cycles after the freeze",
                 number, l, link_cycles(frozen_at, u_link.hit_time[AB][l]));
        early_done = 1'b1;
      end
    end
    if (!early_done && link_cycles(frozen_at, now()) >= MLANE_EARLY_DAMAGE) begin
      $display("  SOF of frame %0d not sent again within %0d link cycles of the freeze", number,
               MLANE_EARLY_DAMAGE);
      early_done = 1'b1;
    end
    if (early_done && early && !early_cancelled) begin
      for (int l = 0; l < LANES; l++) u_link.cancel(AB, l);
      early_cancelled = 1'b1;
    end

    // Arm every lane from A to B for the SOF of the target frame
    if (past >= MLANE_WRAP_ARM && early_done && !hit && link_cycles(frozen_at, now()) >
                                                              MLANE_EARLY_DAMAGE) begin
      for (int l = 0; l < LANES; l++) begin
        if (wrap_armed[l]) continue;
        if (u_link.fault_idle[AB][l]) begin
          hits_before[l] = u_link.hits[AB][l];
          u_link.burst(AB, l, 2, KIND_SOF, 0, 32'h00FF_00FF, {8'h00, 8'(target), 8'h00, CODE_SOF});
          wrap_armed[l] = 1'b1;
        end else begin
          u_link.cancel(AB, l);
        end
      end
    end
    for (int l = 0; l < LANES && !hit; l++) begin
      if (wrap_armed[l] && u_link.hits[AB][l] != hits_before[l]) begin
        hit = 1'b1;
        hit_lane = l;
        hit_at = u_link.hit_time[AB][l];
        past_at_hit = past;
        for (int o = 0; o < LANES; o++) if (o != l) u_link.cancel(AB, o);
      end
    end
    if (hit && most_past >= MLANE_HOLD_PAST && link_cycles(hit_at, now()) >= 400) break;
    if (link_cycles(frozen_at, now()) > MLANE_STUCK_HOLD_LIMIT) break;
  end

  // Report how far A moved while the lane was stuck
  $display("  lane %0d held stuck for %0d link cycles, while A sent %0d frames past the stuck number %0d, so A moved at least %0d past it",
           lane, link_cycles(frozen_at, now()), most_past, number, most_past - 16);
  if (quiet_seen)
    $display("  lane %0d disconnected at A %0d link cycles after it froze, with A %0d frames past the stuck number",
             lane, link_cycles(frozen_at, quiet_at), past_at_quiet);
  else $display("  lane %0d not disconnected at A while it was stuck", lane);
  if (wrap_seen)
    $display("  A sent the 64th frame past the stuck number %0d link cycles after the freeze, %s",
             link_cycles(frozen_at, wrap_at), pick(wrap_live, "with the lane still active at A",
                                                  "after the lane was disconnected at A"));
  if (hit)
    $display("  SOF of frame %0d damaged on lane %0d at link cycle %0d, %0d frames past the stuck number",
             target, hit_lane, link_cycles(0, hit_at), past_at_hit);
  mlane_cause_stuck_lane = -1;
  $display("  longest wait of A for a new frame after an ACK of B on another lane left it room: %0d link cycles%s",
           longest_stall, pick(longest_stall > 0, $sformatf(" from link cycle %0d", link_cycles(0, stall_at)), ""));
  expect_range("link cycles that A sent no new frame with room left by an ACK from a healthy lane",
               longest_stall, 0, MLANE_ACK_STALL);
  $display("  longest wait of A for a replay after a NACK of B with a new recovery number: %0d link cycles%s",
           longest_nack_wait, pick(longest_nack_wait > 0, $sformatf(" from link cycle %0d", link_cycles(
           0, nack_stall_at)), ""));
  expect_range("link cycles that A started no replay on a NACK with a new recovery number",
               longest_nack_wait, 0, MLANE_ACK_STALL);
  mlane_count_replays(watch_from, 1'b1, replays);
  $display("  while stuck: %s", mlane_replays_text(replays));
  if (mlane_cause_nacks.size() > 0)
    $display("  B sent %0d NACKs with a new recovery number, the last naming frame %0d",
             mlane_cause_nacks.size(), mlane_cause_nacks[mlane_cause_nacks.size()-1].expected);
  expect_equal("replays with no cause of their own while the lane was stuck", replays.unexplained, 0);
  report_mismatches({"lane stuck on ", word_name, ", while stuck"});
  if (!wrap_seen)
    fail($sformatf("case not reached: A sent only %0d frames past the stuck number %0d in %0d link cycles with the lane stuck, 64 are needed",
                   most_past, number, MLANE_STUCK_HOLD_LIMIT));
  if (!hit)
    fail($sformatf("SOF of frame %0d from A to B not damaged while lane %0d was stuck", target, lane));
  if (past_at_hit < MLANE_WRAP_ARM)
    fail($sformatf("SOF of frame %0d damaged only %0d frames past the stuck number", target,
                   past_at_hit));
  if (most_past < MLANE_HOLD_PAST)
    fail($sformatf("A sent only %0d frames past the stuck number in %0d link cycles: its window stopped after the damaged frame %0d",
                   most_past, MLANE_STUCK_HOLD_LIMIT, target));

  // Release the lane and check that traffic still flows both ways
  u_link.stuck(BA, lane, 1'b0);
  for (int l = 0; l < LANES; l++) u_link.cancel(AB, l);
  for (int e = 0; e < ENDS; e++) delivered_before[e] = env.sb.delivered_total(e);
  mlane_run(1000);
  for (int e = 0; e < ENDS; e++)
    if (env.sb.delivered_total(e) == delivered_before[e])
      fail($sformatf("no packet from %s delivered in 1000 link cycles after the lane was released",
                     end_name(e)));

  // The lane comes back and rejoins, because the set is below its committed size
  mlane_expect_maps("stuck lane back", all, all, MLANE_REINIT_LIMIT + MLANE_SETTLE_WAIT);
  mlane_run(3000);

  // Every packet delivered once and in order, one disconnect, and a cause for every replay
  stop_traffic();
  wait_delivered({"lane stuck on ", word_name});
  mlane_stop_watch();
  mlane_cause_watch_on = 1'b0;
  print_traffic(start);
  check_credit_returned();
  mlane_count_replays(watch_from, 1'b1, replays);
  $display("  whole run: %s", mlane_replays_text(replays));
  expect_equal("replays with no cause of their own", replays.unexplained, 0);
  for (int e = 0; e < ENDS; e++) begin
    read_counters(e, c);
    print_counters(e, c);
    for (int l = 0; l < LANES; l++) begin
      expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", end_name(e), l), c.lane_disconnect[l],
                   l == lane ? 1 : 0);
      if (l == lane) continue;
      reference = lane_errors[e == END_B ? AB : BA][l] - lane_error_base[e == END_B ? AB : BA][l];
      expect_equal($sformatf("end %s RX_ERROR[%0d]", end_name(e), l), c.rx_error[l], reference);
    end
    if (e == END_A)
      expect_range("end A RETRY, at least one per replay seen and at most one per cause", c.retry,
                   replays.starts, replays.causes);
    expect_equal($sformatf("end %s EDAC_FAIL", end_name(e)), c.edac_fail, 0);
    expect_equal($sformatf("end %s DROP_TX_RESET", end_name(e)), c.drop_tx_reset, 0);
    expect_equal($sformatf("end %s DROP_RX_RESET", end_name(e)), c.drop_rx_reset, 0);
    expect_equal($sformatf("end %s DROP_CONTINUATION", end_name(e)), c.drop_continuation, 0);
  end
  report_mismatches({"lane stuck on ", word_name});
endtask
