// QoS tests: scheduling, babbling isolation, broadcast, live reconfiguration and statistics

localparam logic [11:0] QOS_REG_SLOT_CFG = 12'h030;
localparam logic [11:0] QOS_REG_BCAST_CFG = 12'h034;
localparam logic [11:0] QOS_REG_VC_THRESHOLD = 12'h084;
localparam logic [11:0] QOS_REG_VC_SLOTS_LO = 12'h088;
localparam logic [11:0] QOS_REG_VC_SLOTS_HI = 12'h08C;
localparam logic [31:0] QOS_LINK_CFG_DEFAULT = 32'h0000_4000;
localparam logic [31:0] QOS_VC_CFG_DEFAULT = 32'h0000_4000;
localparam logic [31:0] QOS_BCAST_CFG_DEFAULT = 32'h0000_0010;
localparam int QOS_STALL_LIMIT = 156;
localparam int QOS_RATE_TARGET = 90;
localparam int QOS_PACKET_WORDS = 64;
localparam int QOS_TAKE_LATENCY = FRAME_ROWS + 24;

typedef struct {
  logic [11:0] address;
  logic [31:0] value;
} qos_write_t;

ldg_tb_qos_pkg::qos_model_c qos;
bit qos_drip_on = 1'b0;
bit qos_polling = 1'b0;
logic [8:0] qos_clear_request[ENDS] = '{9'd0, 9'd0};
logic [31:0] qos_clear_seen[ENDS];
int qos_bc_lost_base[ENDS];
int qos_bc_stalls[ENDS];

// Charge every new frame to its channel's reference bucket
task automatic qos_watch_frames();
  forever begin
    @(negedge link_clk);
    qos.take_frames(END_A, env.link);
    qos.take_frames(END_B, env.link);
  end
endtask

// Time delivered beats per VC and count broadcast backpressure at one end
task automatic qos_watch_delivery(input int end_id);
  longint cycle;
  forever begin
    if (end_id == END_A) @(posedge user_clk[END_A]);
    else @(posedge user_clk[END_B]);
    cycle = link_cycles(0, now());
    for (int v = 0; v < VCS; v++)
    if (rx_tvalid[end_id][v] === 1'b1 && rx_tready[end_id][v] === 1'b1)
      qos.gap[1-end_id][v].beat(cycle);
    if (bc_tx_valid[end_id] === 1'b1 && bc_tx_ready[end_id] !== 1'b1) qos_bc_stalls[end_id]++;
  end
endtask

// Poll ISOLATION so that the reference knows when each flag was set
task automatic qos_watch_isolation(input int end_id);
  logic [31:0] value;
  longint since;
  longint issued;
  since = qos_cycle();
  while (qos_polling) begin
    issued = qos_cycle();
    apb_read(end_id, REG_ISOLATION, value);
    for (int c = 0; c < ldg_tb_qos_pkg::CHANNELS; c++)
    qos.bucket[end_id][c].observe(value[c], since, qos_cycle());
    since = issued;

    // Clear flags between polls, so that no read issued before the clear is taken as after it
    if (qos_clear_request[end_id] != '0) begin
      issued = qos_cycle();
      apb_write(end_id, REG_ISOLATION, 32'(qos_clear_request[end_id]));
      for (int c = 0; c < ldg_tb_qos_pkg::CHANNELS; c++)
      if (qos_clear_request[end_id][c]) qos.bucket[end_id][c].clear(issued);
      apb_read(end_id, REG_ISOLATION, qos_clear_seen[end_id]);
      for (int c = 0; c < ldg_tb_qos_pkg::CHANNELS; c++)
      qos.bucket[end_id][c].observe(qos_clear_seen[end_id][c], issued, qos_cycle());
      $display("  end %s ISOLATION cleared with %03x at link cycle %0d, reads %03x, reference %03x",
               end_name(end_id), qos_clear_request[end_id], issued, qos_clear_seen[end_id][8:0],
               qos.isolation_bits(end_id) & 32'h1FF);
      qos_clear_request[end_id] = '0;
      since = issued;
    end
    run_link(12);
  end
endtask

// Have the poller clear flags and wait until it has
task automatic qos_clear_isolation(input int end_id, input logic [8:0] mask);
  qos_clear_request[end_id] = mask;
  while (qos_clear_request[end_id] != '0) run_link(4);
endtask

// Bring the link up and start the reference
task automatic qos_start(input int stream);
  test_rng = new(env.cfg.seed, 32'h500 + 32'(stream));
  qos = new(LANES, VCS, FRAME_WORDS);
  qos_bc_stalls = '{0, 0};
  qos_bc_lost_base = '{0, 0};
  bring_up();
  fork
    qos_watch_frames();
    qos_watch_delivery(END_A);
    qos_watch_delivery(END_B);
  join_none
endtask

function automatic longint qos_cycle();
  return link_cycles(0, now());
endfunction

// Queue the registers of one VC
function automatic void qos_vc_writes(ref qos_write_t writes[$], input int vc, input int vc_priority,
                                      input int reservation, input int threshold);
  writes.push_back('{REG_VC_CFG + 12'(16 * vc), {16'd0, 8'(reservation), 5'd0, 3'(vc_priority)}});
  writes.push_back('{QOS_REG_VC_THRESHOLD + 12'(16 * vc), 32'(threshold)});
endfunction

function automatic void qos_slot_writes(ref qos_write_t writes[$], input int vc,
                                        input logic [63:0] mask);
  writes.push_back('{QOS_REG_VC_SLOTS_LO + 12'(16 * vc), mask[31:0]});
  writes.push_back('{QOS_REG_VC_SLOTS_HI + 12'(16 * vc), mask[63:32]});
endfunction

// Write shadows, commit and wait while the commit is pending
task automatic qos_commit(input int end_id, input qos_write_t writes[$], output int status,
                          output longint cycles_taken);
  logic [31:0] value;
  realtime start;
  foreach (writes[i]) apb_write(end_id, writes[i].address, writes[i].value);
  apb_write(end_id, REG_COMMIT, 1);
  start = now();
  do begin
    run_link(8);
    apb_read(end_id, REG_COMMIT_STATUS, value);
  end while (value[1:0] == 2'd1 && link_cycles(
      start, now()
  ) < 6000);
  status = int'(value[1:0]);
  cycles_taken = link_cycles(start, now());
endtask

task automatic qos_commit_done(input int end_id, input qos_write_t writes[$], input string what);
  int status;
  longint cycles_taken;
  qos_commit(end_id, writes, status, cycles_taken);
  if (status != 2)
    fail($sformatf(
         "end %s: commit of %s ended with COMMIT_STATUS %0d after %0d link cycles",
         end_name(
             end_id
         ),
         what,
         status,
         cycles_taken
         ));
endtask

task automatic qos_commit_both(input qos_write_t writes[$], input string what);
  qos_commit_done(END_A, writes, what);
  qos_commit_done(END_B, writes, what);
endtask

// Set the master bit at A, so that lane-set requests from both ends are settled
task automatic qos_set_master();
  qos_write_t writes[$];
  writes.push_back('{REG_LINK_CFG, QOS_LINK_CFG_DEFAULT | 32'h1});
  qos_commit_done(END_A, writes, "the master bit");
endtask

// Give one end's reference bucket its reservation and threshold
function automatic void qos_model_channel(input int end_id, input int channel,
                                          input int reservation, input int threshold,
                                          input bit full);
  qos.bucket[end_id][channel].configure(reservation, LANES, threshold, QOS_TAKE_LATENCY,
                                        qos_cycle(), full);
endfunction

// Commit a lane role table at both ends and wait until both show it in force
task automatic qos_lane_roles(input logic [7:0] active, input string what);
  qos_write_t writes[$];
  logic [31:0] status_a;
  logic [31:0] status_b;
  realtime start;
  for (int l = 0; l < LANES; l++) writes.push_back('{REG_LANE_CFG + 12'(4 * l), active[l] ? 0 : 1});
  qos_commit_done(END_A, writes, what);
  qos_commit_done(END_B, writes, what);
  start = now();
  do begin
    run_link(16);
    apb_read(END_A, REG_LINK_STATUS, status_a);
    apb_read(END_B, REG_LINK_STATUS, status_b);
  end while ((status_a[15:8] != active || status_a[23:16] != active || status_b[15:8] != active ||
              status_b[23:16] != active) && link_cycles(
      start, now()
  ) < 4000);
  $display("  %s: LINK_STATUS A %08x, B %08x", what, status_a, status_b);
  if (status_a[15:8] != active || status_a[23:16] != active || status_b[15:8] != active ||
      status_b[23:16] != active)
    fail($sformatf(
         "%s: lane maps at A %02x/%02x and B %02x/%02x, expected %02x",
         what,
         status_a[15:8],
         status_a[23:16],
         status_b[15:8],
         status_b[23:16],
         active
         ));
endtask

// Backlog or stop one stream
function automatic void qos_backlog(input int end_id, input int vc, input bit on);
  if (on) env.cfg.packets[end_id][vc] = -1;
  else if (env.cfg.packets[end_id][vc] < 0) env.cfg.packets[end_id][vc] = env.sb.accepted[end_id][vc];
endfunction

// Offer one more packet every period cycles while dripping is on
task automatic qos_drip(input int end_id, input int vc, input int period);
  while (qos_drip_on) begin
    run_link(period);
    if (qos_drip_on) env.cfg.packets[end_id][vc]++;
  end
endtask

// Payload rate over a window, per direction, and new frames per link cycle
task automatic qos_rate_window(input string what, input int warmup, input int window,
                               output real rate[ENDS], output real frames[ENDS],
                               output real messages[ENDS]);
  longint bytes_before[ENDS];
  int frames_before[ENDS];
  int messages_before[ENDS];
  int acks_before[ENDS];
  int fcts_before[ENDS];
  run_link(warmup);
  for (int e = 0; e < ENDS; e++) begin
    acks_before[e] = env.link.acks[e];
    fcts_before[e] = env.link.fcts[e];
    bytes_before[e] = env.sb.bytes_delivered[e];
    frames_before[e] = qos.new_frames[e];
    messages_before[e] = env.sb.bc_delivered[e];
  end
  for (int i = 0; i < 4; i++) begin
    run_link(window / 4);
    $display("  %s: %0d of %0d cycles measured", what, (i + 1) * (window / 4), window);
  end
  for (int e = 0; e < ENDS; e++) begin
    rate[e] = 100.0 * real'(env.sb.bytes_delivered[e] - bytes_before[e]) /
        (real'(4 * (window / 4) * 4 * LANES));
    frames[e] = real'(qos.new_frames[e] - frames_before[e]) / real'(4 * (window / 4));
    messages[e] = 1000.0 * real'(env.sb.bc_delivered[e] - messages_before[e]) /
        real'(4 * (window / 4));
    $display("  %s, %s to %s: payload %0.2f%% of the line rate, %0.3f new frames per link cycle, %0.1f broadcast messages per 1000 cycles, %0d ACK and %0d FCT words sent by %s",
             what, end_name(e), end_name(1 - e), rate[e], frames[e], messages[e],
             env.link.acks[e] - acks_before[e], env.link.fcts[e] - fcts_before[e], end_name(e));
  end
endtask

// Read every counter of one end and compare what a test caused
typedef struct {
  int lane_disconnect[TB_MAX_LANES];
  int retry_min;
  int retry_max;
  int crc8;
  int crc16;
  int bcast_drop;
  int babble;
  bit check_crc;
  bit check_lanes;
  bit skip_lane[TB_MAX_LANES];
} qos_expected_t;

function automatic qos_expected_t qos_clean();
  qos_expected_t expected;
  foreach (expected.lane_disconnect[l]) begin
    expected.lane_disconnect[l] = 0;
    expected.skip_lane[l] = 1'b0;
  end
  expected.retry_min = 0;
  expected.retry_max = 0;
  expected.crc8 = 0;
  expected.crc16 = 0;
  expected.bcast_drop = 0;
  expected.babble = 0;
  expected.check_crc = 1'b1;
  expected.check_lanes = 1'b1;
  return expected;
endfunction

task automatic qos_check_counters(input int end_id, input qos_expected_t expected);
  counters_t c;
  int direction;
  string name;
  name = end_name(end_id);
  direction = (end_id == END_B) ? AB : BA;
  read_counters(end_id, c);
  print_counters(end_id, c);
  for (int l = 0; l < TB_MAX_LANES; l++) begin
    if (expected.check_lanes && !expected.skip_lane[l])
      expect_equal($sformatf("end %s RX_ERROR[%0d]", name, l), c.rx_error[l],
                   l < LANES ? lane_errors[direction][l] - lane_error_base[direction][l] : 0);
    expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", name, l), c.lane_disconnect[l],
                 l < LANES ? expected.lane_disconnect[l] : 0);
  end
  expect_range($sformatf("end %s RETRY", name), c.retry, expected.retry_min, expected.retry_max);
  if (expected.check_crc) begin
    expect_equal($sformatf("end %s CRC8_ERR", name), c.crc8, expected.crc8);
    expect_equal($sformatf("end %s CRC16_ERR", name), c.crc16, expected.crc16);
  end
  expect_equal($sformatf("end %s EDAC_CORRECT", name), c.edac_correct, 0);
  expect_equal($sformatf("end %s EDAC_FAIL", name), c.edac_fail, 0);
  expect_equal($sformatf("end %s DROP_TX_RESET", name), c.drop_tx_reset, 0);
  expect_equal($sformatf("end %s DROP_RX_RESET", name), c.drop_rx_reset, 0);
  expect_equal($sformatf("end %s DROP_CONTINUATION", name), c.drop_continuation, 0);
  expect_equal($sformatf("end %s BCAST_DROP", name), c.bcast_drop, expected.bcast_drop);
  if (expected.babble >= 0) expect_equal($sformatf("end %s BABBLE", name), c.babble, expected.babble);
endtask

// Clear every counter and remember the broadcast losses so far
task automatic qos_clear_counters();
  clear_all_counters();
  for (int e = 0; e < ENDS; e++) qos_bc_lost_base[e] = bc_lost(e);
endtask

// Drain, check credit and broadcast, then the counters of both ends
task automatic qos_finish(input string what, input realtime start, input qos_expected_t expected_a,
                          input qos_expected_t expected_b);
  int lost[ENDS];
  qos_drip_on = 1'b0;
  finish_traffic(what, start);
  settle_broadcast(lost);
  expected_a.bcast_drop = lost[END_B] - qos_bc_lost_base[END_B];
  expected_b.bcast_drop = lost[END_A] - qos_bc_lost_base[END_A];
  qos_check_counters(END_A, expected_a);
  qos_check_counters(END_B, expected_b);
  report_mismatches("statistics");
endtask

// Longest delivery gaps of the backlogged VCs over one window
task automatic qos_gap_window_start();
  for (int e = 0; e < ENDS; e++) for (int v = 0; v < VCS; v++) qos.gap[e][v].start(qos_cycle());
endtask

task automatic qos_gap_window_stop(input string what, output longint gaps[ENDS][TB_MAX_VCS],
                                   output longint worst);
  string text;
  worst = 0;
  text  = "";
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < TB_MAX_VCS; v++) gaps[e][v] = 0;
    for (int v = 0; v < VCS; v++) begin
      qos.gap[e][v].stop(qos_cycle());
      gaps[e][v] = qos.gap[e][v].longest;
      if (gaps[e][v] > worst) worst = gaps[e][v];
      text = {text, $sformatf(" %s%0d:%0d", end_name(e), v, gaps[e][v])};
    end
  end
  $display("  %s: longest delivery gap %0d link cycles (per source end and vc:%s)", what, worst,
           text);
endtask

// ---------------------------------------------------------------------------

// Payload rate with 256-byte packets, then one-row frames, short packets and broadcast
task automatic test_qos_throughput();
  int window;
  qos_write_t writes[$];
  realtime start;
  real rate[ENDS];
  real frames[ENDS];
  real messages[ENDS];
  real bound;
  bit both_ways;
  if (!$value$plusargs("WINDOW=%d", window)) window = 20000;

  // The target with both ways backlogged is checked only when asked for
  both_ways = $test$plusargs("BOTH_WAYS");
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  env.cfg.bc_ready_percent = 100;
  env.cfg.bc_gap_percent = 0;
  qos_start(1);
  start = now();

  // Reserve the whole link for vc 0, which carries the load
  qos_vc_writes(writes, 0, 0, 255, 0);
  qos_commit_both(writes, "vc 0 reservation");

  $display("phase: vc 0 of A backlogged with 256-byte packets");
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  qos_backlog(END_A, 0, 1'b1);
  qos_rate_window("256-byte packets one way", 3000, window, rate, frames, messages);
  if (rate[END_A] < QOS_RATE_TARGET)
    env.mismatches.push_back($sformatf(
                             "payload rate one way %0.2f%%, target %0d%%", rate[END_A], QOS_RATE_TARGET));

  $display("phase: vc 0 backlogged with 256-byte packets both ways");
  qos_backlog(END_B, 0, 1'b1);
  qos_rate_window("256-byte packets both ways", 3000, window, rate, frames, messages);
  for (int e = 0; e < ENDS; e++)
  if (both_ways && rate[e] < QOS_RATE_TARGET)
    env.mismatches.push_back($sformatf(
                             "payload rate %s to %s with both ways backlogged %0.2f%%, target %0d%%",
                             end_name(
                                 e
                             ),
                             end_name(
                                 1 - e
                             ),
                             rate[e],
                             QOS_RATE_TARGET
                             ));
  $display("  control words sent back by B over the run: %0d ACK, %0d FCT", env.link.acks[END_B],
           env.link.fcts[END_B]);

  $display("phase: vc 0 of A backlogged with one-row packets of %0d bytes", 4 * LANES);
  qos_backlog(END_B, 0, 1'b0);
  env.cfg.length_min = 4 * LANES;
  env.cfg.length_max = 4 * LANES;
  qos_rate_window("one-row packets", 2000, window, rate, frames, messages);
  bound = real'(LANES) / real'(LANES + 2) * real'(ALIGN_INTERVAL) / real'(ALIGN_INTERVAL + 2);
  $display("  one-row frames: %0.3f per link cycle, %0.3f if the lanes were full of SOF, payload and END words",
           frames[END_A], bound);

  $display("phase: vc 0 of A backlogged with 1-byte packets");
  env.cfg.length_min = 1;
  env.cfg.length_max = 1;
  qos_rate_window("1-byte packets", 2000, window, rate, frames, messages);
  bound = real'(LANES) / 3.0 * real'(ALIGN_INTERVAL) / real'(ALIGN_INTERVAL + 2);
  if (bound > 1.0) bound = 1.0;
  $display("  one-word frames: %0.3f per link cycle, one row per link cycle allows %0.3f",
           frames[END_A], bound);

  $display("phase: every vc both ways with 1 to %0d bytes, broadcast backlogged at both ends",
           4 * LANES);
  env.cfg.length_max = 4 * LANES;
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) qos_backlog(e, v, 1'b1);
    env.cfg.bc_messages[e] = env.sb.bc_sent[e] + 100000;
  end
  qos_rate_window("short packets and broadcast", 2000, window, rate, frames, messages);
  for (int e = 0; e < ENDS; e++) begin
    env.cfg.bc_messages[e] = env.sb.bc_sent[e] + 1;
    if (messages[e] <= 0.0)
      env.mismatches.push_back($sformatf(
                               "no broadcast message from %s delivered beside short packets",
                               end_name(
                                   e
                               )));
  end
  report_mismatches("throughput");
  qos_finish("throughput", start, qos_clean(), qos_clean());
endtask

// ---------------------------------------------------------------------------

// Roles of the VCs in the babbling test, by vc mod 4
localparam int QOS_ROLE_BABBLER = 0;
localparam int QOS_ROLE_OFF = 1;
localparam int QOS_ROLE_WITHIN = 2;
localparam int QOS_ROLE_TIGHT = 3;

function automatic int qos_role(input int vc);
  return vc % 4;
endfunction

// A VC past its reservation is isolated and then held to its bucket; VCs within
// theirs, and one with detection off, are not isolated; broadcast likewise
task automatic test_qos_babble();
  int reservation[TB_MAX_VCS];
  int threshold[TB_MAX_VCS];
  int hold;
  int messages;
  int bc_reservation;
  int bc_threshold;
  int takes_before;
  real margin;
  bit all_isolated;
  qos_write_t writes[$];
  realtime start;
  realtime wait_start;
  logic [31:0] value;
  counters_t counters;
  qos_expected_t expected[ENDS];
  if (!$value$plusargs("HOLD=%d", hold)) hold = 12000;
  if (!$value$plusargs("MESSAGES=%d", messages)) messages = 60;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  env.cfg.bc_gap_percent = 0;
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  qos_start(2);
  start = now();

  // Reservations and thresholds per role, the same at both ends
  bc_reservation = 1;
  bc_threshold = 30;
  for (int v = 0; v < VCS; v++) begin
    case (qos_role(v))
      QOS_ROLE_BABBLER: begin
        reservation[v] = 16;
        threshold[v] = 512;
      end
      QOS_ROLE_OFF: begin
        reservation[v] = 8;
        threshold[v] = 0;
      end
      QOS_ROLE_WITHIN: begin
        reservation[v] = 64;
        threshold[v] = 256;
      end
      default: begin
        reservation[v] = 32;
        threshold[v] = 64;
      end
    endcase
    qos_vc_writes(writes, v, 0, reservation[v], threshold[v]);
  end
  writes.push_back('{QOS_REG_BCAST_CFG, {16'(bc_threshold), 8'd0, 8'(bc_reservation)}});
  qos_commit_both(writes, "reservations and thresholds");

  // Let every bucket fill, then start the reference from full buckets
  run_link(1500);
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) qos_model_channel(e, v, reservation[v], threshold[v], 1'b1);
    qos_model_channel(e, ldg_tb_qos_pkg::BROADCAST, bc_reservation, bc_threshold, 1'b1);
  end
  qos_polling = 1'b1;
  fork
    qos_watch_isolation(END_A);
    qos_watch_isolation(END_B);
  join_none

  $display("phase: babbling and detection-off VCs backlogged, the others within their reservations, broadcast from A backlogged");
  qos_drip_on = 1'b1;
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) begin
      if (qos_role(v) inside {QOS_ROLE_BABBLER, QOS_ROLE_OFF}) begin
        qos_backlog(e, v, 1'b1);
      end else begin
        automatic int end_id = e;
        automatic int vc = v;
        automatic int period = 2 * QOS_PACKET_WORDS * 256 / (reservation[v] * LANES);
        fork
          qos_drip(end_id, vc, period);
        join_none
      end
    end
  end
  env.cfg.bc_messages[END_A] = messages;

  // Wait until the reference sees every babbler cross its threshold
  wait_start = now();
  do begin
    run_link(50);
    all_isolated = qos.bucket[END_A][ldg_tb_qos_pkg::BROADCAST].predicted;
    for (int e = 0; e < ENDS; e++)
    for (int v = 0; v < VCS; v++)
    if (qos_role(v) == QOS_ROLE_BABBLER && !qos.bucket[e][v].predicted) all_isolated = 1'b0;
  end while (!all_isolated && link_cycles(
      wait_start, now()
  ) < 30000);
  if (!all_isolated) fail("the reference saw no babbler cross its threshold within 30000 link cycles");
  $display("phase: babblers held for %0d link cycles", hold);
  run_link(hold);
  qos_babble_report("after isolation");

  // Clear vc 0 at A, which babbles again and is isolated a second time
  $display("phase: clear the isolation of vc 0 at A, reference bucket %0.1f words, threshold -%0d",
           qos.bucket[END_A][0].level_words(), threshold[0]);
  takes_before = qos.bucket[END_A][0].takes;
  qos.bucket[END_A][0].trace_until = qos_cycle() + 2000;
  qos_clear_isolation(END_A, 9'h1);

  // The reference bucket is an upper bound, short by the frames still on their way to the port
  margin = qos.bucket[END_A][0].level_words() + real'(threshold[0]);
  if (margin < 0.0 || margin > real'(FRAME_WORDS + qos.bucket[END_A][0].allowance))
    expect_equal("end A ISOLATION of vc 0 right after its clear", qos_clear_seen[END_A][0],
                 qos.bucket[END_A][0].predicted);
  else $display("  reference bucket too close to the threshold to predict the flag after the clear");
  report_mismatches("isolation clear");
  wait_start = now();
  while (!qos.bucket[END_A][0].predicted && link_cycles(wait_start, now()) < 30000) run_link(50);
  if (!qos.bucket[END_A][0].predicted)
    fail($sformatf(
         "vc 0 of A was not isolated again within 30000 link cycles after its flag was cleared, %0d frames sent since",
         qos.bucket[END_A][0].takes - takes_before
         ));
  run_link(hold / 2);
  qos_babble_report("after the second isolation");

  // Turn detection off and release everything, then drain
  $display("phase: thresholds to zero, isolation cleared, drain");
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) qos_model_channel(e, v, reservation[v], 0, 1'b0);
    qos_model_channel(e, ldg_tb_qos_pkg::BROADCAST, bc_reservation, 0, 1'b0);
  end
  writes.delete();
  for (int v = 0; v < VCS; v++) qos_vc_writes(writes, v, 0, reservation[v], 0);
  writes.push_back('{QOS_REG_BCAST_CFG, {16'd0, 8'd0, 8'(bc_reservation)}});
  for (int e = 0; e < ENDS; e++) expected[e] = qos_clean();
  for (int e = 0; e < ENDS; e++) expected[e].babble = qos.isolations(e);
  qos_commit_both(writes, "thresholds of zero");
  qos_polling = 1'b0;
  run_link(100);
  for (int e = 0; e < ENDS; e++) begin
    for (int c = 0; c < ldg_tb_qos_pkg::CHANNELS; c++) qos.bucket[e][c].clear(qos_cycle());
    apb_write(e, REG_ISOLATION, 32'h1FF);
  end
  if (qos.violations() > 0) fail(qos.first_violation());
  qos_finish("babble", start, expected[END_A], expected[END_B]);
  if (qos.violations() > 0) fail(qos.first_violation());
endtask

// Compare ISOLATION and BABBLE with the reference and report the held rates
task automatic qos_babble_report(input string what);
  logic [31:0] value;
  counters_t counters;
  ldg_tb_qos_pkg::bucket_c bucket;
  real held_rate;
  real reserved_rate;
  for (int e = 0; e < ENDS; e++) begin
    apb_read(e, REG_ISOLATION, value);
    $display("  %s: end %s ISOLATION %03x, reference %03x", what, end_name(e), value[8:0],
             qos.isolation_bits(e) & 32'h1FF);
    expect_equal($sformatf("end %s ISOLATION %s", end_name(e), what), value & 32'h1FF,
                 qos.isolation_bits(e) & 32'h1FF);
    read_counters(e, counters);
    expect_equal($sformatf("end %s BABBLE %s", end_name(e), what), counters.babble,
                 qos.isolations(e));
    for (int c = 0; c < ldg_tb_qos_pkg::CHANNELS; c++) begin
      bucket = qos.bucket[e][c];
      if (!bucket.held) continue;
      held_rate = real'(bucket.words_held) / real'(qos_cycle() - bucket.seen_cycle);
      reserved_rate = real'(bucket.gain) / 256.0;
      $display("  %s since its flag was seen: %0d frames, %0.4f words per link cycle against a reservation of %0.4f, lowest balance at a start %0.1f words, closest to the bound %0.1f words",
               bucket.name, bucket.takes_held, held_rate, reserved_rate,
               real'(bucket.lowest_balance) / 256.0, real'(bucket.worst_excess) / 256.0);
    end
  end
  if (qos.violations() > 0) fail(qos.first_violation());
  report_mismatches($sformatf("isolation %s", what));
endtask

// ---------------------------------------------------------------------------

// Stall of every backlogged VC across live changes: its longest delivery gap
// across the change, less the longer of its gaps without a change under the
// settings before and after, against 156 link cycles. A priority change is
// held to the wait that the scheduling rules allow instead, because after it
// a low priority waits by rule until the higher ones have spent their buckets.
task automatic test_qos_live();
  int window;
  longint baseline[ENDS][TB_MAX_VCS];
  longint worst_gap;
  longint worst_stall;
  qos_write_t writes[$];
  realtime start;
  logic [7:0] all_lanes;
  int reservation[TB_MAX_VCS];
  int vc_priority[TB_MAX_VCS];
  if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  qos_start(3);
  if (LANES > 1) qos_set_master();
  start = now();
  all_lanes = 8'((1 << LANES) - 1);
  for (int e = 0; e < ENDS; e++) for (int v = 0; v < VCS; v++) qos_backlog(e, v, 1'b1);
  run_link(3000);

  $display("phase: every vc backlogged both ways, no change");
  qos_gap_window_start();
  run_link(window);
  qos_gap_window_stop("no change", baseline, worst_gap);
  worst_stall = 0;

  // Priorities with reservations that fill the link, so that no bucket sinks, then back
  for (int v = 0; v < VCS; v++) begin
    reservation[v] = (256 + VCS - 1) / VCS > 255 ? 255 : (256 + VCS - 1) / VCS;
    vc_priority[v] = v % 8;
  end
  qos_live_settings(writes, reservation, vc_priority);
  qos_live_priority_step("priorities changed", writes, window, reservation, vc_priority,
                         baseline);
  for (int v = 0; v < VCS; v++) vc_priority[v] = 0;
  qos_live_settings(writes, reservation, vc_priority);
  qos_live_priority_step("priorities back to equal", writes, window, reservation, vc_priority,
                         baseline);

  // Reservations, then back to equal shares
  for (int v = 0; v < VCS; v++) reservation[v] = 224 / VCS - 8 + 16 * (v % 2);
  qos_live_settings(writes, reservation, vc_priority);
  qos_live_step("reservations changed", writes, '0, window, baseline, worst_stall);
  for (int v = 0; v < VCS; v++) reservation[v] = 64;
  qos_live_settings(writes, reservation, vc_priority);
  qos_live_step("reservations back to equal", writes, '0, window, baseline, worst_stall);

  // Reservations and priorities changed in one commit, then back, held to the stall target
  writes.delete();
  for (int v = 0; v < VCS; v++) qos_vc_writes(writes, v, v % 8, 224 / VCS - 8 + 16 * (v % 2), 0);
  qos_live_step("reservations and priorities changed", writes, '0, window, baseline, worst_stall);
  writes.delete();
  for (int v = 0; v < VCS; v++) qos_vc_writes(writes, v, 0, 64, 0);
  qos_live_step("reservations and priorities back to equal", writes, '0, window, baseline,
                worst_stall);

  // Lane-set changes: retire the top lane to hot spare, bring it back, then lane 0.
  // One lane fewer must still carry a full frame, or the frame limit changes.
  if (LANES > 1 && 32 * (LANES - 1) >= FRAME_WORDS) begin
    writes.delete();
    qos_live_step("top lane to hot spare", writes, all_lanes & ~(8'(1) << (LANES - 1)), window,
                  baseline, worst_stall);
    qos_live_step("top lane active again", writes, all_lanes, window, baseline, worst_stall);
    qos_live_step("lane 0 to hot spare", writes, all_lanes & ~8'(1), window, baseline,
                  worst_stall);
    qos_live_step("lane 0 active again", writes, all_lanes, window, baseline, worst_stall);
  end

  $display("stall: worst %0d link cycles over every change and vc, limit %0d", worst_stall,
           QOS_STALL_LIMIT);
  report_mismatches("live changes");
  qos_finish("live", start, qos_clean(), qos_clean());
endtask

function automatic void qos_live_settings(ref qos_write_t writes[$],
                                          input int reservation[TB_MAX_VCS],
                                          input int vc_priority[TB_MAX_VCS]);
  writes.delete();
  for (int v = 0; v < VCS; v++) qos_vc_writes(writes, v, vc_priority[v], reservation[v], 0);
endfunction

// Longest wait of a backlogged VC after a priority change that the scheduling
// rules allow, in link cycles. With reservations that fill the link, no VC is
// served while others hold a positive bucket and its own stays above minus two
// frames, so it turns positive within two frames of its own gain. While it
// waits with a positive bucket, only VCs of at least its priority are served,
// each until its bucket (at most twice FRAME_WORDS, plus one frame in flight)
// is spent, while the link carries at least capacity words a cycle. The
// capacity is the payload line rate with SOF, END and ALIGN rows, less 5%.
// Returns -1 when the others' reservations fill that capacity.
function automatic longint qos_priority_wait(input int vc, input int reservation[TB_MAX_VCS],
                                             input int vc_priority[TB_MAX_VCS]);
  real capacity;
  real others_gain;
  real others_bucket;
  real own_gain;
  capacity = 0.95 * real'(LANES) * real'(FRAME_WORDS) / real'(FRAME_WORDS + 2) *
      real'(ALIGN_INTERVAL) / real'(ALIGN_INTERVAL + 2);
  own_gain = real'(reservation[vc] * LANES) / 256.0;
  others_gain = 0.0;
  others_bucket = 0.0;
  for (int v = 0; v < VCS; v++) begin
    if (v == vc || vc_priority[v] < vc_priority[vc]) continue;
    others_gain += real'(reservation[v] * LANES) / 256.0;
    others_bucket += 3.0 * real'(FRAME_WORDS);
  end
  if (own_gain <= 0.0 || others_gain >= capacity) return -1;
  return longint'(2.0 * real'(FRAME_WORDS) / own_gain + others_bucket / (capacity - others_gain)) +
      2 * QOS_TAKE_LATENCY;
endfunction

// A priority change: the longest gap across it against the rules' wait
task automatic qos_live_priority_step(input string what, input qos_write_t writes[$],
                                      input int window, input int reservation[TB_MAX_VCS],
                                      input int vc_priority[TB_MAX_VCS],
                                      inout longint baseline[ENDS][TB_MAX_VCS]);
  longint across[ENDS][TB_MAX_VCS];
  longint after[ENDS][TB_MAX_VCS];
  longint worst_gap;
  longint allowed;
  $display("phase: %s", what);
  qos_gap_window_start();
  run_link(500);
  qos_commit_both(writes, what);
  run_link(window);
  qos_gap_window_stop({what, ", across the change"}, across, worst_gap);
  qos_gap_window_start();
  run_link(window);
  qos_gap_window_stop({what, ", after the change"}, after, worst_gap);
  for (int v = 0; v < VCS; v++) begin
    allowed = qos_priority_wait(v, reservation, vc_priority);
    for (int e = 0; e < ENDS; e++) begin
      $display("  %s: vc %0d from %s waited %0d link cycles across the change, the rules allow %0s",
               what, v, end_name(e), across[e][v],
               allowed < 0 ? "any wait" : $sformatf("%0d", allowed));
      if (allowed >= 0 && across[e][v] > allowed)
        env.mismatches.push_back($sformatf(
                                 "%s: vc %0d from %s waited %0d link cycles, the scheduling rules allow %0d",
                                 what,
                                 v,
                                 end_name(
                                     e
                                 ),
                                 across[e][v],
                                 allowed
                                 ));
    end
  end
  baseline = after;
endtask

// One change: a window across it and a window after it, both against the baseline
task automatic qos_live_step(input string what, input qos_write_t writes[$],
                             input logic [7:0] lanes, input int window,
                             inout longint baseline[ENDS][TB_MAX_VCS], inout longint worst_stall);
  longint across[ENDS][TB_MAX_VCS];
  longint after[ENDS][TB_MAX_VCS];
  longint worst_gap;
  longint stall;
  longint change_worst;
  $display("phase: %s", what);
  qos_gap_window_start();
  run_link(500);
  if (lanes != '0) qos_lane_roles(lanes, what);
  else qos_commit_both(writes, what);
  run_link(window);
  qos_gap_window_stop({what, ", across the change"}, across, worst_gap);
  qos_gap_window_start();
  run_link(window);
  qos_gap_window_stop({what, ", after the change"}, after, worst_gap);
  change_worst = 0;
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) begin
      stall = across[e][v] - (baseline[e][v] > after[e][v] ? baseline[e][v] : after[e][v]);
      if (stall > change_worst) change_worst = stall;
      if (stall > QOS_STALL_LIMIT)
        env.mismatches.push_back($sformatf(
                                 "%s: vc %0d from %s waited %0d link cycles across the change, %0d more than without it, limit %0d",
                                 what,
                                 v,
                                 end_name(
                                     e
                                 ),
                                 across[e][v],
                                 stall,
                                 QOS_STALL_LIMIT
                                 ));
    end
  end
  $display("  %s: stall %0d link cycles at most", what, change_worst);
  if (change_worst > worst_stall) worst_stall = change_worst;
  baseline = after;
endtask

// ---------------------------------------------------------------------------

// Shares of backlogged VCs by reservation and priority, time slots, and
// degradation as lanes fail one by one
task automatic test_qos_shares();
  int window;
  int reservation[TB_MAX_VCS];
  int vc_priority[TB_MAX_VCS];
  real reserved[TB_MAX_VCS];
  int weight;
  qos_write_t writes[$];
  realtime start;
  int failed_lanes;
  logic [7:0] active;
  logic [31:0] status;
  realtime wait_start;
  int top;
  int top_slots;
  int slot_period;
  longint span;
  int frames_before;
  if (!$value$plusargs("WINDOW=%d", window)) window = 12000;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;

  // Mixed packet lengths, where frames carry fewer words than FRAME_WORDS
  if ($test$plusargs("MIXED")) begin
    env.cfg.length_min = 1;
    env.cfg.length_max = 1100;
  end
  $display("packets of %0d to %0d bytes", env.cfg.length_min, env.cfg.length_max);
  qos_start(4);
  if (LANES > 1) qos_set_master();
  start = now();

  // Reservations in proportion to vc + 1, summing to 7/8 of the link, priority by vc
  weight = VCS * (VCS + 1) / 2;
  for (int v = 0; v < VCS; v++) begin
    reservation[v] = 224 * (v + 1) / weight;
    vc_priority[v] = v % 8;
    reserved[v] = real'(reservation[v] * LANES) / 256.0;
    qos_vc_writes(writes, v, vc_priority[v], reservation[v], 0);
  end
  qos_commit_both(writes, "reservations and priorities");
  for (int v = 0; v < VCS; v++) qos_backlog(END_A, v, 1'b1);
  qos_shares_window($sformatf("%0d lanes", LANES), window, reserved, vc_priority);

  // Time slots: the top vc in slots 0 to 15 only, vc 0 in none
  top = VCS - 1;
  slot_period = 32;
  top_slots = 16;
  $display("phase: slot period %0d, vc %0d in slots 0 to %0d only%s", slot_period, top,
           top_slots - 1, pick(VCS > 1, ", vc 0 in no slot", ""));
  writes.delete();
  writes.push_back('{QOS_REG_SLOT_CFG, 32'(slot_period)});
  qos_slot_writes(writes, top, 64'hFFFF);
  if (VCS > 1) qos_slot_writes(writes, 0, 64'h0);
  qos_commit_done(END_A, writes, "slot masks");
  run_link(3 * QOS_TAKE_LATENCY);
  qos.sof_cycles[END_A][top].delete();
  frames_before = qos.bucket[END_A][0].takes;
  qos.recording = 1'b1;
  run_link(3 * 64 * slot_period);
  qos.recording = 1'b0;
  span = ldg_tb_qos_pkg::circular_span(qos.sof_cycles[END_A][top], 64 * slot_period);
  $display("  vc %0d: %0d frames, all within %0d link cycles of each %0d-cycle rotation, slots allow %0d",
           top, qos.sof_cycles[END_A][top].size(), span, 64 * slot_period,
           top_slots * slot_period);
  if (qos.sof_cycles[END_A][top].size() == 0)
    env.mismatches.push_back($sformatf("vc %0d sent nothing in its slots", top));
  if (span > top_slots * slot_period + QOS_TAKE_LATENCY)
    env.mismatches.push_back($sformatf(
                             "vc %0d sent over %0d link cycles of each rotation, its slots last %0d",
                             top,
                             span,
                             top_slots * slot_period
                             ));
  if (VCS > 1) begin
    $display("  vc 0: %0d frames with no slot", qos.bucket[END_A][0].takes - frames_before);
    if (qos.bucket[END_A][0].takes != frames_before)
      env.mismatches.push_back($sformatf(
                               "vc 0 sent %0d frames with an empty slot mask",
                               qos.bucket[END_A][0].takes - frames_before
                               ));
  end
  report_mismatches("time slots");
  writes.delete();
  writes.push_back('{QOS_REG_SLOT_CFG, 32'd64});
  qos_slot_writes(writes, top, '1);
  qos_slot_writes(writes, 0, '1);
  qos_commit_done(END_A, writes, "slot masks back");

  // Fail lanes from the top while 32 words per lane still fill a frame, so the frame limit holds
  active = 8'((1 << LANES) - 1);
  failed_lanes = 0;
  while (LANES > 1 && 32 * ($countones(active) - 1) >= FRAME_WORDS) begin
    int lane;
    lane = LANES - 1 - failed_lanes;
    $display("phase: lane %0d stuck in both directions", lane);
    u_link.stuck(AB, lane, 1'b1);
    u_link.stuck(BA, lane, 1'b1);
    check_enable[AB][lane] = 1'b0;
    check_enable[BA][lane] = 1'b0;
    active[lane] = 1'b0;
    failed_lanes++;
    wait_start = now();
    do begin
      run_link(16);
      apb_read(END_A, REG_LINK_STATUS, status);
    end while (status[15:8] != active && link_cycles(
        wait_start, now()
    ) < 5000);
    $display("  LINK_STATUS at A %08x after %0d link cycles", status, link_cycles(wait_start, now()
             ));
    if (status[15:8] != active)
      fail($sformatf("lane %0d failed but A still sends on lanes %02x", lane, status[15:8]));
    qos_shares_window($sformatf("%0d lanes after a failure", $countones(active)), window,
                      reserved, vc_priority);
  end

  qos_shares_finish(start, failed_lanes);
endtask

// Measure the share of every vc from A and compare it with the reference
task automatic qos_shares_window(input string what, input int window,
                                 input real reserved[TB_MAX_VCS], input int vc_priority[TB_MAX_VCS]);
  longint words_before[TB_MAX_VCS];
  real measured[TB_MAX_VCS];
  real expected[TB_MAX_VCS];
  real capacity;
  real tolerance;
  run_link(2000);
  for (int v = 0; v < VCS; v++) words_before[v] = qos.bucket[END_A][v].words;
  run_link(window);
  capacity = 0.0;
  for (int v = 0; v < VCS; v++) begin
    measured[v] = real'(qos.bucket[END_A][v].words - words_before[v]) / real'(window);
    capacity += measured[v];
  end
  ldg_tb_qos_pkg::expected_shares(capacity, VCS, reserved, vc_priority, expected);
  $display("  %s: %0.3f payload words per link cycle from A", what, capacity);
  for (int v = 0; v < VCS; v++) begin
    tolerance = 0.05 + 0.05 * expected[v];
    $display("    vc %0d priority %0d reserved %0.3f: measured %0.3f, reference %0.3f", v,
             vc_priority[v], reserved[v], measured[v], expected[v]);
    if (measured[v] < expected[v] - tolerance || measured[v] > expected[v] + tolerance)
      env.mismatches.push_back($sformatf(
                               "%s: vc %0d got %0.3f words per cycle, reference %0.3f",
                               what,
                               v,
                               measured[v],
                               expected[v]
                               ));
  end
  report_mismatches($sformatf("shares with %s", what));
endtask

task automatic qos_shares_finish(input realtime start, input int failed_lanes);
  qos_expected_t expected;
  expected = qos_clean();
  if (failed_lanes > 0) begin
    // Stuck lanes count missing ALIGN pairs until they disconnect, which the
    // lane-error reference does not follow, and frames in flight on them are sent again
    expected.retry_max = 64;
    expected.check_crc = 1'b0;
    for (int l = LANES - failed_lanes; l < LANES; l++) begin
      expected.lane_disconnect[l] = 1;
      expected.skip_lane[l] = 1'b1;
    end
  end
  qos_finish("shares", start, expected, expected);
endtask

// ---------------------------------------------------------------------------

// Random reconfiguration at both ends while traffic runs both ways
task automatic test_qos_reconfig();
  int steps;
  realtime start;
  qos_write_t writes[$];
  logic [7:0] active;
  int end_id;
  int changes;
  int lane_changes;
  string what;
  if (!$value$plusargs("STEPS=%d", steps)) steps = 30;
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 80;
  qos_start(5);
  if (LANES > 1) qos_set_master();
  start = now();
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < VCS; v++) qos_backlog(e, v, 1'b1);
    env.cfg.bc_messages[e] = 50 * steps;
  end
  env.cfg.bc_gap_percent = 90;
  run_link(2000);
  lane_changes = 0;

  for (int step = 0; step < steps; step++) begin
    end_id = test_rng.below(ENDS);
    writes.delete();
    what = "";
    changes = test_rng.range(1, 3);
    for (int c = 0; c < changes; c++) begin
      int vc;
      logic [63:0] mask;
      vc = test_rng.below(VCS);
      case (test_rng.below(7))
        0: begin
          qos_vc_writes(writes, vc, test_rng.below(8), test_rng.range(16, 160),
                        test_rng.percent(50) ? 0 : test_rng.range(512, 8192));
          what = {what, $sformatf(" vc %0d priority, reservation and threshold", vc)};
        end
        1: begin
          mask = {test_rng.next() | test_rng.next(), test_rng.next() | test_rng.next()};
          qos_slot_writes(writes, vc, mask);
          what = {what, $sformatf(" vc %0d slots %016x", vc, mask)};
        end
        2: begin
          writes.push_back('{QOS_REG_SLOT_CFG, 32'(test_rng.range(16, 256))});
          what = {what, " slot period"};
        end
        3: begin
          writes.push_back('{QOS_REG_BCAST_CFG, {
                             16'(test_rng.percent(50) ? 0 : test_rng.range(64, 1024)),
                             8'd0,
                             8'(test_rng.range(2, 64))
                             }});
          what = {what, " broadcast reservation and threshold"};
        end
        4: begin
          writes.push_back('{REG_ERROR_CFG, {8'd0, 8'(test_rng.range(8, 32)), 16'(ERROR_WINDOW)}});
          what = {what, " error threshold"};
        end
        5: begin
          qos_slot_writes(writes, vc, '1);
          qos_vc_writes(writes, vc, 0, 64, 0);
          what = {what, $sformatf(" vc %0d defaults", vc)};
        end
        default: what = {what, " nothing"};
      endcase
    end
    $display("step %0d at link cycle %0d: end %s commits%s", step, qos_cycle(), end_name(end_id),
             what);
    qos_commit_done(end_id, writes, what);

    // Lane roles change at both ends together, from either end
    if (LANES > 1 && test_rng.percent(30)) begin
      // Keep enough lanes that the frame limit stays FRAME_WORDS
      do active = 8'(test_rng.next()) & 8'((1 << LANES) - 1);
      while (32 * $countones(active) < FRAME_WORDS);
      $display("step %0d: lane roles, active lanes %02x", step, active);
      qos_lane_roles(active, $sformatf("step %0d lane roles", step));
      lane_changes++;
    end
    if (test_rng.percent(50)) apb_write(test_rng.below(ENDS), REG_ISOLATION, 32'h1FF);
    run_link(test_rng.range(200, 1500));
  end

  // Back to defaults everywhere so that every stream can drain
  $display("phase: defaults at both ends, drain");
  writes.delete();
  for (int v = 0; v < VCS; v++) begin
    qos_vc_writes(writes, v, 0, 64, 0);
    qos_slot_writes(writes, v, '1);
  end
  writes.push_back('{QOS_REG_SLOT_CFG, 32'd64});
  writes.push_back('{QOS_REG_BCAST_CFG, QOS_BCAST_CFG_DEFAULT});
  writes.push_back('{REG_ERROR_CFG, 32'h0008_4000});
  qos_commit_both(writes, "defaults");
  if (LANES > 1) qos_lane_roles(8'((1 << LANES) - 1), "every lane active");
  for (int e = 0; e < ENDS; e++) apb_write(e, REG_ISOLATION, 32'h1FF);
  $display("  %0d steps, %0d lane-role changes", steps, lane_changes);
  begin
    qos_expected_t expected;
    expected = qos_clean();
    expected.babble = -1;
    qos_finish("reconfig", start, expected, expected);
  end
endtask

// ---------------------------------------------------------------------------

// Broadcast mixed with data on every VC, with backpressure and receive overflow
task automatic test_qos_bcast();
  int messages;
  realtime start;
  int lost[ENDS];
  counters_t counters;
  if (!$value$plusargs("MESSAGES=%d", messages)) messages = 300;
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 80;
  env.cfg.bc_gap_percent = 0;
  env.cfg.bc_ready_percent = 100;
  qos_start(6);
  start = now();
  for (int e = 0; e < ENDS; e++) for (int v = 0; v < VCS; v++) qos_backlog(e, v, 1'b1);

  $display("phase: %0d broadcast messages each way beside data, receivers ready", messages / 3);
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = messages / 3;
  qos_bcast_wait(messages / 3);

  $display("phase: %0d more each way, receivers ready 3%% of cycles", messages / 3);
  env.cfg.bc_ready_percent = 3;
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = 2 * (messages / 3);
  qos_bcast_wait(2 * (messages / 3));
  run_link(500);

  $display("phase: the rest, receivers ready again");
  env.cfg.bc_ready_percent = 100;
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = messages;
  qos_bcast_wait(messages);
  for (int e = 0; e < ENDS; e++) begin
    $display("  end %s broadcast port held off %0d user cycles", end_name(e), qos_bc_stalls[e]);
    if (qos_bc_stalls[e] == 0)
      env.mismatches.push_back($sformatf(
                               "end %s never held off a broadcast message", end_name(e)));
  end
  qos_finish("broadcast", start, qos_clean(), qos_clean());
  for (int e = 0; e < ENDS; e++)
  if (bc_lost(e) == 0)
    env.mismatches.push_back($sformatf(
                             "no broadcast message from %s overflowed the receive FIFO", end_name(e)));
  report_mismatches("broadcast");
endtask

task automatic qos_bcast_wait(input int count);
  realtime wait_start;
  wait_start = now();
  while ((env.sb.bc_sent[END_A] < count || env.sb.bc_sent[END_B] < count) &&
         link_cycles(wait_start, now()) < 60000)
    run_link(100);
  if (env.sb.bc_sent[END_A] < count || env.sb.bc_sent[END_B] < count)
    fail($sformatf(
         "broadcast ports took %0d and %0d of %0d messages in 60000 link cycles",
         env.sb.bc_sent[END_A],
         env.sb.bc_sent[END_B],
         count
         ));
endtask

// ---------------------------------------------------------------------------

// Every statistics counter that a test can cause, each read over APB against its cause
task automatic test_qos_stats();
  realtime start;
  realtime damage_time;
  int lane;
  int crc8_at_a;
  int lost[ENDS];
  qos_write_t writes[$];
  qos_expected_t expected_a;
  qos_expected_t expected_b;
  logic [31:0] value;
  counters_t counters;
  env.cfg.length_min = 1;
  env.cfg.length_max = 600;
  env.cfg.gap_percent = 20;
  env.cfg.ready_percent = 90;
  env.cfg.bc_gap_percent = 0;
  qos_start(7);
  start = now();
  for (int e = 0; e < ENDS; e++) for (int v = 0; v < VCS; v++) qos_backlog(e, v, 1'b1);
  run_link(2000);

  // RX_ERROR and RETRY: a 2-word burst inside a frame from A
  $display("phase: RX_ERROR, RETRY, CRC16_ERR and CRC8_ERR");
  lane = test_rng.below(LANES);
  inject_or_fail(AB, lane, INJECT_BURST, KIND_DATA, 0, 2, damage_time);
  run_link(1500);

  // CRC16_ERR: a silent byte in a payload word from A
  lane = test_rng.below(LANES);
  inject_or_fail(AB, lane, INJECT_SILENT, KIND_DATA, 0, test_rng.below(4), damage_time);
  run_link(1500);

  // CRC8_ERR at A: a silent byte in an ACK and in an FCT from B
  crc8_at_a = 0;
  lane = test_rng.below(LANES);
  inject_or_fail(BA, lane, INJECT_SILENT, KIND_ACK, 0, 1 + test_rng.below(3), damage_time);
  crc8_at_a++;
  run_link(1000);
  lane = test_rng.below(LANES);
  inject_or_fail(BA, lane, INJECT_SILENT, KIND_FCT, 0, 1 + test_rng.below(3), damage_time);
  crc8_at_a++;
  run_link(1500);

  // BCAST_DROP: both receive ports stalled while messages keep coming
  $display("phase: BCAST_DROP");
  env.cfg.bc_ready_percent = 0;
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = 40;
  qos_bcast_wait(40);
  run_link(500);
  env.cfg.bc_ready_percent = 100;
  settle_broadcast(lost);

  // BABBLE: vc 0 of A gets a reservation far below its traffic
  $display("phase: BABBLE");
  writes.push_back('{REG_VC_CFG, {16'd0, 8'd8, 8'd0}});
  writes.push_back('{QOS_REG_VC_THRESHOLD, 32'd64});
  qos_commit_done(END_A, writes, "a small reservation for vc 0");
  run_link(4000);
  apb_read(END_A, REG_ISOLATION, value);
  $display("  end A ISOLATION %03x", value[8:0]);
  expect_equal("end A ISOLATION of vc 0", value[0], 1);

  // Compare both ends
  expected_a = qos_clean();
  expected_b = qos_clean();
  // A burst that reaches the next SOF starts a second recovery
  expected_a.retry_min = 2;
  expected_a.retry_max = 3;
  expected_a.crc8 = crc8_at_a;
  expected_b.crc16 = 1;
  expected_a.bcast_drop = lost[END_B];
  expected_b.bcast_drop = lost[END_A];
  expected_a.babble = 1;
  qos_check_counters(END_A, expected_a);
  qos_check_counters(END_B, expected_b);
  for (int e = 0; e < ENDS; e++)
  if (lost[e] == 0)
    env.mismatches.push_back($sformatf("no broadcast from %s overflowed", end_name(e)));
  report_mismatches("counters after their causes");

  // Clearing by a write: every counter reads zero again
  $display("phase: counters cleared by writes");
  writes.delete();
  writes.push_back('{REG_VC_CFG, QOS_VC_CFG_DEFAULT});
  writes.push_back('{QOS_REG_VC_THRESHOLD, 32'd0});
  qos_commit_done(END_A, writes, "vc 0 defaults");
  apb_write(END_A, REG_ISOLATION, 32'h1);
  qos_clear_counters();
  run_link(200);
  expected_a = qos_clean();
  expected_b = qos_clean();
  qos_check_counters(END_A, expected_a);
  qos_check_counters(END_B, expected_b);
  report_mismatches("counters after clearing");

  // LANE_DISCONNECT: loss of lock on lane 0, seen at both ends
  $display("phase: LANE_DISCONNECT");
  if (LANES > 1) qos_set_master();
  reinit_case("loss of lock for 40 cycles on lane 0, A to B", 0, 2343);
  run_link(2000);
  expected_a = qos_clean();
  expected_b = qos_clean();
  expected_a.lane_disconnect[0] = 1;
  expected_b.lane_disconnect[0] = 1;
  expected_a.retry_max = 100;
  expected_b.retry_max = 100;
  expected_a.check_crc = 1'b0;
  expected_b.check_crc = 1'b0;
  qos_check_counters(END_A, expected_a);
  qos_check_counters(END_B, expected_b);
  report_mismatches("counters after a disconnect");
  qos_clear_counters();
  qos_finish("statistics", start, qos_clean(), qos_clean());
endtask
