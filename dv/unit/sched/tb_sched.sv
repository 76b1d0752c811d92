// Frame scheduler unit test

`timescale 1ns / 1ps

module tb_sched
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RANDOM_CYCLES = 40000
);

  localparam int CHANNELS = VCS + 1;
  localparam int BCAST = VCS;
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int BCAST_ROWS = (BCAST_FRAME_WORDS + LANES - 1) / LANES;
  localparam longint FLOOR = -(longint'(1) << 24);
  localparam int CYCLE_LIMIT = RANDOM_CYCLES + 200000;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n;
  logic link_reset;
  link_cfg_t cfg;
  logic [VCS-1:0] vc_ready;
  logic [VCS-1:0] credit_ok;
  logic bc_ready;
  logic pick_valid;
  logic pick_bcast;
  vc_t pick_vc;
  logic pick_take;
  logic sent_valid;
  logic sent_bcast;
  vc_t sent_vc;
  logic [6:0] sent_words;
  logic [VCS-1:0] isolated;
  logic bc_isolated;
  logic [VCS-1:0] babble_event;
  logic bc_babble_event;

  ldg_sched #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_link_reset(link_reset),
      .i_cfg(cfg),
      .i_vc_ready(vc_ready),
      .i_credit_ok(credit_ok),
      .i_bc_ready(bc_ready),
      .o_pick_valid(pick_valid),
      .o_pick_bcast(pick_bcast),
      .o_pick_vc(pick_vc),
      .i_pick_take(pick_take),
      .i_sent_valid(sent_valid),
      .i_sent_bcast(sent_bcast),
      .i_sent_vc(sent_vc),
      .i_sent_words(sent_words),
      .o_isolated(isolated),
      .o_bc_isolated(bc_isolated),
      .o_babble_event(babble_event),
      .o_bc_babble_event(bc_babble_event)
  );

  always #5 clk = !clk;

  // Reference model state, written from the specification
  longint model_bucket[CHANNELS];
  int model_open[CHANNELS];
  bit model_late[CHANNELS];
  bit model_allow[CHANNELS];
  bit model_positive[CHANNELS];
  bit model_isolated[CHANNELS];
  bit model_event[CHANNELS];
  int model_slot;
  int model_period_count;
  int model_last;
  int model_reservation[VCS];
  int model_priority[VCS];
  bit expect_valid;
  bit expect_bcast;
  int expect_vc;

  // Testbench state
  int cycle;
  int take_percent;
  bit take_always;
  int fixed_words;
  int fixed_delay;
  int take_words;
  int framer_free;
  bit clear_on_babble;
  logic [MAX_VCS-1:0] clear_request;
  bit clear_request_bcast;
  int reset_cycle;
  int checks;

  typedef struct {
    int cycle;
    bit bcast;
    int vc;
  } take_t;
  take_t takes[$];

  typedef struct {
    int due;
    bit bcast;
    int vc;
    int words;
  } frame_t;
  frame_t in_flight[$];
  int sent_count[CHANNELS];
  int sent_total_words[CHANNELS];
  int event_count[CHANNELS];
  int event_cycle[CHANNELS];
  int event_words[CHANNELS];

  // Reservation kept by isolated channels: earned and started since isolation
  longint isolated_earned[CHANNELS];
  longint isolated_words[CHANNELS];
  longint isolated_cycles;
  longint reservation_checks;
  longint lowest_margin[CHANNELS];

  task automatic fail(string reason);
    for (int c = 0; c < CHANNELS; c++) begin
      $display("  channel %0d: model bucket %0d isolated %0b, dut bucket %0d", c, model_bucket[c],
               model_isolated[c], u_dut.bucket_r[c]);
    end
    $display("  ready %b credit %b slot %0d/%0d last %0d/%0d", vc_ready, credit_ok, model_slot,
             u_dut.slot_index_r, model_last, u_dut.last_served_r);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) fail("watchdog expired");
  end

  function automatic longint reservation_of(int c);
    return (c == BCAST) ? longint'(cfg.bcast_reservation) : longint'(cfg.vc[c].reservation);
  endfunction

  function automatic longint threshold_of(int c);
    return (c == BCAST) ? longint'(cfg.bcast_threshold) : longint'(cfg.vc[c].babble_threshold);
  endfunction

  function automatic bit clear_of(int c);
    return (c == BCAST) ? cfg.clear_bcast_isolation : cfg.clear_isolation[c];
  endfunction

  function automatic longint charge_of(int c);
    return 256 * longint'((c == BCAST) ? BCAST_FRAME_WORDS : FRAME_WORDS);
  endfunction

  function automatic longint cap_of(int c);
    return 2 * charge_of(c);
  endfunction

  function automatic longint balance_of(int c);
    return model_bucket[c] - longint'(model_open[c]) * charge_of(c);
  endfunction

  function automatic bit model_eligible(int c, int slot);
    if (c == BCAST) return bc_ready && model_allow[c];
    return vc_ready[c] && credit_ok[c] && cfg.vc[c].slot_mask[slot] && model_allow[c];
  endfunction

  // Pick for the next frame from the current state and inputs
  function automatic void model_pick(output bit valid, output bit bcast, output int vc,
                                     input int slot);
    int best = -1;
    int best_positive = 0;
    int best_priority = 0;
    int best_distance = 0;
    valid = 1'b0;
    bcast = 1'b0;
    vc = 0;
    if (model_eligible(BCAST, slot)) begin
      valid = 1'b1;
      bcast = 1'b1;
      return;
    end
    for (int v = 0; v < VCS; v++) begin
      int positive;
      int distance;
      bit better;
      if (!model_eligible(v, slot)) continue;
      positive = model_positive[v];
      distance = (v - model_last - 1 + 2 * VCS) % VCS;
      if (best < 0) better = 1'b1;
      else if (positive != best_positive) better = positive > best_positive;
      else if (int'(cfg.vc[v].priority_level) != best_priority)
        better = int'(cfg.vc[v].priority_level) > best_priority;
      else better = distance < best_distance;
      if (better) begin
        best = v;
        best_positive = positive;
        best_priority = int'(cfg.vc[v].priority_level);
        best_distance = distance;
      end
    end
    if (best >= 0) begin
      valid = 1'b1;
      vc = best;
    end
  endfunction

  // Advance the model over one clock edge
  // The pick for the next cycle sees the buckets, open frames and isolation
  // as they stood at the start of this cycle, with this cycle's take charged,
  // and this cycle's readiness, credit, slot and isolation. A frame started
  // in a link-reset cycle is charged in the cycle after.
  function automatic void model_step(output bit babble_any[CHANNELS]);
    bit next_valid;
    bit next_bcast;
    int next_vc;
    int slot = model_slot;
    bit shares_changed = 1'b0;

    // A change of any reservation or priority empties the VC buckets above zero
    for (int v = 0; v < VCS; v++) begin
      if (int'(cfg.vc[v].reservation) != model_reservation[v] ||
          int'(cfg.vc[v].priority_level) != model_priority[v]) begin
        shares_changed = 1'b1;
      end
      model_reservation[v] = int'(cfg.vc[v].reservation);
      model_priority[v] = int'(cfg.vc[v].priority_level);
    end

    // Eligibility terms for the pick formed in this cycle
    for (int c = 0; c < CHANNELS; c++) begin
      bit charged = sent_valid && (c == BCAST ? sent_bcast : (!sent_bcast && int'(sent_vc) == c));
      bit started = pick_take && (c == BCAST ? pick_bcast : (!pick_bcast && int'(pick_vc) == c));
      bit drained = shares_changed && c != BCAST;
      longint fall = model_bucket[c] + reservation_of(c) * LANES -
          (charged ? 256 * longint'(sent_words) : 0) - (model_late[c] ? charge_of(c) : 0);
      bit babble_ahead = threshold_of(c) != 0 && (!model_isolated[c] || clear_of(c)) &&
          fall < -256 * threshold_of(c);
      bit free = !babble_ahead && !(model_isolated[c] && !clear_of(c));
      longint balance = model_bucket[c] -
          longint'(model_open[c] + int'(model_late[c]) + int'(started)) * charge_of(c);
      model_allow[c] = free || (!drained && balance >= charge_of(c));
      model_positive[c] = model_bucket[c] > 0;
    end

    for (int c = 0; c < CHANNELS; c++) begin
      longint value = model_bucket[c] + reservation_of(c) * LANES;
      bit charged = sent_valid && (c == BCAST ? sent_bcast : (!sent_bcast && int'(sent_vc) == c));
      bit started = pick_take && (c == BCAST ? pick_bcast : (!pick_bcast && int'(pick_vc) == c));
      bit was_isolated = model_isolated[c];
      if (charged) value -= 256 * longint'(sent_words);
      if (model_late[c]) value -= charge_of(c);
      if (link_reset) value -= longint'(model_open[c] - int'(charged)) * charge_of(c);
      if (shares_changed && c != BCAST && value > 0) value = 0;
      if (value > cap_of(c)) value = cap_of(c);
      if (value < FLOOR) value = FLOOR;
      if (threshold_of(c) == 0 && value < -cap_of(c)) value = -cap_of(c);
      model_bucket[c] = value;
      model_open[c] += int'(started) - int'(charged);
      model_late[c] = link_reset && started;
      if (link_reset) model_open[c] = 0;
      babble_any[c] = threshold_of(c) != 0 && (!model_isolated[c] || clear_of(c)) &&
          value < -256 * threshold_of(c);
      model_event[c] = babble_any[c];
      model_isolated[c] = babble_any[c] || (model_isolated[c] && !clear_of(c));

      // Check the reservation of a channel isolated in this cycle
      if (was_isolated && !clear_of(c)) begin
        if (started) isolated_words[c] += 256 * longint'(take_words);
        if (isolated_words[c] > isolated_earned[c]) begin
          $display("TEST FAILED: channel %0d started %0d/256 words against %0d/256 earned",
                   c, isolated_words[c], isolated_earned[c]);
          $fatal(1, "isolated channel past its reservation");
        end
        if (isolated_earned[c] - isolated_words[c] < lowest_margin[c] && isolated_words[c] > 0) begin
          lowest_margin[c] = isolated_earned[c] - isolated_words[c];
        end
        isolated_earned[c] += reservation_of(c) * LANES;
        reservation_checks++;
        isolated_cycles++;
      end
      if (babble_any[c] || !model_isolated[c]) begin
        isolated_earned[c] = 0;
        isolated_words[c]  = 0;
      end
    end
    if (model_period_count + 1 >= int'(cfg.slot_period)) begin
      model_period_count = 0;
      model_slot = (model_slot + 1) % 64;
    end else begin
      model_period_count++;
    end
    if (pick_take && !pick_bcast) model_last = int'(pick_vc);
    model_pick(next_valid, next_bcast, next_vc, slot);
    expect_valid = next_valid && !link_reset;
    expect_bcast = next_bcast;
    expect_vc = next_vc;
  endfunction

  function automatic bit model_predicts_babble(int c);
    longint value = model_bucket[c] + reservation_of(c) * LANES;
    bit charged = sent_valid && (c == BCAST ? sent_bcast : (!sent_bcast && int'(sent_vc) == c));
    if (charged) value -= 256 * longint'(sent_words);
    if (model_late[c]) value -= charge_of(c);
    if (value > cap_of(c)) value = cap_of(c);
    if (value < FLOOR) value = FLOOR;
    if (threshold_of(c) == 0 && value < -cap_of(c)) value = -cap_of(c);
    return threshold_of(c) != 0 && !model_isolated[c] && value < -256 * threshold_of(c);
  endfunction


  function automatic void model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      model_bucket[c] = 0;
      model_open[c] = 0;
      model_late[c] = 1'b0;
      model_allow[c] = 1'b0;
      model_positive[c] = 1'b0;
      model_isolated[c] = 1'b0;
      isolated_earned[c] = 0;
      isolated_words[c] = 0;
      model_event[c] = 1'b0;
    end
    model_slot = 0;
    model_period_count = 0;
    model_last = VCS - 1;
    for (int v = 0; v < VCS; v++) begin
      model_reservation[v] = 0;
      model_priority[v] = 0;
    end
    expect_valid = 1'b0;
    expect_bcast = 1'b0;
    expect_vc = 0;
  endfunction

  // Compare outputs with the model after an edge
  task automatic check_outputs();
    if (pick_valid !== expect_valid) begin
      fail($sformatf("pick_valid %0b, model %0b", pick_valid, expect_valid));
    end
    if (expect_valid) begin
      if (pick_bcast !== expect_bcast) begin
        fail($sformatf("pick_bcast %0b, model %0b", pick_bcast, expect_bcast));
      end
      if (!expect_bcast && int'(pick_vc) != expect_vc) begin
        fail($sformatf("pick_vc %0d, model %0d", pick_vc, expect_vc));
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      bit dut_isolated = (c == BCAST) ? bc_isolated : isolated[c];
      bit dut_event = (c == BCAST) ? bc_babble_event : babble_event[c];
      if (dut_isolated !== model_isolated[c]) begin
        fail($sformatf("channel %0d isolated %0b, model %0b", c, dut_isolated, model_isolated[c]));
      end
      if (dut_event !== model_event[c]) begin
        fail($sformatf("channel %0d babble event %0b, model %0b", c, dut_event, model_event[c]));
      end
      if (dut_event) begin
        event_count[c]++;
        event_cycle[c] = cycle;
        event_words[c] = sent_total_words[c];
      end
    end
    checks++;
  endtask

  // Framer stand-in: take picks and report sent frames later
  // Like the transmitter, it issues one row a cycle, takes the next pick when
  // a frame's last row goes, and reports the end three to five cycles later.
  function automatic void drive_framer();
    frame_t frame;
    int rows;
    pick_take = 1'b0;
    if (pick_valid && cycle >= framer_free && (take_always || $urandom_range(99) < take_percent))
    begin
      pick_take = 1'b1;
      takes.push_back('{cycle, pick_bcast, int'(pick_vc)});
      frame.bcast = pick_bcast;
      frame.vc = pick_bcast ? 0 : int'(pick_vc);
      frame.words = pick_bcast ? BCAST_FRAME_WORDS :
          (fixed_words > 0 ? fixed_words : $urandom_range(FRAME_WORDS, 1));
      rows = (frame.words + LANES - 1) / LANES;
      framer_free = cycle + rows;
      frame.due = cycle + rows + 2 + (fixed_delay >= 0 ? fixed_delay : $urandom_range(2));
      take_words = frame.words;
      in_flight.push_back(frame);
    end
    sent_valid = 1'b0;
    sent_bcast = 1'b0;
    sent_vc = '0;
    sent_words = '0;
    if (link_reset) begin
      in_flight.delete();
      framer_free = cycle + 1;
    end else if (in_flight.size() > 0 && in_flight[0].due <= cycle) begin
      frame = in_flight.pop_front();
      sent_valid = 1'b1;
      sent_bcast = frame.bcast;
      sent_vc = vc_t'(frame.vc);
      sent_words = 7'(frame.words);
      sent_count[frame.bcast?BCAST : frame.vc]++;
      sent_total_words[frame.bcast?BCAST : frame.vc] += frame.words;
    end
  endfunction

  // One cycle: check, drive, predict, clock
  task automatic step();
    bit babble_any[CHANNELS];
    @(negedge clk);
    if (rst_n) check_outputs();
    cfg.clear_isolation = clear_request;
    cfg.clear_bcast_isolation = clear_request_bcast;
    clear_request = '0;
    clear_request_bcast = 1'b0;
    drive_framer();
    if (clear_on_babble) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (model_predicts_babble(c)) begin
          if (c == BCAST) cfg.clear_bcast_isolation = 1'b1;
          else cfg.clear_isolation[c] = 1'b1;
          $display("sched: clear written in the cycle channel %0d is isolated", c);
        end
      end
    end
    if (rst_n) model_step(babble_any);
    @(posedge clk);
    cycle++;

    // Leave the edge before the caller changes inputs
    #1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Default settings: everything open, detection off
  function automatic void cfg_default();
    cfg = '0;
    cfg.slot_period = 12'd64;
    cfg.bcast_reservation = 8'h10;
    for (int v = 0; v < MAX_VCS; v++) begin
      cfg.vc[v].reservation = 8'h40;
      cfg.vc[v].slot_mask   = '1;
    end
  endfunction

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    link_reset = 1'b0;
    vc_ready = '0;
    credit_ok = '0;
    bc_ready = 1'b0;
    pick_take = 1'b0;
    sent_valid = 1'b0;
    clear_request = '0;
    clear_request_bcast = 1'b0;
    in_flight.delete();
    takes.delete();
    framer_free = 0;
    repeat (4) @(posedge clk);

    // Release just after an edge, so the next step models the first live edge
    #1;
    rst_n = 1'b1;
    reset_cycle = cycle;
    model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      sent_count[c] = 0;
      sent_total_words[c] = 0;
      event_count[c] = 0;
    end
    take_always = 1'b1;
    take_percent = 100;
    fixed_words = 1;
    fixed_delay = 0;
    clear_on_babble = 1'b0;
    for (int c = 0; c < CHANNELS; c++) lowest_margin[c] = 64'h7FFF_FFFF_FFFF_FFFF;
  endtask

  function automatic int count_takes(bit bcast, int vc);
    int count = 0;
    foreach (takes[i]) if (takes[i].bcast == bcast && (bcast || takes[i].vc == vc)) count++;
    return count;
  endfunction

  // Eligibility: each condition alone keeps a VC out
  task automatic test_eligibility();
    $display("sched: eligibility");
    for (int v = 0; v < VCS; v++) begin
      for (int condition = 0; condition < 3; condition++) begin
        cfg_default();
        for (int u = 0; u < VCS; u++) cfg.vc[u].reservation = 8'hFF;
        reset_all();
        vc_ready  = '1;
        credit_ok = '1;
        case (condition)
          0: vc_ready[v] = 1'b0;
          1: credit_ok[v] = 1'b0;
          default: cfg.vc[v].slot_mask = '0;
        endcase
        run(200);
        if (count_takes(0, v) != 0) begin
          fail($sformatf("VC %0d taken without condition %0d", v, condition));
        end
        if (VCS > 1 && takes.size() < 50) fail("too few takes among eligible VCs");
      end
    end

    // Broadcast goes first while it waits
    cfg_default();
    reset_all();
    vc_ready  = '1;
    credit_ok = '1;
    bc_ready  = 1'b1;
    run(100);
    if (count_takes(1, 0) != takes.size() || takes.size() < 90 / BCAST_ROWS) begin
      fail("broadcast not first");
    end
    bc_ready = 1'b0;
    run(100);
    if (count_takes(1, 0) == takes.size()) fail("VCs not served after broadcast");
  endtask

  // Priority, and a positive bucket before priority
  task automatic test_priority();
    if (VCS < 2) return;
    $display("sched: priority");
    cfg_default();
    for (int v = 0; v < VCS; v++) begin
      cfg.vc[v].priority_level = 3'(v);
      cfg.vc[v].reservation = 8'hFF;
    end
    reset_all();
    vc_ready  = '1;
    credit_ok = '1;
    run(200);
    if (count_takes(0, VCS - 1) != takes.size()) fail("highest priority VC not always first");

    // The top VC has no reservation, so its bucket is never positive
    cfg.vc[VCS-1].reservation = 8'h00;
    reset_all();
    vc_ready  = '1;
    credit_ok = '1;
    run(200);

    // The first two picks are formed before any bucket is positive: the
    // settings drain the buckets in the first cycle, and a pick sees the
    // buckets of the cycle before.
    for (int i = 2; i < takes.size(); i++) begin
      if (takes[i].vc == VCS - 1) fail("VC with an empty bucket beat positive buckets");
    end
    if (count_takes(0, VCS - 2) < takes.size() - 2) fail("next priority VC not first");
  endtask

  // Round-robin among equals
  task automatic test_round_robin();
    int counts[VCS];
    $display("sched: round-robin fairness");
    cfg_default();
    for (int v = 0; v < VCS; v++) cfg.vc[v].reservation = 8'hFF;
    reset_all();
    vc_ready  = '1;
    credit_ok = '1;
    run(40 * VCS + 20);
    for (int i = 0; i < takes.size(); i++) begin
      if (takes[i].vc != i % VCS) begin
        fail($sformatf("take %0d went to VC %0d, not %0d", i, takes[i].vc, i % VCS));
      end
    end
    for (int v = 0; v < VCS; v++) counts[v] = count_takes(0, v);
    for (int v = 1; v < VCS; v++) begin
      if (counts[v] > counts[0] || counts[v] < counts[0] - 1) fail("round-robin unfair");
    end

    // Fairness holds with random readiness
    reset_all();
    credit_ok = '1;
    for (int i = 0; i < 4000; i++) begin
      vc_ready = VCS'($urandom);
      step();
    end
    $display("sched: %0d takes with random readiness", takes.size());
  endtask

  // Bucket arithmetic and isolation of a babbling VC
  task automatic test_isolation();
    int words = 4;
    int threshold = 10;
    int start;
    longint gained;
    int takes_at_isolation;
    $display("sched: bucket arithmetic and isolation");
    cfg_default();
    for (int v = 0; v < VCS; v++) begin
      cfg.vc[v].reservation = 8'h00;
      cfg.vc[v].babble_threshold = 16'(threshold);
    end
    reset_all();
    fixed_words = words;
    vc_ready[0] = 1'b1;
    credit_ok   = '1;
    run(300);

    // Isolated at the end of exactly the frame that passes the threshold
    if (event_count[0] != 1) fail($sformatf("%0d babble events, expected 1", event_count[0]));
    if (event_words[0] != words * (threshold / words + 1)) begin
      fail($sformatf("isolated after %0d words, expected %0d", event_words[0],
                     words * (threshold / words + 1)));
    end
    if (!isolated[0]) fail("VC 0 not isolated");
    foreach (takes[i]) begin
      if (takes[i].cycle >= event_cycle[0]) fail("VC 0 started a frame with no reservation");
    end

    // Held to its reservation while isolated
    cfg.vc[0].reservation = 8'd2;
    start = cycle;
    sent_total_words[0] = 0;
    run(4000);
    gained = 2 * LANES * (cycle - start);
    if (256 * sent_total_words[0] > gained) begin
      fail($sformatf(
           "isolated VC sent %0d words, reservation allows %0d", sent_total_words[0], gained / 256
           ));
    end
    if (256 * sent_total_words[0] < gained - 256 * (3 * FRAME_WORDS + 16 * words)) begin
      fail("isolated VC starved below its reservation");
    end
    $display("sched: isolated VC sent %0d words against %0d reserved", sent_total_words[0],
             gained / 256);

    // A clear frees it, then it is isolated again
    clear_request[0] = 1'b1;
    step();
    if (isolated[0]) fail("clear did not free VC 0");
    cfg.vc[0].reservation = 8'h00;
    run(300);
    if (event_count[0] != 2) fail("VC 0 not isolated again after a clear");

    // A clear while the bucket is still below the threshold isolates again at once
    clear_request[0] = 1'b1;
    step();
    if (!isolated[0]) fail("clear below the threshold freed VC 0");
    step();
    if (event_count[0] != 3) fail("clear below the threshold not counted again");
    takes_at_isolation = count_takes(0, 0);
    run(100);
    if (count_takes(0, 0) != takes_at_isolation) fail("VC 0 started frames after a failed clear");

    // A clear in the cycle of a new isolation loses
    reset_all();
    fixed_words = words;
    vc_ready[0] = 1'b1;
    credit_ok = '1;
    clear_on_babble = 1'b1;
    run(300);
    if (!isolated[0] || event_count[0] != 1) fail("clear beat a new isolation");

    // Broadcast channel has its own bucket
    cfg_default();
    cfg.bcast_reservation = 8'h00;
    cfg.bcast_threshold   = 16'd6;
    reset_all();
    bc_ready = 1'b1;
    run(200);
    if (event_count[BCAST] != 1 || !bc_isolated) fail("broadcast channel not isolated");
    if (event_words[BCAST] != 9) begin
      fail($sformatf("broadcast isolated after %0d words, expected 9", event_words[BCAST]));
    end
    foreach (takes[i]) begin
      if (takes[i].cycle >= event_cycle[BCAST]) fail("broadcast started with no reservation");
    end

    // Threshold zero turns detection off
    cfg_default();
    for (int v = 0; v < VCS; v++) cfg.vc[v].reservation = 8'h00;
    reset_all();
    fixed_words = FRAME_WORDS;
    vc_ready = '1;
    credit_ok = '1;
    run(2000);
    if (isolated != '0) fail("isolation with threshold zero");
  endtask

  // A babbling VC and broadcast channel with short and long frames, back to
  // back, and thresholds below one frame, where charging only at the frame end
  // would overrun
  task automatic test_babbling();
    $display("sched: babbling sources against the isolation bound");
    for (int round = 0; round < 6; round++) begin
      // About 1/8 and 1/2 word per cycle, against one frame a cycle offered
      int reserve = ((round < 3) ? 32 : 128) / LANES;
      cfg_default();
      for (int v = 0; v < VCS; v++) begin
        cfg.vc[v].reservation = 8'(reserve);
        cfg.vc[v].babble_threshold = 16'(1 + round);
        cfg.vc[v].priority_level = (v == 0) ? 3'd7 : 3'(v);
      end
      cfg.bcast_reservation = 8'(reserve / 2);
      cfg.bcast_threshold = 16'(2);
      reset_all();
      fixed_words = (round % 3 == 0) ? 1 : ((round % 3 == 1) ? FRAME_WORDS : 0);
      vc_ready = VCS'(1);
      credit_ok = '1;
      for (int i = 0; i < 5000; i++) begin
        bc_ready = (i % 50) < 10;
        step();
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if ((c == 0 || c == BCAST) ? event_count[c] != 1 : event_count[c] != 0) begin
          fail($sformatf("channel %0d isolated %0d times", c, event_count[c]));
        end
      end
      $display("sched: round %0d, VC 0 sent %0d words, closest approach %0d/256 words", round,
               sent_total_words[0], lowest_margin[0]);
    end
    if (reservation_checks < 1000) fail("isolation bound checked too rarely");
  endtask

  // A link reset drops the frames in flight and their charges
  task automatic test_link_reset();
    $display("sched: link reset with frames in flight");
    cfg_default();
    for (int v = 0; v < VCS; v++) cfg.vc[v].babble_threshold = 16'd100;
    reset_all();
    fixed_words = 2;
    fixed_delay = 2;
    vc_ready = '1;
    credit_ok = '1;
    bc_ready = 1'b1;
    for (int i = 0; i < 10; i++) begin
      run(37);
      link_reset = 1'b1;
      step();
      link_reset = 1'b0;
      if (u_dut.open_r[0] != 0 || u_dut.open_r[BCAST] != 0) fail("open frames left after a link reset");
    end
    bc_ready = 1'b0;
    run(200);
  endtask

  // Slot masks
  task automatic test_slots();
    int period = 3;
    $display("sched: slot masks");
    cfg_default();
    cfg.slot_period = 12'(period);
    cfg.vc[0].slot_mask = '0;
    cfg.vc[0].slot_mask[5] = 1'b1;
    cfg.vc[0].slot_mask[40] = 1'b1;
    cfg.vc[0].priority_level = 3'd7;
    cfg.vc[0].reservation = 8'hFF;
    reset_all();
    vc_ready  = '1;
    credit_ok = '1;
    run(64 * period * 3);
    foreach (takes[i]) begin
      if (!takes[i].bcast && takes[i].vc == 0) begin
        // The pick was made with the slot of the cycle before the take
        int slot = ((takes[i].cycle - reset_cycle - 1) / period) % 64;
        if (slot != 5 && slot != 40) fail($sformatf("VC 0 taken in slot %0d", slot));
      end
    end
    if (count_takes(0, 0) < 6) fail("VC 0 not served in its slots");
  endtask

  // Back-to-back picks: a frame can start in every cycle
  task automatic test_back_to_back();
    int first;
    int rows;
    $display("sched: back-to-back picks");
    for (int mode = 0; mode < 3; mode++) begin
      cfg_default();
      for (int v = 0; v < VCS; v++) cfg.vc[v].reservation = 8'hFF;
      reset_all();
      credit_ok = '1;
      case (mode)
        0: vc_ready = '1;
        1: vc_ready = VCS'(1);
        default: bc_ready = 1'b1;
      endcase
      rows = (mode == 2) ? BCAST_ROWS : 1;
      run(1000);
      first = takes[0].cycle;
      for (int i = 1; i < takes.size(); i++) begin
        if (takes[i].cycle - takes[i-1].cycle != rows) begin
          fail($sformatf("takes at cycles %0d and %0d", takes[i-1].cycle, takes[i].cycle));
        end
      end
      if (takes.size() < 995 / rows) fail("pick rate below one a frame");
      $display("sched: %s, %0d frames started in %0d cycles", mode == 0 ? "all VCs" :
               (mode == 1 ? "one VC" : "broadcast"), takes.size(), cycle - first);
    end
  endtask

  // Random traffic and settings against the model
  task automatic test_random();
    $display("sched: random run of %0d cycles", RANDOM_CYCLES);
    cfg_default();
    reset_all();
    fixed_words  = 0;
    fixed_delay  = -1;
    take_always  = 1'b0;
    take_percent = 60;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      // Readiness changes now and then
      for (int v = 0; v < VCS; v++) begin
        if ($urandom_range(7) == 0) vc_ready[v] = $urandom_range(3) != 0;
        if ($urandom_range(7) == 0) credit_ok[v] = $urandom_range(3) != 0;
      end
      if ($urandom_range(15) == 0) bc_ready = $urandom_range(3) == 0;

      // Settings change as at a commit
      if ($urandom_range(499) == 0) begin
        int v = $urandom_range(VCS - 1);
        cfg.vc[v].priority_level = 3'($urandom);
        cfg.vc[v].reservation = 8'($urandom_range(80));
        cfg.vc[v].babble_threshold = 16'($urandom_range(3) == 0 ? 0 : $urandom_range(300));
        cfg.vc[v].slot_mask = {$urandom, $urandom} | {$urandom, $urandom};
        cfg.slot_period = 12'($urandom_range(40));
        cfg.bcast_reservation = 8'($urandom_range(40));
        cfg.bcast_threshold = 16'($urandom_range(2) == 0 ? 0 : $urandom_range(40));
      end
      step();

      // A far-end link reset now and then
      link_reset = ($urandom_range(4999) == 0);

      // Software clears isolation now and then
      if ($urandom_range(299) == 0) begin
        clear_request = MAX_VCS'($urandom) & MAX_VCS'((1 << VCS) - 1);
        clear_request_bcast = $urandom_range(1);
      end
      if (i % 10000 == 9999) begin
        $display("sched: %0d cycles, %0d takes, %0d checks", i + 1, takes.size(), checks);
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      $display("sched: channel %0d sent %0d frames, %0d isolations", c, sent_count[c],
               event_count[c]);
    end
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("sched: LANES=%0d VCS=%0d FRAME_WORDS=%0d seed=%0d", LANES, VCS, FRAME_WORDS, seed);
    cycle  = 0;
    checks = 0;
    cfg_default();
    rst_n = 1'b0;
    link_reset = 1'b0;
    isolated_cycles = 0;
    reservation_checks = 0;
    vc_ready = '0;
    credit_ok = '0;
    bc_ready = 1'b0;
    pick_take = 1'b0;
    sent_valid = 1'b0;
    sent_bcast = 1'b0;
    sent_vc = '0;
    sent_words = '0;

    test_eligibility();
    test_priority();
    test_round_robin();
    test_isolation();
    test_babbling();
    test_link_reset();
    test_slots();
    test_back_to_back();
    test_random();

    $display("sched: %0d cycle checks against the model, %0d of the isolation bound", checks,
             reservation_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
