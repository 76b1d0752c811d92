// Scheduler reference of the QoS tests

package ldg_tb_qos_pkg;
  import ldg_tb_pkg::*;

  localparam int CHANNELS = TB_MAX_VCS + 1;
  localparam int BROADCAST = TB_MAX_VCS;
  localparam longint BUCKET_FLOOR = -(longint'(1) << 24);
  localparam int GAP_NONE = -1;

  // Token bucket of one channel at one transmitting end, in 1/256 words. Frames
  // are charged their payload words at their END, as the PHY port shows them.
  class bucket_c;
    string name;
    longint level;
    longint gain;
    longint cap;
    int threshold;
    int frame_words;
    longint allowance;
    longint latency;
    longint updated;

    // Isolation the reference expects from its own bucket
    bit predicted;
    int isolations;

    // Isolation seen in the ISOLATION register: no earlier than held_since,
    // seen at seen_cycle
    bit held;
    longint held_since;
    longint seen_cycle;

    // New frames after isolation, held to the balance and the cumulative bound
    int takes_held;
    longint words_held;
    longint lowest_balance;
    longint worst_excess;
    int violations;
    string first_violation;

    // Totals for rates and shares
    int takes;
    longint words;

    // Print every new frame that ends up to this cycle
    longint trace_until;

    function new(input string name, input int frame_words, input int lanes);
      this.name = name;
      this.frame_words = frame_words;
      cap = 512 * longint'(frame_words);
      allowance = 14 * longint'(lanes) + 32;
      level = cap;
      gain = 0;
      threshold = 0;
      latency = 0;
      updated = 0;
      predicted = 1'b0;
      isolations = 0;
      held = 1'b0;
      held_since = 0;
      seen_cycle = 0;
      takes_held = 0;
      words_held = 0;
      lowest_balance = cap;
      worst_excess = -cap;
      violations = 0;
      first_violation = "";
      takes = 0;
      words = 0;
      trace_until = -1;
    endfunction

    // Set the reservation and threshold; a full bucket when the channel has been idle
    function void configure(input int reservation, input int lanes, input int threshold,
                            input longint latency, input longint cycle, input bit full);
      advance(cycle);
      gain = longint'(reservation) * longint'(lanes);
      this.threshold = threshold;
      this.latency = latency;
      if (full) level = cap;
    endfunction

    function void advance(input longint cycle);
      if (cycle <= updated) return;
      level += gain * (cycle - updated);
      if (level > cap) level = cap;
      updated = cycle;
    endfunction

    function void breach(input string text);
      violations++;
      if (violations <= 5) $display("  ISOLATION BREACH %s: %s", name, text);
      if (violations == 1) first_violation = {name, ": ", text};
    endfunction

    // One new frame of this channel: its SOF and END cycles at the PHY port
    function void take(input longint sof, input longint end_cycle, input int frame_words_sent);
      longint bound;
      advance(sof);
      if (held && sof > seen_cycle) begin
        takes_held++;
        words_held += frame_words_sent;

        // Every earlier frame has ended at the port, so the level is the balance
        if (sof > seen_cycle + latency) begin
          if (level < lowest_balance) lowest_balance = level;
          if (level < 256 * longint'(frame_words) - gain * latency)
            breach($sformatf(
                   "frame of %0d words at link cycle %0d with a balance of at most %0.1f words, %0d needed",
                   frame_words_sent,
                   sof,
                   real'(level) / 256.0,
                   frame_words
                   ));
        end

        // 256 W <= G, allowing for frames started at the isolation and the port delay
        bound = gain * (sof - held_since + latency) + 256 * allowance;
        if (256 * words_held - bound > worst_excess) worst_excess = 256 * words_held - bound;
        if (256 * words_held > bound)
          breach($sformatf(
                 "%0d words in %0d link cycles since isolation at link cycle %0d or later, reservation allows %0.1f",
                 words_held,
                 sof - held_since,
                 held_since,
                 real'(gain * (sof - held_since)) / 256.0
                 ));
      end
      takes++;
      words += frame_words_sent;

      advance(end_cycle);
      level -= 256 * longint'(frame_words_sent);
      if (level < BUCKET_FLOOR) level = BUCKET_FLOOR;
      if (end_cycle <= trace_until)
        $display("  %s: frame of %0d words from link cycle %0d to %0d, reference bucket %0.1f words",
                 name, frame_words_sent, sof, end_cycle, level_words());
      if (!predicted && threshold > 0 && level < -256 * longint'(threshold)) begin
        predicted = 1'b1;
        isolations++;
        $display("  reference: %s crosses its threshold at link cycle %0d", name, end_cycle);
      end
    endfunction

    // The ISOLATION register shows the flag. The bucket was below the
    // threshold when it was set, so it can be no higher than this now.
    function void observe(input bit flag, input longint since, input longint seen);
      longint highest;
      longint slack;
      if (flag && !held) begin
        advance(seen);
        held = 1'b1;
        held_since = since;
        seen_cycle = seen;
        takes_held = 0;
        words_held = 0;
        highest = -256 * longint'(threshold) + gain * (seen - since + latency);
        $display("  %s isolated between link cycles %0d and %0d, reference bucket %0.1f words",
                 name, since, seen, level_words());

        // The transmitter charges a frame before its END reaches the port, so
        // it can cross the threshold up to two frames before the reference
        if (!predicted) begin
          slack = level + 256 * longint'(threshold);
          if (threshold > 0 && slack <= 256 * 2 * longint'(frame_words) + gain * latency) begin
            predicted = 1'b1;
            isolations++;
            $display("  reference: %s within %0.1f words of its threshold, taken as crossed",
                     name, real'(slack) / 256.0);
          end else begin
            breach($sformatf(
                   "isolated between link cycles %0d and %0d with a reference bucket %0.1f words above its threshold",
                   since,
                   seen,
                   real'(slack) / 256.0
                   ));
          end
        end
        if (level < highest) level = highest;
      end else if (!flag && held) begin
        held = 1'b0;
      end
    endfunction

    // Software clears the flag; a bucket still below the threshold isolates again
    function void clear(input longint cycle);
      advance(cycle);
      predicted = 1'b0;
      held = 1'b0;
      if (threshold > 0 && level < -256 * longint'(threshold)) begin
        predicted = 1'b1;
        isolations++;
      end
    endfunction

    function real level_words();
      return real'(level) / 256.0;
    endfunction
  endclass

  // Longest gap between delivered beats of one VC, in link cycles
  class gap_c;
    bit measuring;
    longint last;
    longint longest;
    longint longest_at;

    function new();
      measuring = 1'b0;
      last = 0;
      longest = 0;
      longest_at = 0;
    endfunction

    function void start(input longint cycle);
      measuring = 1'b1;
      last = cycle;
      longest = 0;
    endfunction

    function void beat(input longint cycle);
      if (measuring && cycle - last > longest) begin
        longest = cycle - last;
        longest_at = last;
      end
      last = cycle;
    endfunction

    function void stop(input longint cycle);
      beat(cycle);
      measuring = 1'b0;
    endfunction
  endclass

  // Buckets, slot records and delivery gaps of both ends
  class qos_model_c;
    int lanes;
    int vcs;
    int frame_words;
    bucket_c bucket[ENDS][CHANNELS];
    gap_c gap[ENDS][TB_MAX_VCS];
    int new_frames[ENDS];
    int last_id[ENDS];
    bit recording;
    longint sof_cycles[ENDS][CHANNELS][$];

    function new(input int lanes, input int vcs, input int frame_words);
      this.lanes = lanes;
      this.vcs = vcs;
      this.frame_words = frame_words;
      recording = 1'b0;
      for (int e = 0; e < ENDS; e++) begin
        new_frames[e] = 0;
        last_id[e] = -1;
        for (int c = 0; c < CHANNELS; c++)
        bucket[e][c] = new(
            c == BROADCAST ? $sformatf("end %s broadcast", end_name(e)) : $sformatf(
                "end %s vc %0d", end_name(e), c
            ),
            c == BROADCAST ? 3 : frame_words,
            lanes
        );
        for (int v = 0; v < TB_MAX_VCS; v++) gap[e][v] = new();
      end
    endfunction

    // Charge the new frames the link model has closed since the last call
    function void take_frames(input int tx_end, input link_model_c link);
      int first;
      frame_record_t frame;
      int channel;
      first = link.frames[tx_end].size();
      while (first > 0 && link.frames[tx_end][first-1].id > last_id[tx_end]) first--;
      for (int i = first; i < link.frames[tx_end].size(); i++) begin
        frame = link.frames[tx_end][i];
        last_id[tx_end] = frame.id;
        if (frame.replay) continue;
        channel = frame.bcast ? BROADCAST : frame.vc;
        new_frames[tx_end]++;
        bucket[tx_end][channel].take(link_cycles(0, frame.sof_time), link_cycles(0, frame.end_time),
                                     frame.words);
        if (recording) sof_cycles[tx_end][channel].push_back(link_cycles(0, frame.sof_time));
      end
    endfunction

    function int violations();
      int count = 0;
      foreach (bucket[e, c]) count += bucket[e][c].violations;
      return count;
    endfunction

    function string first_violation();
      foreach (bucket[e, c]) if (bucket[e][c].violations > 0) return bucket[e][c].first_violation;
      return "";
    endfunction

    function int isolations(input int tx_end);
      int count = 0;
      for (int c = 0; c < CHANNELS; c++) count += bucket[tx_end][c].isolations;
      return count;
    endfunction

    // ISOLATION register image: VCs in [7:0], broadcast in [8]
    function logic [31:0] isolation_bits(input int tx_end);
      logic [31:0] bits = '0;
      for (int v = 0; v < TB_MAX_VCS; v++) bits[v] = bucket[tx_end][v].predicted;
      bits[8] = bucket[tx_end][BROADCAST].predicted;
      return bits;
    endfunction
  endclass

  // Expected payload shares of backlogged VCs, in words per link cycle.
  // Reservations are served in priority order while capacity lasts, and
  // whatever is left goes to the highest priority.
  function automatic void expected_shares(input real capacity, input int vcs,
                                          input real reserved[TB_MAX_VCS],
                                          input int vc_priority[TB_MAX_VCS],
                                          output real share[TB_MAX_VCS]);
    int order[$];
    real left;
    for (int v = 0; v < TB_MAX_VCS; v++) share[v] = 0.0;
    for (int v = 0; v < vcs; v++) order.push_back(v);
    order.rsort() with (vc_priority[item] * 16 + (TB_MAX_VCS - item));
    left = capacity;
    foreach (order[i]) begin
      share[order[i]] = reserved[order[i]] < left ? reserved[order[i]] : left;
      left -= share[order[i]];
    end
    if (order.size() > 0) share[order[0]] += left;
  endfunction

  // Circular span of cycles modulo a period: the shortest arc that holds them all
  function automatic longint circular_span(input longint cycles[$], input longint period);
    longint phases[$];
    longint widest;
    if (cycles.size() == 0) return 0;
    foreach (cycles[i]) phases.push_back(cycles[i] % period);
    phases.sort();
    widest = phases[0] + period - phases[phases.size()-1];
    for (int i = 1; i < phases.size(); i++)
    if (phases[i] - phases[i-1] > widest) widest = phases[i] - phases[i-1];
    return period - widest;
  endfunction

endpackage
