// Retry tests: damaged words, bursts, the NACK itself, ACK timeout, sequence wrap and recovery time

// Replay reference. Each fault names the frames whose span on the sender's line holds a
// damaged word. A receiver that is not in recovery enters it at the first damaged frame, and
// its sender answers with one replay. Within the NACK round trip the receiver is surely still
// in recovery, and a later fault there starts a new one only through a damaged SOF. Later
// than that the specification does not say when the recovery ends, so a fault within
// RECOVERY_SPAN cycles of the last one on the same direction gives a range.
localparam int RECOVERY_SPAN = 1000;

typedef struct {
  int direction;
  int lane;
  int fault;
  word_kind_e kind;
  int amount;
  realtime sent;
  int first;
  int extra;
} fault_note_t;

fault_note_t fault_notes[$];
int replay_low[ENDS];
int replay_high[ENDS];
int replay_unsure;
realtime recovery_sure[2];
realtime recovery_maybe[2];
int errors_before[2][TB_MAX_LANES];

function automatic void reset_replays();
  fault_notes.delete();
  replay_low = '{0, 0};
  replay_high = '{0, 0};
  replay_unsure = 0;
  recovery_sure = '{0.0, 0.0};
  recovery_maybe = '{0.0, 0.0};
endfunction

// Take the lane-error reference counts of a direction before a fault is armed
function automatic void take_error_base(input int direction);
  for (int l = 0; l < LANES; l++) errors_before[direction][l] = lane_errors[direction][l];
endfunction

// Record the fault that a lane model has just fired. The channel starts a burst at the byte
// where the receiver's word begins, so on a lane whose receive port is rotated it also damages
// the end of the word sent before the target. The lane-error reference counts one word more
// than that when the word after the burst was damaged too (a late disparity error or a
// missing pair).
task automatic note_fault(input int direction, input int lane, input int fault, input int amount);
  fault_note_t note;
  note = '{direction, lane, fault, u_link.hit_kind[direction][lane], amount,
           u_link.hit_time[direction][lane], 0, -1};
  if (fault == INJECT_BURST && u_link.rotation[direction][lane] != 0) note.first = -1;
  run_link(amount + 8);
  if (fault == INJECT_BURST)
    note.extra = lane_errors[direction][lane] - errors_before[direction][lane] - amount +
        note.first;
  fault_notes.push_back(note);
endtask

// Frame of the sender whose span, SOF to END, holds the word sent on a lane at a time. Returns
// -1 between frames, and -2 at LANES above 1 when the word shares its row with the SOF or END
// and the lane order would decide. Sets sof when the word is the frame's SOF and replay when
// the frame is a replay.
function automatic int frame_at(input int sender, input realtime sent, output bit sof,
                                output bit replay);
  frame_record_t frame;
  realtime half;
  half = LINK_PERIOD / 2;
  sof = 1'b0;
  replay = 1'b0;
  if (env.link.in_frame[sender] && sent > env.link.current[sender].sof_time - half) begin
    sof = sent < env.link.current[sender].sof_time + half;
    replay = env.link.current[sender].replay;
    if (LANES > 1 && sof) return -2;
    return env.link.current[sender].id;
  end
  for (int i = env.link.frames[sender].size() - 1; i >= 0; i--) begin
    frame = env.link.frames[sender][i];
    if (frame.end_time < sent - half) break;
    if (sent < frame.sof_time - half) continue;
    sof = sent < frame.sof_time + half;
    replay = frame.replay;
    if (LANES > 1 && (sof || sent > frame.end_time - half)) return -2;
    return frame.id;
  end
  return -1;
endfunction

function automatic bit holds(input int values[$], input int value);
  foreach (values[i]) if (values[i] == value) return 1'b1;
  return 1'b0;
endfunction

// Turn the noted faults, in the order they hit, into the replays each end must start
function automatic void predict_replays();
  foreach (fault_notes[i]) begin
    fault_note_t note;
    int sender;
    int words;
    int id;
    int low;
    int high;
    int sure[$];
    int maybe[$];
    bit sof;
    bit replay;
    bit restart;
    bit align_hit;
    string state;
    note = fault_notes[i];
    sender = note.direction == AB ? END_A : END_B;

    // A silent byte in a control word with a CRC-8 only drops that word, and one in an ALIGN
    // word leaves its K28.1 code, so deskew still takes the word out of the stream
    words = 0;
    if (note.fault == INJECT_BURST) words = note.amount;
    else if (note.kind inside {KIND_SOF, KIND_DATA, KIND_END, KIND_IDLE}) words = 1;

    // A burst that starts on an ALIGN word makes that word an ALIGN slot, which deskew takes
    // out of the stream like a good one, so it damages no frame. The next word of a longer
    // burst can be the pair's second word or a frame word, so its frame may be damaged.
    align_hit = note.fault == INJECT_BURST && note.kind == KIND_ALIGN;

    // The word after a burst was damaged when the reference counted it, and may have been when
    // no count was taken
    if (note.fault == INJECT_BURST && note.extra > 0) words++;
    restart = 1'b0;
    for (int w = note.first; w <= words; w++) begin
      if (w == words && (note.fault != INJECT_BURST || note.extra >= 0)) break;
      if (align_hit && w == 0) continue;
      id = frame_at(sender, note.sent + w * LINK_PERIOD, sof, replay);
      if (id == -1) continue;

      // In recovery a replayed frame may be frame E, and a damaged one starts a new recovery
      if (sof || replay || id == -2) restart = 1'b1;
      if (id == -2) id = -1000 - w;
      if (w < words && id >= 0 && !(align_hit && w == 1)) begin
        if (!holds(sure, id)) sure.push_back(id);
      end else if (!holds(sure, id) && !holds(maybe, id)) begin
        maybe.push_back(id);
      end
    end

    // Replays from the state of the receiver
    low = 0;
    high = 0;
    if (sure.size() + maybe.size() == 0) begin
      state = "no frame damaged";
    end else if (note.sent < recovery_sure[note.direction]) begin
      state = "receiver in recovery";
      high = restart;
    end else if (note.sent < recovery_maybe[note.direction]) begin
      state = "receiver may be in recovery";
      high = sure.size() + maybe.size();
    end else begin
      state = "receiver not in recovery";
      low  = sure.size() > 0;
      high = sure.size() + maybe.size();
    end
    if (sure.size() + maybe.size() > 0) begin
      if (note.sent >= recovery_sure[note.direction] && sure.size() > 0)
        recovery_sure[note.direction] = note.sent + 2 * CHANNEL_LATENCY * LINK_PERIOD;
      recovery_maybe[note.direction] = note.sent + RECOVERY_SPAN * LINK_PERIOD;
    end
    replay_low[sender] += low;
    replay_high[sender] += high;
    if (low != high) replay_unsure++;
    $display("  %s (%0d) on %s, %s lane %0d, sent at link cycle %0d: %0d frames damaged, %0d more possible, %s, %0d to %0d replays by %s",
             inject_name(note.fault), note.amount, note.kind.name(),
             note.direction == AB ? "A to B" : "B to A", note.lane, link_cycles(0, note.sent),
             sure.size(), maybe.size(), state, low, high, end_name(sender));
  end
  fault_notes.delete();
endfunction

// Put the predicted replays into the expectations and say whether they are exact
function automatic void expect_replays(inout expected_t expected_a, inout expected_t expected_b);
  predict_replays();
  expected_a.retry_min = replay_low[END_A];
  expected_a.retry_max = replay_high[END_A];
  expected_b.retry_min = replay_low[END_B];
  expected_b.retry_max = replay_high[END_B];
  $display("  replays predicted: A %0d to %0d, B %0d to %0d%s", replay_low[END_A],
           replay_high[END_A], replay_low[END_B], replay_high[END_B],
           pick(replay_unsure == 0, ", exact", $sformatf(", %0d faults not exact", replay_unsure)));
endfunction

// A replay delayed by a lost NACK must not meet a second recovery, so lengthen RECOVERY_TIMEOUT
// to 1,024 cycles (NACK_REPEAT stays 32)
task automatic raise_recovery_timeout();
  steps.commit_both(12'h028, {4'd0, 12'd1024, 8'd0, 8'd32});
  $display("RECOVERY_TIMEOUT set to 1024 at both ends");
endtask

// Note the NACK faults that reached their word on each lane
task automatic note_nack_faults(input int direction, input int fault, input int amount);
  for (int l = 0; l < LANES; l++)
  if (u_link.damage_seen[direction][l] && u_link.hit_kind[direction][l] == KIND_NACK)
    note_fault(direction, l, fault, amount);
endtask

// Damage the NACK that end B's receiver sends next, on every lane of the row
task automatic arm_nack_faults(input int direction, input int fault, input int amount);
  for (int l = 0; l < LANES; l++) begin
    wait_fault_idle(direction, l);
    if (fault == INJECT_BURST) u_link.burst(direction, l, amount, KIND_NACK);
    else u_link.silent_byte(direction, l, amount, KIND_NACK);
  end
  run_link(3);
endtask

task automatic wait_nack_damage(input int direction, output bit hit);
  realtime start;
  start = now();
  hit   = 1'b0;
  while (link_cycles(
      start, now()
  ) < 3000) begin
    hit = 1'b1;
    for (int l = 0; l < LANES; l++) if (!u_link.damage_seen[direction][l]) hit = 1'b0;
    if (hit) break;
    run_link(1);
  end
  if (!hit) for (int l = 0; l < LANES; l++) u_link.cancel(direction, l);
  run_link(2);
endtask

// One damaged word on each word kind in turn, as code violation and as silent byte
task automatic test_single_errors();
  word_kind_e kinds[8] = '{
      KIND_SOF,
      KIND_DATA,
      KIND_END,
      KIND_ACK,
      KIND_FCT,
      KIND_ALIGN,
      KIND_IDLE,
      KIND_NACK
  };
  realtime start;
  realtime damage_time;
  expected_t expected_a;
  expected_t expected_b;
  int crc8_hits;
  int crc16_hits;
  int lane;
  int amount;
  bit hit;
  test_rng = new(env.cfg.seed, 32'h401);
  env.cfg.length_min = 1;
  env.cfg.length_max = 600;
  env.cfg.gap_percent = 20;
  env.cfg.ready_percent = 90;
  bring_up();
  raise_error_threshold();
  raise_recovery_timeout();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(3000);

  for (int pass = 0; pass < 2; pass++) begin
    int fault;
    fault = pass == 0 ? INJECT_BURST : INJECT_SILENT;
    $display("phase: one %s on each word kind, A to B", inject_name(fault));
    reset_replays();
    crc8_hits  = 0;
    crc16_hits = 0;
    foreach (kinds[i]) begin
      lane = test_rng.below(LANES);
      if (kinds[i] == KIND_NACK) begin
        // Provoke a NACK from A with a code violation in a frame from B
        amount = fault == INJECT_BURST ? 1 : silent_byte_for(KIND_NACK);
        take_error_base(AB);
        take_error_base(BA);
        arm_nack_faults(AB, fault, amount);
        inject_or_fail(BA, lane, INJECT_BURST, KIND_DATA, 0, 1, damage_time);
        note_fault(BA, lane, INJECT_BURST, 1);
        wait_nack_damage(AB, hit);
        if (!hit) fail("no NACK from end A after a damaged frame");
        note_nack_faults(AB, fault, amount);
        $display("  %s on the NACK row sent by A", inject_name(fault));
        if (fault == INJECT_SILENT) crc8_hits += LANES;
      end else if (kinds[i] == KIND_IDLE) begin
        // A busy link sends no IDLE, so let A's transmit buffers drain first
        env.cfg.pause[END_A] = 1'b1;
        run_link(400);
        amount = fault == INJECT_BURST ? 1 : silent_byte_for(kinds[i]);
        take_error_base(AB);
        inject_or_fail(AB, lane, fault, kinds[i], 0, amount, damage_time);
        note_fault(AB, lane, fault, amount);
        env.cfg.pause[END_A] = 1'b0;
      end else begin
        amount = fault == INJECT_BURST ? 1 : silent_byte_for(kinds[i]);
        take_error_base(AB);
        inject_or_fail(AB, lane, fault, kinds[i], 0, amount, damage_time);
        note_fault(AB, lane, fault, amount);
        if (fault == INJECT_SILENT && kinds[i] inside {KIND_SOF, KIND_ACK, KIND_FCT}) crc8_hits++;
        if (fault == INJECT_SILENT && kinds[i] inside {KIND_DATA, KIND_END}) crc16_hits++;
      end
      run_link(1500);
    end

    // Check this pass, then clear for the next
    run_link(1500);
    expected_a = clean_expectation();
    expected_b = clean_expectation();
    expect_replays(expected_a, expected_b);
    if (pass == 0) begin
      expected_a.check_crc8 = 1'b0;
      expected_b.check_crc8 = 1'b0;
    end else begin
      expected_b.crc8  = crc8_hits;
      expected_b.crc16 = crc16_hits;
    end
    check_both(expected_a, expected_b);
    clear_all_counters();
  end

  finish_traffic("single errors", start);
  check_both(clean_expectation(), clean_expectation());
endtask

// Bursts of 2 to 4 words at random places, at most one per lane and error window
task automatic test_bursts();
  int rounds;
  realtime start;
  realtime round_start;
  realtime damage_time;
  expected_t expected;
  int round_cycles;
  int bursts;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  test_rng = new(env.cfg.seed, 32'h402);
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 80;
  bring_up();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  round_cycles = ERROR_WINDOW + 2 * LANES * 1600 + 500;
  bursts = 0;
  for (int r = 0; r < rounds; r++) begin
    $display("phase: burst round %0d", r);
    round_start = now();
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < LANES; l++) begin
        run_link(test_rng.range(100, 1500));
        inject_or_fail(d, l, INJECT_BURST, KIND_ANY, 0, test_rng.range(2, 4), damage_time);
        bursts++;
      end
    end
    run_link(round_cycles - int'(link_cycles(round_start, now())));
  end
  finish_traffic("bursts", start);
  expected = clean_expectation();
  expected.retry_max = bursts;
  expected.check_crc8 = 1'b0;
  check_both(expected, expected);
endtask

// Damage the NACK itself, and then its first repeat as well
task automatic test_nack_hit();
  realtime start;
  realtime damage_time;
  expected_t expected_a;
  expected_t expected_b;
  bit hit;
  int cases;
  if (!$value$plusargs("CASES=%d", cases)) cases = 6;
  test_rng = new(env.cfg.seed, 32'h403);
  env.cfg.length_min = 64;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 90;
  bring_up();
  raise_error_threshold();
  raise_recovery_timeout();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  reset_replays();
  for (int i = 0; i < cases; i++) begin
    int length;
    int lane;
    length = test_rng.range(1, 4);
    lane = test_rng.below(LANES);
    $display("phase: NACK hit %0d, burst of %0d on the NACK%s", i, length, pick(
             i >= cases / 2, " and its first repeat", ""));
    take_error_base(AB);
    take_error_base(BA);
    arm_nack_faults(BA, INJECT_BURST, length);
    inject_or_fail(AB, lane, INJECT_BURST, KIND_DATA, 0, 1, damage_time);
    note_fault(AB, lane, INJECT_BURST, 1);
    wait_nack_damage(BA, hit);
    if (!hit) fail("no NACK from end B after a damaged frame");
    note_nack_faults(BA, INJECT_BURST, length);
    if (i >= cases / 2) begin
      take_error_base(BA);
      arm_nack_faults(BA, INJECT_BURST, 1);
      wait_nack_damage(BA, hit);
      if (!hit) fail("no repeated NACK from end B");
      note_nack_faults(BA, INJECT_BURST, 1);
    end
    run_link(2500);
  end
  finish_traffic("NACK hit", start);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expect_replays(expected_a, expected_b);
  expected_a.check_crc8 = 1'b0;
  expected_b.check_crc8 = 1'b0;
  check_both(expected_a, expected_b);
endtask

// Wrap the sequence many times with the retry buffer full, ACKs destroyed in stretches
task automatic test_seq_wrap();
  int wraps;
  int rounds;
  int full_rounds;
  int held_rounds;
  int hits_seen[TB_MAX_LANES];
  int acks_damaged;
  bit hold;
  bit full;
  realtime full_time;
  realtime start;
  realtime round_start;
  expected_t expected_a;
  expected_t expected_b;
  if (!$value$plusargs("WRAPS=%d", wraps)) wraps = 8;
  test_rng = new(env.cfg.seed, 32'h404);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  start = now();
  set_traffic(END_A, -1);
  run_link(1000);
  rounds = 0;
  full_rounds = 0;
  held_rounds = 0;
  acks_damaged = 0;
  while (env.link.new_frames[END_A] < 64 * wraps) begin
    // Destroy every ACK from B until A has 16 frames outstanding, in odd rounds past ACK_TIMEOUT
    hold = rounds % 2 == 1;
    full = 1'b0;
    env.link.max_outstanding[END_A] = 0;
    for (int l = 0; l < LANES; l++) hits_seen[l] = u_link.hits[BA][l];
    round_start = now();
    while (link_cycles(
        round_start, now()
    ) < 20000) begin
      if (env.link.max_outstanding[END_A] >= 16) begin
        if (!full) full_time = now();
        full = 1'b1;
        if (!hold || link_cycles(full_time, now()) > ACK_TIMEOUT + 300) break;
      end
      for (int l = 0; l < LANES; l++) begin
        if (u_link.hits[BA][l] != hits_seen[l]) begin
          acks_damaged += u_link.hits[BA][l] - hits_seen[l];
          hits_seen[l] = u_link.hits[BA][l];
          env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
        end
        if (u_link.fault_idle[BA][l]) u_link.silent_byte(BA, l, 2, KIND_ACK);
      end
      run_link(2);
    end
    if (full) full_rounds++;
    if (full && hold) held_rounds++;

    // Let ACKs through again
    for (int l = 0; l < LANES; l++) u_link.cancel(BA, l);
    run_link(3);
    for (int l = 0; l < LANES; l++) begin
      if (u_link.hits[BA][l] != hits_seen[l]) begin
        acks_damaged += u_link.hits[BA][l] - hits_seen[l];
        env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
      end
    end
    rounds++;
    $display("  round %0d: %0d frames outstanding at most%s, %0d new frames so far", rounds,
             env.link.max_outstanding[END_A], pick(hold, ", held past ACK_TIMEOUT", ""),
             env.link.new_frames[END_A]);
    run_link(2500);
  end
  finish_traffic("sequence wrap", start);
  $display(
      "  %0d new frames (%0d sequence wraps), %0d ACKs destroyed, window full in %0d of %0d rounds",
      env.link.new_frames[END_A], env.link.new_frames[END_A] / 64, acks_damaged, full_rounds,
      rounds);
  if (full_rounds == 0) fail("the retry window never reached 16 frames");
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.crc8 = acks_damaged;
  expected_a.retry_min = held_rounds;
  expected_a.retry_max = 3 * held_rounds;
  check_both(expected_a, expected_b);
endtask

// Measure one damaged word: damage at B's port to the first beat of its frame's data at B's AXI port
task automatic measure_recovery(input int lane, input int fault, input word_kind_e kind,
                                input int data_index, input int amount, output longint cycles,
                                output bit hit, output int position);
  realtime damage_time;
  realtime hit_time;
  realtime start;
  frame_record_t record;
  int frame_id;
  int number;
  int vc;
  position = -1;
  inject(AB, lane, fault, kind, data_index, amount, 3000, hit, damage_time, hit_time);
  if (!hit) return;
  if (!env.link.locate(END_A, lane, hit_time, frame_id, position)) begin
    fail($sformatf("damaged word on lane %0d at %0.1f ns is not a frame word", lane, hit_time / 1ns
         ));
    return;
  end
  start = now();
  while (!env.link.find_frame(
      END_A, frame_id, record
  )) begin
    if (link_cycles(start, now()) > 1000) begin
      fail("the damaged frame never ended at the transmitter");
      return;
    end
    run_link(1);
  end
  number = int'(record.first_word[27:16]);
  vc = int'(record.first_word[30:28]);
  while (!(env.sb.first_beat_time[END_A][vc].exists(
      number
  ) && env.sb.first_beat_time[END_A][vc][number] > damage_time)) begin
    if (link_cycles(damage_time, now()) > 5000) begin
      fail(
          $sformatf(
          "data of frame %0d (packet %0d) not delivered within 5000 link cycles", record.seq, number
          ));
      return;
    end
    run_link(1);
  end
  cycles = link_cycles(damage_time, env.sb.first_beat_time[END_A][vc][number]);
  $display("  lane %0d, frame word %0d of %0d (%s), %s at link cycle %0d: %0d link cycles", lane,
           position, record.words + 1, kind.name(), inject_name(fault), link_cycles(0, damage_time
           ), cycles);
endtask

// Note the worst case
function automatic void note_recovery(input longint cycles, input string what, inout longint worst,
                                      inout string worst_case);
  if (cycles > worst) begin
    worst = cycles;
    worst_case = what;
  end
endfunction

// Recovery time for a damaged word at every position of a frame
task automatic test_recovery_time();
  longint cycles;
  longint worst;
  int injections;
  int silent_hits;
  int skipped;
  int position;
  int missing;
  bit hit;
  bit covered[2][];
  realtime start;
  string worst_case;
  expected_t expected_a;
  expected_t expected_b;
  test_rng = new(env.cfg.seed, 32'h409);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  raise_error_threshold();
  start = now();
  env.cfg.packets[END_A][0] = -1;
  run_link(3000);
  worst = 0;
  injections = 0;
  silent_hits = 0;
  skipped = 0;
  covered[INJECT_BURST] = new[FRAME_WORDS + 2];
  covered[INJECT_SILENT] = new[FRAME_WORDS + 2];

  if (LANES == 1) begin
    // Each position in turn: SOF, payload words 1 to FRAME_WORDS, END
    $display(
        "phase: each frame word damaged once by a code violation, each payload word once by a silent byte");
    for (int p = 0; p <= FRAME_WORDS + 1; p++) begin
      for (int fault = INJECT_BURST; fault <= INJECT_SILENT; fault++) begin
        word_kind_e kind;
        if (fault == INJECT_SILENT && (p == 0 || p == FRAME_WORDS + 1)) continue;
        kind = p == 0 ? KIND_SOF : (p == FRAME_WORDS + 1 ? KIND_END : KIND_DATA);
        measure_recovery(0, fault, kind, kind == KIND_DATA ? p : 0,
                         fault == INJECT_BURST ? 1 : test_rng.below(4), cycles, hit, position);
        if (!hit) begin
          skipped++;
          continue;
        end
        injections++;
        if (fault == INJECT_SILENT) silent_hits++;
        covered[fault][position] = 1'b1;
        note_recovery(cycles, $sformatf("word %0d %s", position, inject_name(fault)), worst,
                      worst_case);
        run_link(200);
      end
    end
  end else begin
    // The channel model targets payload words per lane only, so sample random lanes and times
    $display("phase: random frame words damaged until every position was hit by both faults");
    for (int attempt = 0; attempt < 40 * FRAME_WORDS; attempt++) begin
      int fault;
      int lane;
      word_kind_e kind;
      missing = 0;
      for (int p = 0; p <= FRAME_WORDS + 1; p++) begin
        if (!covered[INJECT_BURST][p]) missing++;
        if (p >= 1 && p <= FRAME_WORDS && !covered[INJECT_SILENT][p]) missing++;
      end
      if (missing == 0) break;
      fault = test_rng.below(2);
      lane  = test_rng.below(LANES);
      kind  = KIND_DATA;
      if (fault == INJECT_BURST && !covered[INJECT_BURST][0] && test_rng.percent(20))
        kind = KIND_SOF;
      if (fault == INJECT_BURST && !covered[INJECT_BURST][FRAME_WORDS+1] && test_rng.percent(20))
        kind = KIND_END;
      run_link(test_rng.below(FRAME_ROWS + 3));
      measure_recovery(lane, fault, kind, 0, fault == INJECT_BURST ? 1 : test_rng.below(4), cycles,
                       hit, position);
      if (!hit) begin
        skipped++;
        continue;
      end
      injections++;
      if (fault == INJECT_SILENT) silent_hits++;
      if (position >= 0) covered[fault][position] = 1'b1;
      note_recovery(cycles, $sformatf("lane %0d word %0d %s", lane, position, inject_name(fault)),
                    worst, worst_case);
      run_link(200);
    end
  end

  missing = 0;
  for (int p = 0; p <= FRAME_WORDS + 1; p++) begin
    if (!covered[INJECT_BURST][p]) missing++;
    if (p >= 1 && p <= FRAME_WORDS && !covered[INJECT_SILENT][p]) missing++;
  end
  $display("recovery: %0d damaged words, worst %0d link cycles (%s), limit 234", injections, worst,
           worst_case);
  if (skipped > 0) $display("  %0d faults found no word of their kind and were withdrawn", skipped);
  if (missing > 0) env.mismatches.push_back($sformatf("%0d fault positions never hit", missing));
  if (worst > 234)
    env.mismatches.push_back($sformatf(
                             "worst recovery %0d link cycles (%s), limit 234", worst, worst_case));
  report_mismatches("recovery time");
  finish_traffic("recovery", start);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.retry_min = injections;
  expected_a.retry_max = 2 * injections;
  expected_b.crc16 = silent_hits;
  expected_b.check_crc8 = 1'b0;
  check_both(expected_a, expected_b);
endtask

// Bursts of each length from one to four words inside full frames, both ways
task automatic test_burst_lengths();
  realtime start;
  realtime damage_time;
  expected_t expected_a;
  expected_t expected_b;
  test_rng = new(env.cfg.seed, 32'h40A);

  // Packets of two full frames keep every burst and the word after it inside one frame
  env.cfg.length_min = 8 * FRAME_WORDS;
  env.cfg.length_max = 8 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  raise_error_threshold();
  raise_recovery_timeout();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  reset_replays();
  for (int round = 0; round < 2; round++) begin
    for (int length = 1; length <= 4; length++) begin
      for (int direction = AB; direction <= BA; direction++) begin
        int lane;
        lane = test_rng.below(LANES);
        $display("phase: burst of %0d from payload word 2, %s", length,
                 direction == AB ? "A to B" : "B to A");
        take_error_base(direction);
        inject_or_fail(direction, lane, INJECT_BURST, KIND_DATA, 2, length, damage_time);
        note_fault(direction, lane, INJECT_BURST, length);
        run_link(1500);
      end
    end
  end
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expect_replays(expected_a, expected_b);
  expected_a.check_crc8 = 1'b0;
  expected_b.check_crc8 = 1'b0;
  finish_traffic("burst lengths", start);
  $display("  frames replayed on the line: %0d by A, %0d by B", env.link.replayed_frames[END_A],
           env.link.replayed_frames[END_B]);
  check_both(expected_a, expected_b);
endtask

// ACK timeout: every ACK from B destroyed until A must have replayed once, in several rounds
task automatic test_ack_timeout();
  int rounds;
  int hits_seen[TB_MAX_LANES];
  int acks_damaged;
  int replayed_before;
  realtime start;
  realtime hold_start;
  expected_t expected_a;
  expected_t expected_b;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  test_rng = new(env.cfg.seed, 32'h40B);
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 16 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  acks_damaged = 0;
  for (int round = 0; round < rounds; round++) begin
    // Destroy B's ACKs from here. The last one let through reaches A within the channel
    // latency, and A's count runs from when it moves. The hold adds 150 cycles for A's
    // receive path and the next frame boundary, which the specification does not give, and
    // ends long before a second ACK_TIMEOUT could pass.
    $display("phase: ACK timeout %0d, every ACK from B destroyed for %0d cycles", round,
             CHANNEL_LATENCY + ACK_TIMEOUT + 150);
    replayed_before = env.link.replayed_frames[END_A];
    for (int l = 0; l < LANES; l++) hits_seen[l] = u_link.hits[BA][l];
    hold_start = now();
    while (link_cycles(hold_start, now()) < CHANNEL_LATENCY + ACK_TIMEOUT + 150) begin
      for (int l = 0; l < LANES; l++) begin
        if (u_link.hits[BA][l] != hits_seen[l]) begin
          acks_damaged += u_link.hits[BA][l] - hits_seen[l];
          hits_seen[l] = u_link.hits[BA][l];
          env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
        end
        if (u_link.fault_idle[BA][l]) u_link.silent_byte(BA, l, 2, KIND_ACK);
      end
      run_link(1);
    end
    for (int l = 0; l < LANES; l++) u_link.cancel(BA, l);
    run_link(3);
    for (int l = 0; l < LANES; l++) begin
      if (u_link.hits[BA][l] != hits_seen[l]) begin
        acks_damaged += u_link.hits[BA][l] - hits_seen[l];
        env.link.kill_ack(END_B, u_link.hit_time[BA][l]);
      end
    end

    // The monitor shows that the expected replay went out
    if (env.link.replayed_frames[END_A] == replayed_before)
      fail($sformatf("no frame replayed by A while its ACKs were held in round %0d", round));
    $display("  %0d frames replayed by A, %0d frames outstanding at most",
             env.link.replayed_frames[END_A] - replayed_before, env.link.max_outstanding[END_A]);
    run_link(2500);
  end
  finish_traffic("ACK timeout", start);
  $display("  %0d ACKs destroyed", acks_damaged);
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expected_a.crc8 = acks_damaged;
  expected_a.retry_min = rounds;
  expected_a.retry_max = rounds;
  check_both(expected_a, expected_b);
endtask

// Lane-set constants as in LANE_CFG and COMMIT_STATUS, and the wait for both ends' maps
localparam int TAKEOVER_ROLE_HOT = 1;
localparam int TAKEOVER_COMMIT_DONE = 2;
localparam int TAKEOVER_SETTLE_WAIT = 8000;

// Stuck-lane takeover with frames outstanding at one end only. The sender's frames have all
// crossed and its ACKs are held, so no frame is damaged and the switch alone makes it replay.
task automatic takeover_case(input int sender, input int lane, input logic [7:0] map_after);
  int direction;
  int replayed_before;
  realtime start;
  counters_t c[ENDS];
  direction = sender == END_A ? BA : AB;
  $display("phase: end %s holds unacknowledged frames, lane %0d stuck from %s to %s",
           end_name(sender), lane, end_name(1 - sender), end_name(sender));
  clear_all_counters();
  env.cfg.pause[sender] = 1'b0;
  env.cfg.packets[sender][0] = -1;
  run_link(2000);
  start_ack_hold(1 - sender);
  run_link(100);
  env.cfg.pause[sender] = 1'b1;
  run_link(400);
  replayed_before = env.link.replayed_frames[sender];
  if (env.link.in_frame[sender]) fail($sformatf("end %s still sending after its pause", end_name(
                                                sender)));

  // The stuck lane fails at the sender's receiver, and the hot spare takes over
  u_link.stuck(direction, lane, 1'b1);
  start = now();
  while (env.link.replayed_frames[sender] == replayed_before && link_cycles(start, now()) < 5000)
    run_link(1);
  if (env.link.replayed_frames[sender] == replayed_before)
    fail($sformatf("end %s replayed nothing within 5000 link cycles of the stuck lane", end_name(
                   sender)));
  $display("  end %s replays from link cycle %0d, %0d after the lane stuck", end_name(sender),
           link_cycle, link_cycles(start, now()));
  stop_ack_hold(1 - sender);
  mlane_expect_maps("takeover", map_after, map_after, TAKEOVER_SETTLE_WAIT);
  run_link(1000);
  for (int e = 0; e < ENDS; e++) loss_counters(e, c[e]);
  expect_equal($sformatf("end %s RETRY after its takeover", end_name(sender)), c[sender].retry, 1);
  expect_equal($sformatf("end %s RETRY after the takeover of %s", end_name(1 - sender), end_name(
               sender)), c[1-sender].retry, 0);
  expect_equal("end A CRC16_ERR", c[END_A].crc16, 0);
  expect_equal("end B CRC16_ERR", c[END_B].crc16, 0);

  // The lane comes back as a hot spare
  u_link.stuck(direction, lane, 1'b0);
  run_link(3000);
  mlane_expect_maps("stuck lane back", map_after, map_after, TAKEOVER_SETTLE_WAIT);
  env.cfg.pause[sender] = 1'b0;
  env.cfg.packets[sender][0] = env.sb.accepted[sender][0];
  run_link(2000);
endtask

// A hot spare takes over a stuck lane from each side in turn
task automatic test_takeover_retry();
  int roles[TB_MAX_LANES];
  int directions[TB_MAX_LANES];
  realtime start;
  logic [7:0] all;
  all = 8'((1 << LANES) - 1);
  env.cfg.length_min = 256;
  env.cfg.length_max = 256;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  mlane_bring_up();

  // ACK_TIMEOUT of 4,000 cycles keeps the held ACKs from causing a replay of their own
  commit_both(12'h024, {4'd0, 12'd4000, 8'd0, 8'd8});
  mlane_default_table(roles, directions);
  roles[LANES-1] = TAKEOVER_ROLE_HOT;
  mlane_write_table(END_A, roles, directions);
  $display("phase: lane %0d made a hot spare", LANES - 1);
  mlane_commit_expect("hot spare", END_A, TAKEOVER_COMMIT_DONE);
  mlane_expect_maps("hot spare", all & ~(8'(1) << (LANES - 1)), all & ~(8'(1) << (LANES - 1)),
                    TAKEOVER_SETTLE_WAIT);
  start = now();
  takeover_case(END_A, 0, all & ~8'b0001);
  takeover_case(END_B, 1, all & ~8'b0010);
  report_mismatches("RETRY after a takeover");
  finish_traffic("takeovers", start);
endtask

// A damaged word in a frame that the receiver drops while in recovery starts no new recovery.
// Frame E is damaged at payload word 12, and the frame after it at payload word 1 to 8.
task automatic test_recovery_hits();
  realtime start;
  realtime damage_time;
  expected_t expected_a;
  expected_t expected_b;
  test_rng = new(env.cfg.seed, 32'h40C);
  env.cfg.length_min = 8 * FRAME_WORDS;
  env.cfg.length_max = 8 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  raise_error_threshold();
  raise_recovery_timeout();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  run_link(2000);
  reset_replays();
  for (int word = 1; word <= 8; word++) begin
    for (int direction = AB; direction <= BA; direction++) begin
      $display("phase: frame E damaged at payload word 12, the next frame at word %0d, %s", word,
               direction == AB ? "A to B" : "B to A");
      take_error_base(direction);
      inject_or_fail(direction, 0, INJECT_BURST, KIND_DATA, 12, 1, damage_time);
      note_fault(direction, 0, INJECT_BURST, 1);
      take_error_base(direction);
      inject_or_fail(direction, 0, INJECT_BURST, KIND_DATA, word, 1, damage_time);
      note_fault(direction, 0, INJECT_BURST, 1);
      run_link(1500);
    end
  end
  expected_a = clean_expectation();
  expected_b = clean_expectation();
  expect_replays(expected_a, expected_b);
  expected_a.check_crc8 = 1'b0;
  expected_b.check_crc8 = 1'b0;
  finish_traffic("damage in recovery", start);
  check_both(expected_a, expected_b);
endtask

// ACK and NACK words that reach A with a good CRC-8 but that the window rules ignore, each put
// by the channel in place of IDLE words of B, as a multi-bit error that CRC-8 misses. B sends
// no frames and ACKs at most every 255 cycles, so its rows are mostly IDLE and A's window
// often fills. Every case must leave A where the rules put it and start no replay.
localparam int WINDOW_CASES = 5;
localparam int WINDOW_ACK_GAP = 255;
localparam int WINDOW_SAFE_CYCLES = 200;
localparam int WINDOW_REPLAY_WATCH = 300;

function automatic string window_case_name(input int index);
  case (index)
    0: return "ACK outside the window";
    1: return "NACK outside the window with a new recovery number";
    2: return "NACK inside the window with the last recovery number received";
    3: return "ACK and, in a higher slot, a NACK behind the A that the ACK leaves";
    default: return "NACK and, in a higher slot, an ACK that leaves the NACK behind A";
  endcase
endfunction

function automatic logic [31:0] window_word(input logic [7:0] code, input int number,
                                            input int recovery);
  logic [31:0] word;
  word = {8'h00, code == CODE_NACK ? 8'(recovery % 16) : 8'h00, 2'b00, 6'(number), code};
  word[31:24] = crc8(word);
  return word;
endfunction

// An IDLE word of B on a lane of its map, which the far end reads and then drops
function automatic bit window_idle(input int lane);
  logic [31:0] word;
  word = phy_tx_data[END_B][lane];
  return phy_tx_quiet[END_B][lane] === 1'b0 && phy_pd[END_B][lane] === 1'b0 &&
      env.link.tx_map[END_B][lane] && phy_tx_k[END_B][lane] == 4'b0001 && word[7:0] == CODE_IDLE &&
      word[31:16] == 16'h0000 && word[15:8] inside {8'h00, 8'h08};
endfunction

// Number after the newest frame of A that B has surely accepted: sent whole and new, its END
// sent long enough ago to have crossed the channel and B's receive path
function automatic int window_received();
  frame_record_t frame;
  for (int i = env.link.frames[END_A].size() - 1; i >= 0; i--) begin
    frame = env.link.frames[END_A][i];
    if (frame.replay || frame.broken || frame.end_kind < 1) continue;
    if (frame.end_time + WINDOW_SAFE_CYCLES * LINK_PERIOD <= now()) return (frame.seq + 1) % SEQ_COUNT;
  end
  return -1;
endfunction

// Forge one case on the next row of B that suits it, then compare A in the link model with
// the rules and check that A starts no replay
task automatic window_case(input int index, inout int recovery);
  logic [31:0] word[2];
  int lanes[2];
  int count;
  int found;
  int predicted;
  int received;
  int number;
  int ack_number;
  int expected;
  int expected_recovery;
  int naive;
  int replayed_before;
  int next_before;
  int hits_before[2];
  bit reached;
  bit taken;
  realtime sent;
  far_window_t prior;
  far_window_t later;
  count = index >= 3 ? 2 : 1;
  $display("phase: case %0d, %s", index, window_case_name(index));

  // Wait for a row of B without ACK or NACK, with enough IDLE words, at a negative edge so that
  // the fault takes the word sent at the next edge
  found = 0;
  for (int waited = 0; found < count; waited++) begin
    if (waited > 20000) fail($sformatf("case %0d: no row of B found in 20000 link cycles", index));
    @(negedge link_clk);
    found = 0;
    taken = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (phy_tx_k[END_B][l] == 4'b0001 && phy_tx_data[END_B][l][7:0] inside {CODE_ACK, CODE_NACK})
        taken = 1'b1;
      else if (found < count && window_idle(l)) begin
        lanes[found] = l;
        found++;
      end
    end
    predicted = env.link.last_ack[END_B];
    received = window_received();
    if (taken || !env.link.ack_seen[END_B]) found = 0;
    if (index == 2 && (env.link.next_new_seq[END_A] - predicted + SEQ_COUNT) % SEQ_COUNT < 2)
      found = 0;
    if (index >= 3 && (received < 0 || received == predicted ||
                       !in_window(predicted, env.link.next_new_seq[END_A], received)))
      found = 0;
  end

  // Forge the words. A is expected at B's last ACK when the row arrives.
  ack_number = received;
  case (index)
    0: begin
      number = (predicted + SEQ_COUNT / 2) % SEQ_COUNT;
      word[0] = window_word(CODE_ACK, number, 0);
    end
    1: begin
      number = (predicted + SEQ_COUNT / 2) % SEQ_COUNT;
      recovery = (recovery + 8) % 16;
      word[0] = window_word(CODE_NACK, number, recovery);
    end
    2: begin
      number = (predicted + 1) % SEQ_COUNT;
      word[0] = window_word(CODE_NACK, number, recovery);
    end
    3: begin
      number = predicted;
      recovery = (recovery + 1) % 16;
      word[0] = window_word(CODE_ACK, ack_number, 0);
      word[1] = window_word(CODE_NACK, number, recovery);
    end
    default: begin
      number = predicted;
      recovery = (recovery + 1) % 16;
      word[0] = window_word(CODE_NACK, number, recovery);
      word[1] = window_word(CODE_ACK, ack_number, 0);
    end
  endcase
  for (int i = 0; i < count; i++) begin
    hits_before[i] = u_link.hits[BA][lanes[i]];
    u_link.replace(BA, lanes[i], '0, '0, word[i], 4'b0001);
  end
  replayed_before = env.link.replayed_frames[END_A];
  run_link(3);
  for (int i = 0; i < count; i++) begin
    if (u_link.hits[BA][lanes[i]] != hits_before[i] + 1)
      fail($sformatf("case %0d: no word replaced on lane %0d from B to A", index, lanes[i]));
    if (i == 0) sent = u_link.hit_time[BA][lanes[i]];
    else if (u_link.hit_time[BA][lanes[i]] != sent)
      fail($sformatf("case %0d: words replaced in different rows", index));
    env.link.replace_word(END_B, lanes[i], sent, word[i], 4'b0001);
    $display("  lane %0d from B to A carries %08x in place of an IDLE word sent at link cycle %0d",
             lanes[i], word[i], link_cycles(0, sent));
  end

  // Take A just before and just after the link model applies the row
  while (now() < sent + (CHANNEL_LATENCY - 1) * LINK_PERIOD) @(negedge link_clk);
  env.link.deliver_acks(END_A, now());
  prior = '{env.link.known_ack[END_A], env.link.known_recovery[END_A]};
  next_before = env.link.next_new_seq[END_A];
  @(negedge link_clk);
  env.link.deliver_acks(END_A, now());
  later = '{env.link.known_ack[END_A], env.link.known_recovery[END_A]};

  // What the rules leave, and what taking every number in slot order would give
  expected = prior.ack;
  expected_recovery = index == 0 ? prior.recovery : recovery;
  naive = number;
  if (index >= 3) expected = ack_number;
  if (index == 4) naive = ack_number;
  case (index)
    0, 1: reached = !in_window(prior.ack, next_before, number);
    2: reached = in_window(prior.ack, next_before, number) && number != prior.ack &&
        recovery == prior.recovery;
    default:
    reached = in_window(prior.ack, next_before, ack_number) && ack_number != prior.ack &&
        number == prior.ack && recovery != prior.recovery;
  endcase
  $display("  before the row: A %0d, N %0d, last recovery number %0d (B's last ACK %0d)",
           prior.ack, next_before, prior.recovery, predicted);
  $display("  after the row: A %0d and recovery number %0d in the link model, %0d and %0d by the rules, A %0d when every number is taken in slot order%s",
           later.ack, later.recovery, expected, expected_recovery, naive,
           pick(naive != expected, "", ", the same"));
  if (!reached) fail($sformatf("case %0d not reached: A %0d, N %0d when the row arrived", index,
                               prior.ack, next_before));
  if (later.ack != expected || later.recovery != expected_recovery)
    fail($sformatf("case %0d: link model holds A %0d and recovery number %0d, the rules give %0d and %0d",
                   index, later.ack, later.recovery, expected, expected_recovery));

  // No replay may follow
  run_link(WINDOW_REPLAY_WATCH);
  expect_equal($sformatf("case %0d: frames that A replayed within %0d link cycles of the row",
                         index, CHANNEL_LATENCY + WINDOW_REPLAY_WATCH),
               env.link.replayed_frames[END_A] - replayed_before, 0);
endtask

task automatic test_ack_window();
  int cases;
  int recovery;
  realtime start;
  if (!$value$plusargs("CASE_MASK=%d", cases)) cases = (1 << WINDOW_CASES) - 1;
  env.cfg.length_min = 4 * FRAME_WORDS;
  env.cfg.length_max = 16 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  bring_up();
  commit_both(12'h024, {4'd0, 12'(ACK_TIMEOUT), 8'd0, 8'(WINDOW_ACK_GAP)});
  $display("ACK_GAP set to %0d at both ends", WINDOW_ACK_GAP);
  clear_all_counters();
  start = now();
  set_traffic(END_A, -1);
  set_traffic(END_B, 0);
  run_link(2000);
  recovery = env.link.known_recovery[END_A];
  for (int index = 0; index < WINDOW_CASES; index++) begin
    if (!cases[index]) continue;
    if (index >= 3 && LANES < 2) begin
      $display("phase: case %0d, %s, left out: a row of one lane holds one word", index,
               window_case_name(index));
      continue;
    end
    window_case(index, recovery);
    run_link(200);
  end
  report_mismatches("ACK and NACK words outside the rules");
  finish_traffic("ACK window", start);
  $display("  at most %0d frames of A unacknowledged", env.link.max_outstanding[END_A]);
  check_both(clean_expectation(), clean_expectation());
endtask
