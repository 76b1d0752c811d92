// First frame into an open packet

localparam int FIRST_OPEN_FRAME_BYTES = 4 * FRAME_WORDS;
localparam int FIRST_OPEN_FORGE_WAIT = 20000;
localparam int FIRST_OPEN_END_WAIT = 5000;
localparam int FIRST_OPEN_NEXT_WAIT = 20000;
localparam int FIRST_OPEN_SETTLE = 600;

// One forged SOF and what it must leave at B
typedef struct {
  int vc;
  int seq;
  int lane;
  int packet;
  int frames;
  int forged_frame;
  logic [31:0] sent_word;
  logic [31:0] forged_word;
} first_open_case_t;

// First payload word of the newest new frame of A with a sequence number, as the monitor saw it
function automatic bit first_open_first_word(input int seq, output logic [31:0] word);
  frame_record_t frame;
  frame = env.link.current[END_A];
  if (env.link.in_frame[END_A] && frame.seq == seq && !frame.replay && frame.words > 0) begin
    word = frame.first_word;
    return 1'b1;
  end
  for (int i = env.link.frames[END_A].size() - 1; i >= 0; i--) begin
    frame = env.link.frames[END_A][i];
    if (frame.seq != seq || frame.replay) continue;
    word = frame.first_word;
    return frame.words > 0;
  end
  return 1'b0;
endfunction

// Watch the rows of A at each negative edge, so that a replace armed there takes the word sent at
// the next edge. The next packet that starts on the VC is P. One of its later frames, drawn
// from the second to the last, gets the first bit in its SOF on the lane that carries it.
task automatic first_open_forge(inout first_open_case_t c);
  logic [31:0] data;
  logic [31:0] first_word;
  int next_seq;
  int seq;
  int first_seq;
  int seen;
  int length;
  int hits_before;
  realtime start;
  first_seq = -1;
  seen = 0;
  c.lane = -1;
  start = now();
  while (c.lane < 0) begin
    if (link_cycles(start, now()) > FIRST_OPEN_FORGE_WAIT) begin
      fail($sformatf("vc %0d: no frame of A to forge within %0d link cycles", c.vc,
                     FIRST_OPEN_FORGE_WAIT));
      return;
    end
    @(negedge link_clk);

    // Number the SOFs of the row in lane order, as the far end takes them
    next_seq = env.link.next_new_seq[END_A];
    for (int l = 0; l < LANES && c.lane < 0; l++) begin
      if (phy_tx_quiet[END_A][l] !== 1'b0 || phy_pd[END_A][l] !== 1'b0) continue;
      data = phy_tx_data[END_A][l];
      if (phy_tx_k[END_A][l] != 4'b0001 || data[7:0] != CODE_SOF) continue;
      seq = int'(data[21:16]);
      if (seq != next_seq) begin
        fail($sformatf("vc %0d: A replayed frame %0d before the forged SOF", c.vc, seq));
        return;
      end
      next_seq = (next_seq + 1) % SEQ_COUNT;
      if (data[15] || int'(data[10:8]) != c.vc) continue;

      // Take the first frame of P, then count its later frames
      if (data[14]) begin
        if (seen > 0) begin
          fail($sformatf("vc %0d: packet %0d ended after %0d frames, before frame %0d", c.vc,
                         c.packet, seen, c.forged_frame));
          return;
        end
        first_seq = seq;
        seen = 1;
        continue;
      end
      if (seen == 0) continue;
      seen++;

      // Name P by its first payload word and draw the frame to forge
      if (seen == 2) begin
        if (!first_open_first_word(first_seq, first_word)) begin
          fail($sformatf("vc %0d: first frame %0d of the packet not in the link model", c.vc,
                         first_seq));
          return;
        end
        c.packet = int'(first_word[27:16]);
        length = packet_length(END_A, c.vc, c.packet);
        if (first_word[31] != 1'b0 || int'(first_word[30:28]) != c.vc || length < 0) begin
          fail($sformatf("vc %0d: frame %0d of A starts with %08x (%s), no packet of A waiting",
                         c.vc, first_seq, first_word, describe_tag(first_word)));
          return;
        end
        c.frames = (length + FIRST_OPEN_FRAME_BYTES - 1) / FIRST_OPEN_FRAME_BYTES;
        if (c.frames < 3) begin
          fail($sformatf("vc %0d: packet %0d has %0d bytes, fewer than three frames", c.vc,
                         c.packet, length));
          return;
        end
        c.forged_frame = 2 + test_rng.below(c.frames - 1);
        env.sb.loss.mark(END_A, c.vc, c.packet);
      end

      // Put the first bit into the SOF, with its CRC-8 made good again
      if (seen == c.forged_frame) begin
        c.seq = seq;
        c.sent_word = data;
        c.forged_word = data | 32'h0000_4000;
        c.forged_word[31:24] = crc8(c.forged_word);
        hits_before = u_link.hits[AB][l];
        u_link.replace(AB, l, '0, '0, c.forged_word, 4'b0001);
        c.lane = l;
      end
    end
  end

  // Check the hit, and leave no replace armed for the replay of the same SOF
  run_link(3);
  for (int l = 0; l < LANES; l++) u_link.cancel(AB, l);
  if (u_link.hits[AB][c.lane] != hits_before + 1 || u_link.hit_kind[AB][c.lane] != KIND_SOF ||
      u_link.hit_position[AB][c.lane] != 0)
    fail($sformatf("vc %0d: SOF %08x on lane %0d from A to B was not replaced (%0d hits, %s)",
                   c.vc, c.sent_word, c.lane, u_link.hits[AB][c.lane] - hits_before,
                   u_link.hit_kind[AB][c.lane].name()));
  $display("  frame %0d of A (frame %0d of %0d of packet %0d) sent on lane %0d as %08x in place of %08x at link cycle %0d",
           c.seq, c.forged_frame, c.frames, c.packet, c.lane, c.forged_word, c.sent_word,
           link_cycles(0, u_link.hit_time[AB][c.lane]));
endtask

// Check the counters of one end since the last clear, RX_ERROR against the lane-error reference
task automatic first_open_counters(input int end_id, input int retry, input int crc16,
                                   input int drop_rx, input int continuation);
  expected_t expected;
  counters_t c;
  expected = clean_expectation();
  expected.retry_min = retry;
  expected.retry_max = retry;
  expected.crc16 = crc16;
  expected.drop_rx_reset = drop_rx;
  expected.drop_continuation = continuation;
  check_counters(end_id, expected, c);
endtask

// One case on one VC, with every VC of both ends backlogged
task automatic first_open_case(input int vc, output first_open_case_t c);
  int kept_bytes;
  int replayed_before;
  realtime start;
  c.vc = vc;
  c.seq = -1;
  c.lane = -1;
  c.packet = -1;
  c.frames = 0;
  c.forged_frame = 0;
  $display("phase: vc %0d, a later frame of a packet of A arrives at B with the first bit", vc);
  clear_all_counters();
  replayed_before = env.link.replayed_frames[END_A];
  first_open_forge(c);
  if (c.lane < 0) return;
  kept_bytes = (c.forged_frame - 1) * FIRST_OPEN_FRAME_BYTES;

  // Wait for B to end P at its port
  start = now();
  while (!env.sb.loss.outcome_kind[END_A][vc].exists(c.packet) &&
         link_cycles(start, now()) < FIRST_OPEN_END_WAIT)
    run_link(1);
  if (!env.sb.loss.outcome_kind[END_A][vc].exists(c.packet)) begin
    fail($sformatf("vc %0d: B did not end packet %0d within %0d link cycles of the forged SOF",
                   vc, c.packet, FIRST_OPEN_END_WAIT));
    return;
  end
  $display("  packet %0d at B's port of vc %0d after %0d link cycles: %0d bytes%s", c.packet, vc,
           link_cycles(start, now()), env.sb.loss.outcome_bytes[END_A][vc][c.packet],
           pick(env.sb.loss.outcome_kind[END_A][vc][c.packet] == 2, " and an error end beat",
                ", no error end beat"));
  expect_equal($sformatf("vc %0d: packet %0d ended with an error end beat", vc, c.packet),
               env.sb.loss.outcome_kind[END_A][vc][c.packet] == 2, 1);
  expect_equal($sformatf("vc %0d: bytes of packet %0d before its error end", vc, c.packet),
               env.sb.loss.outcome_bytes[END_A][vc][c.packet], kept_bytes);

  // The next packet of the VC follows every replayed frame of P
  start = now();
  while (!env.sb.loss.outcome_kind[END_A][vc].exists(c.packet + 1) &&
         link_cycles(start, now()) < FIRST_OPEN_NEXT_WAIT)
    run_link(1);
  if (!env.sb.loss.outcome_kind[END_A][vc].exists(c.packet + 1)) begin
    fail($sformatf("vc %0d: packet %0d not delivered within %0d link cycles of packet %0d", vc,
                   c.packet + 1, FIRST_OPEN_NEXT_WAIT, c.packet));
    return;
  end
  run_link(FIRST_OPEN_SETTLE);
  $display("  packet %0d delivered, %0d frames replayed by A", c.packet + 1,
           env.link.replayed_frames[END_A] - replayed_before);

  // One replay at A, and at B the forged frame, the packet it ended and the frames left of P
  first_open_counters(END_A, 1, 0, 0, 0);
  first_open_counters(END_B, 0, 1, 1, c.frames - c.forged_frame + 1);
  report_mismatches($sformatf("first frame into the open packet of vc %0d", vc));
  clear_all_counters();
endtask

// A later frame of a packet of A reaches B with the first bit and fails its CRC-16. B must end
// the packet there with an error end beat, take the replayed frames of it as continuations and
// deliver every other packet whole, for each VC in turn while every VC carries traffic.
task automatic test_first_open();
  first_open_case_t cases[$];
  first_open_case_t c;
  realtime start;
  test_rng = new(env.cfg.seed, 32'h411);
  env.cfg.length_min = 2 * FIRST_OPEN_FRAME_BYTES + 1;
  env.cfg.length_max = 4 * FIRST_OPEN_FRAME_BYTES;
  env.cfg.gap_percent = 10;
  env.cfg.ready_percent = 90;
  bring_up();
  env.sb.loss = new(LANES);
  $display("phase: packets of %0d to %0d bytes on every VC both ways", env.cfg.length_min,
           env.cfg.length_max);
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  start = now();
  note_progress();
  watchdog_armed = 1'b1;
  run_link(2000);
  for (int v = 0; v < VCS; v++) begin
    first_open_case(v, c);
    cases.push_back(c);
  end
  finish_traffic("first frames into open packets", start);

  // Every packet whole but the one of each case
  foreach (cases[i]) begin
    expect_equal($sformatf("packets of A on vc %0d ended early", cases[i].vc),
                 env.sb.loss.error_ended[END_A][cases[i].vc], 1);
    expect_equal($sformatf("packets of A on vc %0d missing", cases[i].vc),
                 env.sb.loss.missing[END_A][cases[i].vc], 0);
  end
  expect_equal("packets of B ended early or missing",
               env.sb.loss.total_error_ended(END_B) + env.sb.loss.total_missing(END_B), 0);
  report_mismatches("delivery");
  check_both(clean_expectation(), clean_expectation());
endtask
