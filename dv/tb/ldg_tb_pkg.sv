// Top-level testbench classes

package ldg_tb_pkg;

  localparam int ENDS = 2;
  localparam int END_A = 0;
  localparam int END_B = 1;
  localparam int TB_MAX_VCS = 8;
  localparam int TB_MAX_LANES = 8;
  localparam int SEQ_COUNT = 64;
  localparam int CREDIT_MODULO = 4096;
  localparam int CHANNEL_LATENCY = 40;
  localparam realtime LINK_PERIOD = 12.8ns;

  localparam int LENGTH_RANDOM = 0;
  localparam int LENGTH_SWEEP = 1;

  // Failure and progress
  bit failed = 1'b0;
  realtime progress_time = 0;

  function automatic void fail(input string reason);
    if (failed) return;
    failed = 1'b1;
    $display("at %0.1f ns (link cycle %0d)", $realtime / 1ns, link_cycles(0, $realtime));
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void note_progress();
    progress_time = $realtime;
  endfunction

  // Round a time span up to whole link cycles
  function automatic longint link_cycles(input realtime from, input realtime to);
    return longint'($ceil((to - from) / LINK_PERIOD - 0.001));
  endfunction

  // CRC-8 (0x07, initial 0xFF) over bytes 0 to 2
  function automatic logic [7:0] crc8(input logic [31:0] word);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int b = 0; b < 3; b++) begin
      crc ^= word[8*b+:8];
      for (int i = 0; i < 8; i++) crc = crc[7] ? {crc[6:0], 1'b0} ^ 8'h07 : {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  // Lane scrambler x^31 + x^28 + 1 as the sender runs it: seeded after every regular ALIGN word
  // and stepped 32 times for every other word sent, data words masked by the 32 output bits. An
  // ALIGN word of a lane-set switch (byte 2 bit 6) steps the register like any other word.
  typedef logic [30:0] scramble_state_t;

  function automatic scramble_state_t scramble_seed(input int lane);
    return 31'h05A5_A5A5 ^ {3'(lane), 28'h0};
  endfunction

  function automatic bit align_word(input logic [31:0] data, input logic [3:0] k);
    return k[0] && data[7:0] == 8'h3C;
  endfunction

  function automatic logic [31:0] descramble(input logic [31:0] data, input logic [3:0] k,
                                             input scramble_state_t state);
    logic [31:0] plain;
    scramble_state_t value;
    plain = data;
    value = state;
    for (int j = 0; j < 32; j++) begin
      if (k == 4'b0000) plain[j] = data[j] ^ value[30] ^ value[27];
      value = {value[29:0], value[30] ^ value[27]};
    end
    return plain;
  endfunction

  function automatic scramble_state_t scramble_take(input scramble_state_t state, input int lane,
                                                    input logic [31:0] data, input logic [3:0] k);
    scramble_state_t value;
    if (align_word(data, k) && !data[22]) return scramble_seed(lane);
    value = state;
    for (int j = 0; j < 32; j++) value = {value[29:0], value[30] ^ value[27]};
    return value;
  endfunction

  // CRC-16 (0x1021, initial 0xFFFF), one byte
  function automatic logic [15:0] crc16_step(input logic [15:0] crc, input logic [7:0] value);
    logic [15:0] result;
    result = crc ^ {value, 8'h00};
    for (int i = 0; i < 8; i++)
    result = result[15] ? {result[14:0], 1'b0} ^ 16'h1021 : {result[14:0], 1'b0};
    return result;
  endfunction

  // Byte 0 of a packet, which tells packets of 1 to 3 bytes apart as well
  function automatic logic [7:0] packet_identity(input int source_end, input int vc,
                                                 input int number);
    return 8'(number) ^ {1'(source_end), 3'(vc), 4'h0};
  endfunction

  // Payload tags name every word of every packet. The word field is mixed with the packet
  // identity so that byte 0 of a packet names it.
  function automatic logic [31:0] payload_tag(input int source_end, input int vc, input int number,
                                              input int word);
    return {1'(source_end), 3'(vc), 12'(number),
            16'(word) ^ {8'h00, packet_identity(source_end, vc, number)}};
  endfunction

  function automatic int tag_word(input logic [31:0] tag);
    return int'(tag[15:0] ^ {8'h00, packet_identity(int'(tag[31]), int'(tag[30:28]),
                                                    int'(tag[27:16]))});
  endfunction

  function automatic string describe_tag(input logic [31:0] tag);
    return $sformatf("end %s vc %0d packet %0d word %0d", tag[31] ? "B" : "A", tag[30:28],
                     tag[27:16], tag_word(tag));
  endfunction

  // Choose between two strings, without the padding a conditional of literals gets
  function automatic string pick(input bit condition, input string if_true, input string if_false);
    return condition ? if_true : if_false;
  endfunction

  function automatic string end_name(input int index);
    return index == END_A ? "A" : "B";
  endfunction

  // Seeded xorshift generator, one per stimulus stream
  class rng_c;
    logic [63:0] state;

    function new(input int unsigned seed, input int unsigned stream);
      state = {32'(seed), 32'(stream) * 32'h9E37_79B9} ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int below(input int limit);
      return int'((64'(next()) * 64'(limit)) >> 32);
    endfunction

    function int range(input int low, input int high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(input int chance);
      return below(100) < chance;
    endfunction
  endclass

  // One AXI packet with its expected bytes
  class packet_c;
    int source_end;
    int vc;
    int number;
    int length;
    bit error_end;
    logic [7:0] data[];

    // Set by a test to send zero in every payload word but the first, which names the packet
    static bit constant_payload = 1'b0;

    function new(input int source_end, input int vc, input int number, input int length,
                 input bit error_end);
      logic [31:0] tag;
      this.source_end = source_end;
      this.vc = vc;
      this.number = number;
      this.length = length;
      this.error_end = error_end;
      data = new[length];
      for (int i = 0; i < length; i++) begin
        tag = payload_tag(source_end, vc, number, i / 4);
        if (constant_payload && i >= 4) tag = '0;
        data[i] = tag[8*(i%4)+:8];
      end
    endfunction

    function string name();
      return $sformatf(
          "packet %0d of end %s vc %0d (%0d bytes%s)",
          number,
          end_name(
              source_end
          ),
          vc,
          length,
          pick(
              error_end, ", tuser", ""
          )
      );
    endfunction
  endclass

  // Stimulus knobs, set by each test
  class config_c;
    int unsigned seed = 1;
    int packets[ENDS][TB_MAX_VCS];
    int length_mode = LENGTH_RANDOM;
    int length_min = 1;
    int length_max = 1100;
    int gap_percent = 10;
    int ready_percent = 100;
    int tuser_percent = 0;
    bit random_keep = 1'b0;
    bit pause[ENDS];
    int bc_messages[ENDS];
    int bc_gap_percent = 50;
    int bc_ready_percent = 100;

    function new();
      foreach (packets[e, v]) packets[e][v] = 0;
      foreach (bc_messages[e]) begin
        bc_messages[e] = 0;
        pause[e] = 1'b0;
      end
    endfunction
  endclass

  // Delivery under losses: a packet marked lossable may end early with an error end or go
  // missing, and a word marked corrupt may arrive damaged in a packet that ends with an error end
  class loss_model_c;
    int lanes;
    bit lossable[ENDS][TB_MAX_VCS][int];
    bit corrupt[logic [31:0]];
    int missing[ENDS][TB_MAX_VCS];
    int error_ended[ENDS][TB_MAX_VCS];
    int intact_marked[ENDS][TB_MAX_VCS];
    int outcome_kind[ENDS][TB_MAX_VCS][int];
    int outcome_bytes[ENDS][TB_MAX_VCS][int];
    bit missing_set[ENDS][TB_MAX_VCS][int];
    string lost_names[$];
    string error_names[$];

    function new(input int lanes);
      this.lanes = lanes;
      foreach (missing[e, v]) begin
        missing[e][v] = 0;
        error_ended[e][v] = 0;
        intact_marked[e][v] = 0;
      end
    endfunction

    function void mark(input int source_end, input int vc, input int number);
      lossable[source_end][vc][number] = 1'b1;
    endfunction

    function bit marked(input packet_c packet);
      return lossable[packet.source_end][packet.vc].exists(packet.number);
    endfunction

    function bit has_corrupt(input packet_c packet);
      for (int w = 0; w < (packet.length + 3) / 4; w++)
      if (corrupt.exists(payload_tag(packet.source_end, packet.vc, packet.number, w))) return 1'b1;
      return 1'b0;
    endfunction

    // First byte that differs, outside words that may be corrupt, or -1
    function int first_difference(input packet_c packet, input logic [7:0] bytes[$]);
      for (int i = 0; i < bytes.size() && i < packet.length; i++) begin
        if (corrupt.exists(payload_tag(packet.source_end, packet.vc, packet.number, i / 4)))
          continue;
        if (bytes[i] !== packet.data[i]) return i;
      end
      return -1;
    endfunction

    // Byte 0 to 3 of a delivery name its packet, unless the packet's word 0 may be damaged
    function bit named_by(input packet_c packet, input logic [7:0] bytes[$]);
      if (bytes.size() == 0) return 1'b0;
      for (int i = 0; i < 4 && i < bytes.size(); i++)
      if (i >= packet.length || bytes[i] !== packet.data[i]) return 1'b0;
      return 1'b1;
    endfunction

    function bit word0_corrupt(input packet_c packet);
      return corrupt.exists(payload_tag(packet.source_end, packet.vc, packet.number, 0));
    endfunction

    // Which queued packet a delivery belongs to. Only packets that may be lost can be passed
    // over, so the search stops at the first one that can't. Among packets named by the
    // delivery the one whose length fits is taken, so a 1-byte packet is told apart from
    // longer ones with the same byte 0. An empty error end takes the head.
    function int match(ref packet_c queue[$], input logic [7:0] bytes[$], input bit ended_early);
      int named;
      int damaged;
      named   = -1;
      damaged = -1;
      if (bytes.size() == 0) return 0;
      foreach (queue[i]) begin
        if (named_by(queue[i], bytes)) begin
          if (ended_early ? bytes.size() <= queue[i].length : bytes.size() == queue[i].length)
            return i;
          if (named < 0) named = i;
        end
        if (damaged < 0 && word0_corrupt(queue[i])) damaged = i;
        if (!marked(queue[i]) && !has_corrupt(queue[i])) break;
      end
      if (named >= 0) return named;
      if (damaged >= 0) return damaged;
      return 0;
    endfunction

    // Take one delivered packet, return 1 when it was intact
    function bit receive(ref packet_c queue[$], input int sink_end, input int vc,
                         input logic [7:0] bytes[$], input bit tuser, input bit error_beat);
      packet_c packet;
      int source_end;
      int target;
      int difference;
      source_end = 1 - sink_end;
      if (queue.size() == 0) begin
        fail($sformatf("end %s vc %0d delivered an unexpected packet of %0d bytes",
                       end_name(sink_end), vc, bytes.size()));
        return 1'b0;
      end
      target = match(queue, bytes, tuser || error_beat);

      // Packets passed over went missing, which only a lossable packet may
      for (int i = 0; i < target; i++) begin
        packet = queue.pop_front();
        if (!marked(packet) && !has_corrupt(packet)) begin
          fail($sformatf("end %s vc %0d: %s is missing, the next delivered is packet %0d",
                         end_name(sink_end), vc, packet.name(), queue[0].number));
          return 1'b0;
        end
        missing[source_end][vc]++;
        missing_set[source_end][vc][packet.number] = 1'b1;
        lost_names.push_back(packet.name());
      end
      packet = queue.pop_front();
      difference = first_difference(packet, bytes);
      outcome_kind[source_end][vc][packet.number] = error_beat ? 2 : int'(tuser != packet.error_end);
      outcome_bytes[source_end][vc][packet.number] = bytes.size();

      // Intact, or a prefix ended in error where a loss was allowed
      if (difference < 0 && bytes.size() == packet.length && !error_beat &&
          tuser == packet.error_end) begin
        if (marked(packet) || has_corrupt(packet)) intact_marked[source_end][vc]++;
        return 1'b1;
      end
      if ((tuser || error_beat) && (marked(packet) || has_corrupt(packet)) && difference < 0 &&
          bytes.size() <= packet.length) begin
        error_ended[source_end][vc]++;
        error_names.push_back(packet.name());
        return 1'b0;
      end
      fail($sformatf(
           "end %s vc %0d: expected %s, got %0d bytes%s%s (%s), first difference at byte %0d%s; queue after it: %s",
           end_name(sink_end), vc, packet.name(), bytes.size(), pick(tuser, ", tuser", ""),
           pick(error_beat, ", error end beat", ""), describe_start(bytes), difference,
           pick(marked(packet) || has_corrupt(packet), "", " (no loss allowed for it)"),
           describe_queue(queue)));
      return 1'b0;
    endfunction

    // Name a delivery by its first word, for failure messages
    function string describe_start(input logic [7:0] bytes[$]);
      if (bytes.size() >= 4) return describe_tag({bytes[3], bytes[2], bytes[1], bytes[0]});
      if (bytes.size() > 0) return $sformatf("byte 0 %02x", bytes[0]);
      return "no data";
    endfunction

    function string describe_queue(ref packet_c queue[$]);
      string text;
      text = "";
      foreach (queue[i]) begin
        if (i == 6) break;
        text = {text, $sformatf("%0d (%0d bytes%s) ", queue[i].number, queue[i].length,
                                pick(marked(queue[i]), ", may be lost", ""))};
      end
      return text;
    endfunction

    function int total_missing(input int source_end);
      int count = 0;
      for (int v = 0; v < TB_MAX_VCS; v++) count += missing[source_end][v];
      return count;
    endfunction

    function int total_error_ended(input int source_end);
      int count = 0;
      for (int v = 0; v < TB_MAX_VCS; v++) count += error_ended[source_end][v];
      return count;
    endfunction
  endclass

  // Reference model of delivery: every accepted packet once, in order, per VC
  class scoreboard_c;
    packet_c expected[ENDS][TB_MAX_VCS][$];
    int accepted[ENDS][TB_MAX_VCS];
    int delivered[ENDS][TB_MAX_VCS];
    longint unsigned bytes_delivered[ENDS];
    realtime first_beat_time[ENDS][TB_MAX_VCS][int];
    logic [71:0] bc_expected[ENDS][$];
    int bc_sent[ENDS];
    int bc_delivered[ENDS];
    int bc_skipped[ENDS];
    loss_model_c loss;

    function new();
      foreach (accepted[e, v]) begin
        accepted[e][v]  = 0;
        delivered[e][v] = 0;
      end
      foreach (bytes_delivered[e]) begin
        bytes_delivered[e] = 0;
        bc_sent[e] = 0;
        bc_delivered[e] = 0;
        bc_skipped[e] = 0;
      end
    endfunction

    function void push(input packet_c packet);
      expected[packet.source_end][packet.vc].push_back(packet);
      accepted[packet.source_end][packet.vc]++;
    endfunction

    function int outstanding();
      int count = 0;
      foreach (expected[e, v]) count += expected[e][v].size();
      return count;
    endfunction

    function int accepted_total(input int source_end);
      int count = 0;
      for (int v = 0; v < TB_MAX_VCS; v++) count += accepted[source_end][v];
      return count;
    endfunction

    function int delivered_total(input int source_end);
      int count = 0;
      for (int v = 0; v < TB_MAX_VCS; v++) count += delivered[source_end][v];
      return count;
    endfunction

    // Time the first beat of every delivered packet by its tag
    function void first_beat(input int sink_end, input int vc, input logic [31:0] word);
      int number;
      number = int'(word[27:16]);
      first_beat_time[1-sink_end][vc][number] = $realtime;
    endfunction

    // Compare one delivered packet with the head of its queue
    function void receive(input int sink_end, input int vc, input logic [7:0] bytes[$],
                          input bit tuser, input bit error_beat);
      packet_c packet;
      int source_end;
      int first_diff;
      logic [31:0] seen_word;
      source_end = 1 - sink_end;
      if (loss != null) begin
        if (loss.receive(expected[source_end][vc], sink_end, vc, bytes, tuser, error_beat)) begin
          delivered[source_end][vc]++;
          bytes_delivered[source_end] += longint'(bytes.size());
        end
        return;
      end
      if (expected[source_end][vc].size() == 0) begin
        fail($sformatf(
             "end %s vc %0d delivered an unexpected packet of %0d bytes%s (first word %s)",
             end_name(
                 sink_end
             ),
             vc,
             bytes.size(),
             pick(
                 tuser, " with tuser", ""
             ),
             bytes.size() >= 4 ? describe_tag(
                 {bytes[3], bytes[2], bytes[1], bytes[0]}
             ) : "short"
             ));
        return;
      end
      packet = expected[source_end][vc].pop_front();
      if (error_beat && !packet.error_end) begin
        fail($sformatf(
             "end %s vc %0d: %s ended with an error end after %0d bytes",
             end_name(
                 sink_end
             ),
             vc,
             packet.name(),
             bytes.size()
             ));
        return;
      end
      first_diff = -1;
      for (int i = 0; i < bytes.size() && i < packet.length; i++) begin
        if (bytes[i] !== packet.data[i]) begin
          first_diff = i;
          break;
        end
      end
      if (first_diff >= 0 || bytes.size() != packet.length) begin
        if (first_diff < 0)
          first_diff = (bytes.size() < packet.length) ? bytes.size() : packet.length;
        seen_word = '0;
        for (int i = 0; i < 4; i++)
        if (4 * (first_diff / 4) + i < bytes.size()) seen_word[8*i+:8] = bytes[4*(first_diff/4)+i];
        fail($sformatf(
             "end %s vc %0d: expected %s, got %0d bytes, first difference at byte %0d (seen word %08x = %s)",
             end_name(
                 sink_end
             ),
             vc,
             packet.name(),
             bytes.size(),
             first_diff,
             seen_word,
             describe_tag(
                 seen_word
             )
             ));
        return;
      end
      if (tuser != packet.error_end) begin
        fail($sformatf(
             "end %s vc %0d: %s delivered with tuser %0d",
             end_name(
                 sink_end
             ),
             vc,
             packet.name(),
             tuser
             ));
        return;
      end
      delivered[source_end][vc]++;
      bytes_delivered[source_end] += longint'(bytes.size());
    endfunction

    function void bc_push(input int source_end, input logic [71:0] message);
      bc_expected[source_end].push_back(message);
      bc_sent[source_end]++;
    endfunction

    // Broadcast: in order, each at most once, a gap is a drop
    function void bc_receive(input int sink_end, input logic [71:0] message);
      int source_end;
      int position;
      source_end = 1 - sink_end;
      position   = -1;
      foreach (bc_expected[source_end][i]) begin
        if (bc_expected[source_end][i] == message) begin
          position = i;
          break;
        end
      end
      if (position < 0) begin
        fail($sformatf(
             "end %s received broadcast %018x that was not sent or not in order",
             end_name(
                 sink_end
             ),
             message
             ));
        return;
      end
      bc_skipped[source_end] += position;
      repeat (position + 1) void'(bc_expected[source_end].pop_front());
      bc_delivered[source_end]++;
    endfunction
  endclass

  // A frame seen on a transmitting PHY port
  typedef struct {
    int id;
    realtime sof_time;
    realtime end_time;
    int seq;
    int vc;
    bit bcast;
    bit first;
    bit replay;
    int words;
    int end_kind;
    logic [31:0] first_word;
    bit broken;
    int limit_words;
  } frame_record_t;

  // A frame word seen on one lane, for locating a damaged word
  typedef struct {
    realtime time_seen;
    int lane;
    int frame_index;
    int position;
  } word_record_t;

  // An ACK or NACK word of one lane row, with the lanes that carry it
  typedef struct {
    realtime sent;
    bit nack;
    int number;
    int recovery;
    logic [TB_MAX_LANES-1:0] lanes;
  } window_word_t;

  // What a transmitter keeps of the far receiver: A and the last recovery number received
  typedef struct {
    int ack;
    int recovery;
  } far_window_t;

  // Whether a number lies in the window from A to N, both included
  function automatic bit in_window(input int oldest, input int next_new, input int number);
    return (number - oldest + SEQ_COUNT) % SEQ_COUNT <= (next_new - oldest + SEQ_COUNT) % SEQ_COUNT;
  endfunction

  // Apply the ACK and the NACK of one lane row to a transmitter's window, the ACK first. A NACK
  // is acted on only with a new recovery number and a number in the window that the ACK left,
  // and its recovery number is kept either way.
  function automatic far_window_t window_row(input far_window_t window, input bit has_ack,
                                             input int ack, input bit has_nack, input int nack,
                                             input int recovery, input int next_new);
    if (has_ack && in_window(window.ack, next_new, ack)) window.ack = ack;
    if (has_nack) begin
      if (recovery != window.recovery && in_window(window.ack, next_new, nack)) window.ack = nack;
      window.recovery = recovery;
    end
    return window;
  endfunction

  // Highest lane of a set, which carries the highest slot of its row
  function automatic int top_lane(input logic [TB_MAX_LANES-1:0] set);
    for (int l = TB_MAX_LANES - 1; l >= 0; l--) if (set[l]) return l;
    return -1;
  endfunction

  // Link-word model of both transmitters: frames, credit, ACK and NACK
  class link_model_c;
    int lanes;
    int frame_words;
    int frame_rows;
    int region_rows;
    int vcs;

    // Frame parser per transmitting end
    bit in_frame[ENDS];
    frame_record_t current[ENDS];
    logic [15:0] crc[ENDS];
    int next_new_seq[ENDS];
    int frame_count[ENDS];
    int abandoned[ENDS];
    bit seq_charged[ENDS][SEQ_COUNT];
    frame_record_t frames[ENDS][$];
    word_record_t words[ENDS][$];

    // Credit as rows, modulo 4096
    int charged[ENDS][TB_MAX_VCS];
    int known_limit[ENDS][TB_MAX_VCS];
    int latest_limit[ENDS][TB_MAX_VCS];
    bit limit_seen[ENDS][TB_MAX_VCS];
    realtime fct_time[ENDS][$];
    int fct_vc[ENDS][$];
    int fct_limit[ENDS][$];

    // Acknowledgement state: ACK and NACK words by sender, taken after the channel latency
    // unless damaged, and the A and last recovery number that each transmitter holds
    int last_ack[ENDS];
    bit ack_seen[ENDS];
    int known_ack[ENDS];
    int known_recovery[ENDS];
    window_word_t window_words[ENDS][$];
    int max_outstanding[ENDS];
    int acks_killed[ENDS];
    int resets[ENDS];

    logic [7:0] quiet_now[ENDS];
    logic [7:0] tx_map[ENDS];
    bit after_quiet[ENDS];

    // Frame limit of the transmit map, and the one before the last map change, which new EOF
    // frames may still carry until one ends at the new limit
    int frame_limit[ENDS];
    int previous_limit[ENDS];
    bit previous_open[ENDS];

    // Per-cycle duplicates of row-wide words
    logic [31:0] cycle_words[ENDS][$];

    // Counts
    int new_frames[ENDS];
    int replayed_frames[ENDS];
    int bc_frames[ENDS];
    int acks[ENDS];
    int nacks[ENDS];
    int fcts[ENDS];
    int lsets[ENDS];
    realtime last_nack_time[ENDS];
    int lowest_credit[ENDS][TB_MAX_VCS];

    function new(input int lanes, input int vcs, input int frame_words, input int region_rows);
      this.lanes = lanes;
      this.vcs = vcs;
      this.frame_words = frame_words;
      this.frame_rows = frame_words / lanes;
      this.region_rows = region_rows;
      reset(END_A);
      reset(END_B);
    endfunction

    // Forget everything a link reset of either end clears
    function void reset(input int tx_end);
      in_frame[tx_end] = 1'b0;
      quiet_now[tx_end] = '0;
      tx_map[tx_end] = 8'((1 << lanes) - 1);
      after_quiet[tx_end] = 1'b0;
      frame_limit[tx_end] = frame_words;
      previous_limit[tx_end] = frame_words;
      previous_open[tx_end] = 1'b0;
      next_new_seq[tx_end] = 0;
      for (int s = 0; s < SEQ_COUNT; s++) seq_charged[tx_end][s] = 1'b1;
      for (int v = 0; v < TB_MAX_VCS; v++) begin
        charged[tx_end][v] = 0;
        known_limit[tx_end][v] = 0;
        latest_limit[1-tx_end][v] = 0;
        limit_seen[tx_end][v] = 1'b0;
        lowest_credit[tx_end][v] = CREDIT_MODULO;
      end
      fct_time[1-tx_end].delete();
      fct_vc[1-tx_end].delete();
      fct_limit[1-tx_end].delete();
      last_ack[1-tx_end] = 0;
      ack_seen[1-tx_end] = 1'b0;
      known_ack[tx_end] = 0;
      known_recovery[tx_end] = 0;
      window_words[1-tx_end].delete();
      resets[tx_end]++;
      acks_killed[1-tx_end] = 0;
      max_outstanding[tx_end] = 0;
      new_frames[tx_end] = 0;
      replayed_frames[tx_end] = 0;
      abandoned[tx_end] = 0;
      frame_count[tx_end] = 0;
      frames[tx_end].delete();
      words[tx_end].delete();
      bc_frames[tx_end] = 0;
      acks[tx_end] = 0;
      nacks[tx_end] = 0;
      fcts[tx_end] = 0;
      lsets[tx_end] = 0;
    endfunction

    function int rows_of(input int word_count);
      return (word_count + lanes - 1) / lanes;
    endfunction

    // Apply the FCTs of the far end that can have arrived by now
    function void deliver_fcts(input int tx_end, input realtime now);
      int source;
      source = 1 - tx_end;
      while (fct_time[source].size() > 0 &&
             fct_time[source][0] + CHANNEL_LATENCY * LINK_PERIOD <= now) begin
        known_limit[tx_end][fct_vc[source][0]] = fct_limit[source][0];
        limit_seen[tx_end][fct_vc[source][0]]  = 1'b1;
        void'(fct_time[source].pop_front());
        void'(fct_vc[source].pop_front());
        void'(fct_limit[source].pop_front());
      end
    endfunction

    // Apply the rows of ACK and NACK words of the far end that can have arrived by now. Of
    // each kind the word in the highest slot of a row is used. N is taken from the frames seen
    // sent, which a number of a word sent by the far receiver never passes.
    function void deliver_acks(input int tx_end, input realtime now);
      int source;
      realtime row;
      window_word_t word;
      far_window_t window;
      bit has_ack;
      bit has_nack;
      int ack;
      int nack;
      int recovery;
      int ack_lane;
      int nack_lane;
      source = 1 - tx_end;
      while (window_words[source].size() > 0 &&
             window_words[source][0].sent + CHANNEL_LATENCY * LINK_PERIOD <= now) begin
        row = window_words[source][0].sent;
        has_ack = 1'b0;
        has_nack = 1'b0;
        ack = 0;
        nack = 0;
        recovery = 0;
        ack_lane = -1;
        nack_lane = -1;
        while (window_words[source].size() > 0 && window_words[source][0].sent == row) begin
          word = window_words[source].pop_front();
          if (word.lanes == '0) continue;
          if (word.nack && top_lane(word.lanes) > nack_lane) begin
            has_nack = 1'b1;
            nack = word.number;
            recovery = word.recovery;
            nack_lane = top_lane(word.lanes);
          end
          if (!word.nack && top_lane(word.lanes) > ack_lane) begin
            has_ack = 1'b1;
            ack = word.number;
            ack_lane = top_lane(word.lanes);
          end
        end
        window = '{known_ack[tx_end], known_recovery[tx_end]};
        window = window_row(window, has_ack, ack, has_nack, nack, recovery, next_new_seq[tx_end]);
        known_ack[tx_end] = window.ack;
        known_recovery[tx_end] = window.recovery;
      end
    endfunction

    // Record an ACK or NACK word sent on one lane. The copies of a NACK row share one record.
    function void add_window_word(input int sender, input int lane, input logic [31:0] data,
                                  input realtime sent);
      window_word_t word;
      int last;
      word = '{sent, data[7:0] == 8'h5C, int'(data[13:8]), 0, '0};
      if (word.nack) word.recovery = int'(data[19:16]);
      last = window_words[sender].size() - 1;
      if (word.nack && last >= 0 && window_words[sender][last].sent == sent &&
          window_words[sender][last].nack && window_words[sender][last].number == word.number &&
          window_words[sender][last].recovery == word.recovery) begin
        window_words[sender][last].lanes[lane] = 1'b1;
        return;
      end
      word.lanes[lane] = 1'b1;
      window_words[sender].push_back(word);
    endfunction

    // Forget an ACK that the channel damaged on its way, on one lane or on any
    function void kill_ack(input int sender, input realtime sent, input int lane = -1);
      foreach (window_words[sender][i]) begin
        if (window_words[sender][i].sent == sent && !window_words[sender][i].nack &&
            (lane < 0 || window_words[sender][i].lanes[lane])) begin
          window_words[sender][i].lanes = '0;
          acks_killed[sender]++;
          return;
        end
      end
    endfunction

    // Take the word that the channel put in place of the one sent on a lane, such as an ACK
    // with another number and a good CRC-8
    function void replace_word(input int sender, input int lane, input realtime sent,
                               input logic [31:0] data, input logic [3:0] k);
      window_word_t word;
      int position;
      position = window_words[sender].size();
      for (int i = window_words[sender].size() - 1; i >= 0; i--) begin
        if (window_words[sender][i].sent < sent) break;
        if (window_words[sender][i].sent == sent) window_words[sender][i].lanes[lane] = 1'b0;
        else position = i;
      end
      if (k != 4'b0001 || !(data[7:0] inside {8'h1C, 8'h5C}) || crc8(data) != data[31:24]) return;
      word = '{sent, data[7:0] == 8'h5C, int'(data[13:8]), 0, '0};
      if (word.nack) word.recovery = int'(data[19:16]);
      word.lanes[lane] = 1'b1;
      window_words[sender].insert(position, word);
    endfunction

    // A lane of the transmit map that is quiet inside a frame loses words, which a replay repairs
    function void begin_cycle(input int tx_end, input realtime now, input logic [7:0] quiet);
      cycle_words[tx_end].delete();
      deliver_fcts(tx_end, now);
      if (tracing(now) && quiet != quiet_now[tx_end])
        $display(
            "    link cycle %0d: %s quiet lanes %02x", link_cycles(0, now), end_name(tx_end), quiet
        );
      if (in_frame[tx_end] && (quiet & tx_map[tx_end]) != '0) current[tx_end].broken = 1'b1;
      if ((quiet & tx_map[tx_end]) != '0) after_quiet[tx_end] = 1'b1;
      quiet_now[tx_end] = quiet;
    endfunction

    // Print words sent within a range of link cycles, for diagnosis
    longint trace_from = -1;
    longint trace_to   = -1;

    function bit tracing(input realtime now);
      longint cycle;
      cycle = link_cycles(0, now);
      return cycle >= trace_from && cycle <= trace_to;
    endfunction

    // The map in a good ALIGN word names the lanes that carry the rows after it
    function void tx_align(input int tx_end, input logic [31:0] data);
      if (crc8(data) == data[31:24]) begin
        tx_map[tx_end] = data[15:8];
        update_limit(tx_end);
      end
    endfunction

    // The frame limit is 32 words per lane of the map, at most FRAME_WORDS, in whole rows
    function void update_limit(input int tx_end);
      int limit;
      limit = 32 * $countones(tx_map[tx_end]);
      if (limit > frame_words || limit == 0) limit = frame_words;
      limit -= limit % lanes;
      if (limit != frame_limit[tx_end]) begin
        previous_limit[tx_end] = frame_limit[tx_end];
        previous_open[tx_end] = 1'b1;
        frame_limit[tx_end] = limit;
      end
    endfunction

    // Rows a new frame needs, taking the smaller limit while a map change settles
    function int limit_rows(input int tx_end);
      int limit;
      limit = frame_limit[tx_end] < previous_limit[tx_end] ? frame_limit[tx_end] :
          previous_limit[tx_end];
      return limit / lanes;
    endfunction

    // Take one word sent on one lane, lanes in ascending order
    function void tx_word(input int tx_end, input int lane, input logic [31:0] data,
                          input logic [3:0] k, input realtime now);
      logic [7:0] code;
      string name;
      name = end_name(tx_end);
      if (tracing(now))
        $display(
            "    link cycle %0d: %s lane %0d sends %08x k %04b%s, rows sent vc0 %0d, limit vc0 %0d",
            link_cycles(
                0, now
            ),
            name,
            lane,
            data,
            k,
            pick(
                in_frame[tx_end], " in frame", ""
            ),
            charged[tx_end][0],
            known_limit[tx_end][0]
        );
      if (k == 4'b0000) begin
        tx_data(tx_end, lane, data, now);
        return;
      end
      if (k != 4'b0001) begin
        fail($sformatf("end %s lane %0d sent word %08x with K flags %04b", name, lane, data, k));
        return;
      end
      code = data[7:0];

      // Row-wide words appear once per lane
      if (code inside {8'h5C, 8'h9C, 8'hDC, 8'hF7, 8'hFE}) begin
        foreach (cycle_words[tx_end][i]) begin
          if (cycle_words[tx_end][i] == data) begin
            if (code == 8'h5C) add_window_word(tx_end, lane, data, now);
            return;
          end
        end
        cycle_words[tx_end].push_back(data);
      end
      if (!(code inside {8'hBC, 8'h3C, 8'hFD}) && crc8(data) != data[31:24]) begin
        fail($sformatf("end %s lane %0d sent control word %08x with a bad CRC-8", name, lane, data
             ));
        return;
      end

      case (code)
        8'hFB:   tx_sof(tx_end, lane, data, now);
        8'hFD:   tx_end_word(tx_end, lane, data, now);
        8'h1C: begin
          acks[tx_end]++;
          last_ack[tx_end] = int'(data[13:8]);
          ack_seen[tx_end] = 1'b1;
          add_window_word(tx_end, lane, data, now);
        end
        8'h5C: begin
          nacks[tx_end]++;
          last_nack_time[tx_end] = now;
          add_window_word(tx_end, lane, data, now);
        end
        8'h7C: begin
          fcts[tx_end]++;
          take_fct(tx_end, int'(data[14:12]), int'({data[11:8], data[23:16]}), now);
        end
        8'h9C:   lsets[tx_end]++;
        default: ;
      endcase
    endfunction

    function void tx_data(input int tx_end, input int lane, input logic [31:0] data,
                          input realtime now);
      if (!in_frame[tx_end]) begin
        if (!after_quiet[tx_end])
          fail($sformatf(
               "end %s lane %0d sent data word %08x outside a frame", end_name(tx_end), lane, data
               ));
        return;
      end
      if (current[tx_end].words == 0) current[tx_end].first_word = data;
      words[tx_end].push_back('{now, lane, current[tx_end].id, current[tx_end].words + 1});
      current[tx_end].words++;
      for (int b = 0; b < 4; b++) crc[tx_end] = crc16_step(crc[tx_end], data[8*b+:8]);
    endfunction

    function void tx_sof(input int tx_end, input int lane, input logic [31:0] data,
                         input realtime now);
      frame_record_t frame;
      int distance;

      // A NACK abandons the frame in progress without an end word
      if (in_frame[tx_end]) begin
        current[tx_end].end_kind = -1;
        current[tx_end].end_time = now;
        abandoned[tx_end]++;
        store_frame(tx_end);
      end

      frame = '{default: 0};
      frame.id = frame_count[tx_end];
      frame.sof_time = now;
      frame.seq = int'(data[21:16]);
      frame.vc = int'(data[10:8]);
      frame.bcast = data[15];
      frame.first = data[14];
      frame.limit_words = frame_limit[tx_end];
      frame_count[tx_end]++;
      in_frame[tx_end] = 1'b1;
      after_quiet[tx_end] = (quiet_now[tx_end] & tx_map[tx_end]) != '0;

      // A lane of the map that goes quiet in the SOF's own row loses a word of the frame too
      frame.broken = after_quiet[tx_end];
      words[tx_end].push_back('{now, lane, frame.id, 0});
      crc[tx_end] = 16'hFFFF;
      for (int b = 0; b < 4; b++) crc[tx_end] = crc16_step(crc[tx_end], data[8*b+:8]);

      if (frame.seq != next_new_seq[tx_end]) begin
        frame.replay = 1'b1;
        replayed_frames[tx_end]++;
        current[tx_end] = frame;
        return;
      end
      next_new_seq[tx_end] = (next_new_seq[tx_end] + 1) % SEQ_COUNT;
      seq_charged[tx_end][frame.seq] = frame.bcast;
      new_frames[tx_end]++;
      current[tx_end] = frame;

      // At most 16 frames unacknowledged, counting ACK and NACK rows that can have arrived
      deliver_acks(tx_end, now);
      distance = (frame.seq - known_ack[tx_end] + SEQ_COUNT) % SEQ_COUNT + 1;
      if (distance > max_outstanding[tx_end]) max_outstanding[tx_end] = distance;
      if (distance > 16)
        fail($sformatf(
             "end %s sent frame %0d with %0d frames unacknowledged (A %0d)",
             end_name(
                 tx_end
             ),
             frame.seq,
             distance,
             known_ack[tx_end]
             ));
      if (!frame.bcast) check_credit(tx_end, frame, now);
    endfunction

    // A new data frame needs a full frame of credit and the row for an error end
    function void check_credit(input int tx_end, input frame_record_t frame, input realtime now);
      int credit;
      int vc;
      vc = frame.vc;
      deliver_fcts(tx_end, now);
      credit = (known_limit[tx_end][vc] - charged[tx_end][vc] + CREDIT_MODULO) % CREDIT_MODULO;
      if (credit < lowest_credit[tx_end][vc]) lowest_credit[tx_end][vc] = credit;
      if (!limit_seen[tx_end][vc] || credit < limit_rows(tx_end) + 1 || credit >= CREDIT_MODULO / 2)
        fail($sformatf(
             "end %s started frame %0d of vc %0d with %0d rows of credit (limit %0d, rows sent %0d)",
             end_name(
                 tx_end
             ),
             frame.seq,
             vc,
             credit,
             known_limit[tx_end][vc],
             charged[tx_end][vc]
             ));
    endfunction

    function void tx_end_word(input int tx_end, input int lane, input logic [31:0] data,
                              input realtime now);
      frame_record_t frame;
      logic [15:0] expected;
      bit whole;
      if (!in_frame[tx_end]) begin
        if (!after_quiet[tx_end])
          fail($sformatf("end %s sent END %08x outside a frame", end_name(tx_end), data));
        return;
      end
      expected = crc16_step(crc[tx_end], data[7:0]);
      expected = crc16_step(expected, data[15:8]);
      in_frame[tx_end] = 1'b0;
      current[tx_end].end_time = now;
      current[tx_end].end_kind = int'(data[15:14]);
      frame = current[tx_end];
      words[tx_end].push_back('{now, lane, frame.id, frame.words + 1});
      if (!frame.broken) begin
        if (expected != {data[23:16], data[31:24]})
          fail($sformatf(
               "end %s sent END %08x with CRC-16 %04x, expected %04x, %s frame %0d of vc %0d, %0d words, SOF at link cycle %0d, first word %08x (%s)",
               end_name(
                   tx_end
               ),
               data,
               {
                 data[23:16], data[31:24]
               },
               expected,
               pick(
                   frame.replay, "replayed", "new"
               ),
               frame.seq,
               frame.vc,
               frame.words,
               link_cycles(
                   0, frame.sof_time
               ),
               frame.first_word,
               describe_tag(
                   frame.first_word
               )
               ));
        check_frame(tx_end, data);
      end
      // Charge each sequence number once, by a copy whose CRC-16 matches the words seen. A frame
      // cut by a quiet lane can end with the END of a later frame, so it waits for its replay.
      // A first frame pays one row more, for the error end row its packet may need.
      whole = expected == {data[23:16], data[31:24]};
      if (!frame.bcast && !seq_charged[tx_end][frame.seq] && (!frame.broken || whole)) begin
        seq_charged[tx_end][frame.seq] = 1'b1;
        charged[tx_end][frame.vc] = (charged[tx_end][frame.vc] + rows_of(frame.words) +
            int'(frame.first)) % CREDIT_MODULO;
      end
      if (frame.bcast) bc_frames[tx_end]++;
      store_frame(tx_end);
    endfunction

    // Check the end word against the frame it closes
    function void check_frame(input int tx_end, input logic [31:0] data);
      int kind;
      kind = int'(data[15:14]);
      if (kind == 0)
        fail($sformatf(
             "end %s frame %0d ended with END kind 00", end_name(tx_end), current[tx_end].seq));
      else if (current[tx_end].words < 1 || current[tx_end].words > frame_words)
        fail($sformatf(
             "end %s frame %0d carried %0d payload words",
             end_name(
                 tx_end
             ),
             current[tx_end].seq,
             current[tx_end].words
             ));
      else if (kind == 1 && current[tx_end].words != current[tx_end].limit_words &&
               current[tx_end].words != frame_limit[tx_end] &&
               !((current[tx_end].replay || previous_open[tx_end]) &&
                 current[tx_end].words == previous_limit[tx_end]))
        fail($sformatf(
             "end %s frame %0d ended with EOF after %0d words, frame limit %0d",
             end_name(
                 tx_end
             ),
             current[tx_end].seq,
             current[tx_end].words,
             current[tx_end].limit_words
             ));
      else if (current[tx_end].bcast &&
               (current[tx_end].words != 3 || kind != 2 || current[tx_end].vc != 0 ||
                !current[tx_end].first))
        fail($sformatf(
             "end %s broadcast frame %0d malformed: %0d words, kind %0d, vc %0d",
             end_name(
                 tx_end
             ),
             current[tx_end].seq,
             current[tx_end].words,
             kind,
             current[tx_end].vc
             ));

      // Frames leave in the order they were taken, so one at the new limit ends the old one
      if (kind == 1 && !current[tx_end].replay && frame_limit[tx_end] != previous_limit[tx_end] &&
          current[tx_end].words == frame_limit[tx_end])
        previous_open[tx_end] = 1'b0;
    endfunction

    // Keep a bounded history of frames and frame words
    function void store_frame(input int tx_end);
      frames[tx_end].push_back(current[tx_end]);
      while (frames[tx_end].size() > 8192) void'(frames[tx_end].pop_front());
      while (words[tx_end].size() > 262144) void'(words[tx_end].pop_front());
    endfunction

    function bit find_frame(input int tx_end, input int id, output frame_record_t record);
      foreach (frames[tx_end][i]) begin
        if (frames[tx_end][i].id == id) begin
          record = frames[tx_end][i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A credit limit may never run ahead of the region, nor go back before a link reset
    function void take_fct(input int sender, input int vc, input int limit, input realtime now);
      int credit;
      if (vc >= vcs) begin
        fail($sformatf("end %s sent FCT for vc %0d", end_name(sender), vc));
        return;
      end
      credit = (limit - charged[1-sender][vc] + CREDIT_MODULO) % CREDIT_MODULO;
      if (credit > region_rows - 1)
        fail($sformatf(
             "end %s advertised limit %0d for vc %0d: %0d rows above rows received %0d, region %0d",
             end_name(
                 sender
             ),
             limit,
             vc,
             credit,
             charged[1-sender][vc],
             region_rows
             ));
      if ((limit - latest_limit[sender][vc] + CREDIT_MODULO) % CREDIT_MODULO >= CREDIT_MODULO / 2)
        fail($sformatf("end %s advertised limit %0d for vc %0d, below its earlier limit %0d",
                       end_name(sender), limit, vc, latest_limit[sender][vc]));
      latest_limit[sender][vc] = limit;
      fct_time[sender].push_back(now);
      fct_vc[sender].push_back(vc);
      fct_limit[sender].push_back(limit);
    endfunction

    // Find the frame and position of a word sent on a lane at a given time
    function bit locate(input int tx_end, input int lane, input realtime sent,
                        output int frame_index, output int position);
      for (int i = words[tx_end].size() - 1; i >= 0; i--) begin
        if (words[tx_end][i].time_seen < sent) break;
        if (words[tx_end][i].time_seen == sent && words[tx_end][i].lane == lane) begin
          frame_index = words[tx_end][i].frame_index;
          position = words[tx_end][i].position;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // One APB transfer, queued for the host of an end
  class apb_request_c;
    bit write;
    logic [11:0] address;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit slverr;
    bit done;

    function new(input bit write, input logic [11:0] address, input logic [31:0] wdata);
      this.write = write;
      this.address = address;
      this.wdata = wdata;
      this.done = 1'b0;
    endfunction
  endclass

  // Statistics counters of one end
  typedef struct {
    int rx_error[TB_MAX_LANES];
    int lane_disconnect[TB_MAX_LANES];
    int retry;
    int crc8;
    int crc16;
    int edac_correct;
    int edac_fail;
    int drop_tx_reset;
    int drop_rx_reset;
    int drop_continuation;
    int bcast_drop;
    int babble;
  } counters_t;

  // Counters a test expects; lane errors come from the reference
  typedef struct {
    int lane_disconnect[TB_MAX_LANES];
    int retry_min;
    int retry_max;
    int crc8;
    int crc16;
    int bcast_drop;
    int drop_rx_reset;
    int drop_continuation;
    bit check_crc8;
    bit check_crc16;
  } expected_t;

  function automatic expected_t clean_expectation();
    expected_t expected;
    foreach (expected.lane_disconnect[l]) expected.lane_disconnect[l] = 0;
    expected.retry_min = 0;
    expected.retry_max = 0;
    expected.crc8 = 0;
    expected.crc16 = 0;
    expected.bcast_drop = 0;
    expected.drop_rx_reset = 0;
    expected.drop_continuation = 0;
    expected.check_crc8 = 1'b1;
    expected.check_crc16 = 1'b1;
    return expected;
  endfunction

  localparam logic [11:0] COUNTER_FIRST = 12'h180;
  localparam logic [11:0] COUNTER_LAST = 12'h1E4;

  // Everything the modules of the testbench share
  class env_c;
    config_c cfg;
    scoreboard_c sb;
    link_model_c link;
    apb_request_c apb_requests[ENDS][$];
    bit running = 1'b0;

    // Queue reads of every counter, 0x180 to 0x1E4
    function void post_counter_reads(input int end_id, ref apb_request_c requests[$]);
      apb_request_c request;
      for (int address = COUNTER_FIRST; address <= COUNTER_LAST; address += 4) begin
        request = new(1'b0, 12'(address), '0);
        requests.push_back(request);
        apb_requests[end_id].push_back(request);
      end
    endfunction

    function void post_counter_clears(input int end_id, ref apb_request_c requests[$]);
      apb_request_c request;
      for (int address = COUNTER_FIRST; address <= COUNTER_LAST; address += 4) begin
        request = new(1'b1, 12'(address), '0);
        requests.push_back(request);
        apb_requests[end_id].push_back(request);
      end
    endfunction

    function counters_t counters_from(input int end_id, input apb_request_c requests[$]);
      counters_t counters;
      foreach (requests[i]) begin
        if (requests[i].slverr)
          fail($sformatf(
               "end %s APB read of 0x%03x returned pslverr", end_name(end_id), requests[i].address
               ));
      end
      for (int l = 0; l < TB_MAX_LANES; l++) begin
        counters.rx_error[l] = int'(requests[l].rdata);
        counters.lane_disconnect[l] = int'(requests[8+l].rdata);
      end
      counters.retry = int'(requests[16].rdata);
      counters.crc8 = int'(requests[17].rdata);
      counters.crc16 = int'(requests[18].rdata);
      counters.edac_correct = int'(requests[19].rdata);
      counters.edac_fail = int'(requests[20].rdata);
      counters.drop_tx_reset = int'(requests[21].rdata);
      counters.drop_rx_reset = int'(requests[22].rdata);
      counters.drop_continuation = int'(requests[23].rdata);
      counters.bcast_drop = int'(requests[24].rdata);
      counters.babble = int'(requests[25].rdata);
      return counters;
    endfunction

    // Collect mismatches and report them together
    string mismatches[$];

    function void expect_equal(input string name, input longint seen, input longint expected);
      if (seen != expected)
        mismatches.push_back($sformatf("%s is %0d, expected %0d", name, seen, expected));
    endfunction

    function void expect_range(input string name, input longint seen, input longint low,
                               input longint high);
      if (seen < low || seen > high)
        mismatches.push_back($sformatf("%s is %0d, expected %0d to %0d", name, seen, low, high));
    endfunction

    function void report_mismatches(input string what);
      string text;
      if (mismatches.size() == 0) return;
      text = what;
      foreach (mismatches[i]) begin
        $display("  MISMATCH %s: %s", what, mismatches[i]);
        text = {text, pick(i == 0, ": ", "; "), mismatches[i]};
      end
      mismatches.delete();
      fail(text);
    endfunction

    function void print_counters(input int end_id, input int lanes, input counters_t c);
      string lanes_text;
      lanes_text = "";
      for (int l = 0; l < lanes; l++)
      lanes_text = {
        lanes_text,
        $sformatf(
            " RX_ERROR[%0d] %0d LANE_DISCONNECT[%0d] %0d", l, c.rx_error[l], l, c.lane_disconnect[l]
        )
      };
      $display("  end %s:%s RETRY %0d CRC8_ERR %0d CRC16_ERR %0d", end_name(end_id), lanes_text,
               c.retry, c.crc8, c.crc16);
      $display(
          "    EDAC_CORRECT %0d EDAC_FAIL %0d DROP_TX_RESET %0d DROP_RX_RESET %0d DROP_CONTINUATION %0d BCAST_DROP %0d BABBLE %0d",
          c.edac_correct, c.edac_fail, c.drop_tx_reset, c.drop_rx_reset, c.drop_continuation,
          c.bcast_drop, c.babble);
    endfunction

    // Compare one end's counters with the reference lane errors and the expectation
    function void compare_counters(input int end_id, input int lanes, input counters_t c,
                                   input expected_t expected, input int reference[TB_MAX_LANES]);
      string name;
      name = end_name(end_id);
      print_counters(end_id, lanes, c);
      for (int l = 0; l < TB_MAX_LANES; l++) begin
        expect_equal($sformatf("end %s RX_ERROR[%0d]", name, l), c.rx_error[l], reference[l]);
        expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", name, l), c.lane_disconnect[l],
                     l < lanes ? expected.lane_disconnect[l] : 0);
      end
      expect_range($sformatf("end %s RETRY", name), c.retry, expected.retry_min,
                   expected.retry_max);
      if (expected.check_crc8)
        expect_equal($sformatf("end %s CRC8_ERR", name), c.crc8, expected.crc8);
      if (expected.check_crc16)
        expect_equal($sformatf("end %s CRC16_ERR", name), c.crc16, expected.crc16);
      expect_equal($sformatf("end %s EDAC_CORRECT", name), c.edac_correct, 0);
      expect_equal($sformatf("end %s EDAC_FAIL", name), c.edac_fail, 0);
      expect_equal($sformatf("end %s DROP_TX_RESET", name), c.drop_tx_reset, 0);
      expect_equal($sformatf("end %s DROP_RX_RESET", name), c.drop_rx_reset,
                   expected.drop_rx_reset);
      expect_equal($sformatf("end %s DROP_CONTINUATION", name), c.drop_continuation,
                   expected.drop_continuation);
      expect_equal($sformatf("end %s BCAST_DROP", name), c.bcast_drop, expected.bcast_drop);
      expect_equal($sformatf("end %s BABBLE", name), c.babble, 0);
    endfunction

    function new(input int lanes, input int vcs, input int frame_words, input int region_rows);
      cfg  = new();
      sb   = new();
      link = new(lanes, vcs, frame_words, region_rows);
    endfunction
  endclass

  env_c env;

endpackage
