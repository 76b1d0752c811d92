// Word source and checker for one lane direction

module ldg_phy_lane_check
  import ldg_tb_8b10b_pkg::*;
#(
    parameter int unsigned TAG = 0
) (
    input logic i_clk,
    input logic i_enable,
    input logic i_align_tolerant,
    input int   i_latency,

    output logic [ WORD_BITS-1:0] o_tx_data,
    output logic [WORD_BYTES-1:0] o_tx_k,

    input logic [WORD_BITS-1:0] i_rx_data,
    input logic [WORD_BYTES-1:0] i_rx_k,
    input logic [WORD_BYTES-1:0] i_rx_cv,
    input logic i_rx_lol
);

  typedef struct {
    logic [WORD_BITS-1:0] data;
    logic [WORD_BYTES-1:0] k;
    word_kind_e kind;
    int frame_index;
    longint unsigned sent;
  } sent_word_t;

  typedef struct {
    word_kind_e kind;
    int frame_index;
    logic [WORD_BYTES-1:0] byte_diff;
    logic [WORD_BYTES-1:0] cv;
    longint unsigned arrival;
  } bad_word_t;

  longint unsigned cycle = 0;

  // Source state
  sent_word_t sent[$];
  int frame_left = 0;
  int frame_index = 0;
  int align_due = 20;
  int align_left = 0;
  logic [23:0] counter = 24'(TAG << 20);

  // Checker state
  bit aligned = 1'b0;
  logic [7:0] buffer_data[8];
  bit buffer_k[8];
  bit buffer_cv[8];
  int buffer_count = 0;
  logic [WORD_BITS-1:0] last_data = '0;
  bit last_align = 1'b0;
  bit pair_touched = 1'b0;

  // Results, cleared by the test
  int words_checked;
  int mismatches;
  int cv_words;
  int latency_errors;
  int latency_low;
  int latency_high;
  int drops_seen;
  int repeats_seen;
  int pair_both;
  int raw_cv_words;
  int raw_full_cv_words;
  longint unsigned raw_cv_first;
  longint unsigned raw_cv_last;
  bad_word_t bad_words[$];
  int rotations[$];
  bit lol_previous = 1'b1;
  longint unsigned lol_rise;
  longint unsigned lol_fall;

  function automatic void clear();
    words_checked = 0;
    mismatches = 0;
    cv_words = 0;
    latency_errors = 0;
    latency_low = 1 << 30;
    latency_high = -(1 << 30);
    drops_seen = 0;
    repeats_seen = 0;
    pair_both = 0;
    raw_cv_words = 0;
    raw_full_cv_words = 0;
    raw_cv_first = 0;
    raw_cv_last = 0;
    bad_words.delete();
    rotations.delete();
    lol_rise = 0;
    lol_fall = 0;
  endfunction

  // Build the next word of a stream of frames, control words and ALIGN pairs
  function automatic sent_word_t next_word();
    sent_word_t word;
    int choice;
    counter++;
    word.data = {counter, 8'h00};
    word.k = 4'b0000;
    word.frame_index = 0;
    if (align_left > 0) begin
      align_left--;
      word.data[7:0] = CODE_ALIGN;
      word.k = CONTROL_K;
    end else if (frame_left > 0) begin
      frame_left--;
      frame_index++;
      word.data = {counter, 8'(frame_index)};
      word.frame_index = frame_index;
      if (frame_left == 0) begin
        word.data[7:0] = CODE_END;
        word.k = CONTROL_K;
        word.frame_index = 0;
      end
    end else if (align_due == 0) begin
      align_due = 30 + int'($urandom_range(20));
      align_left = 1;
      word.data[7:0] = CODE_ALIGN;
      word.k = CONTROL_K;
    end else begin
      choice = int'($urandom_range(9));
      word.k = CONTROL_K;
      case (choice)
        0, 1, 2: word.data = IDLE_WORD;
        3: word.data[7:0] = CODE_ACK;
        4: word.data[7:0] = CODE_NACK;
        5: word.data[7:0] = CODE_FCT;
        6: word.data[7:0] = CODE_LSET;
        default: begin
          word.data[7:0] = CODE_SOF;
          frame_left = 2 + int'($urandom_range(10));
          frame_index = 0;
        end
      endcase
    end
    if (align_due > 0) align_due--;
    word.kind = classify_word(word.data, word.k);
    return word;
  endfunction

  // Compare one realigned word with the stream that was sent
  function automatic void check_word(input logic [WORD_BITS-1:0] data,
                                     input logic [WORD_BYTES-1:0] k,
                                     input logic [WORD_BYTES-1:0] cv);
    sent_word_t expected;
    longint due;
    int delay;
    logic [WORD_BYTES-1:0] diff;

    due = longint'(cycle) - i_latency;
    if (i_align_tolerant) due--;
    while (sent.size() > 0 && longint'(sent[0].sent) < due) void'(sent.pop_front());
    if (sent.size() == 0) return;

    // Account for clock correction on ALIGN pairs
    if (i_align_tolerant && !(sent[0].data == data && sent[0].k == k) && cv == '0) begin
      if (sent.size() > 1 && sent[0].kind == KIND_ALIGN && sent[1].kind == KIND_ALIGN &&
          sent[1].data == data && sent[1].k == k) begin
        drops_seen++;
        if (pair_touched) pair_both++;
        pair_touched = 1'b1;
        void'(sent.pop_front());
      end else if (last_align && data == last_data && k == CONTROL_K) begin
        repeats_seen++;
        if (pair_touched) pair_both++;
        pair_touched = 1'b1;
        return;
      end
    end

    expected = sent.pop_front();
    words_checked++;
    delay = int'(longint'(cycle) - longint'(expected.sent)) - i_latency;
    if (delay < latency_low) latency_low = delay;
    if (delay > latency_high) latency_high = delay;
    if (delay != 0 && !(i_align_tolerant && delay inside {-1, 1})) latency_errors++;

    for (int i = 0; i < WORD_BYTES; i++)
    diff[i] = (data[i*8+:8] != expected.data[i*8+:8]) || (k[i] != expected.k[i]);
    if (cv != '0) cv_words++;
    if (diff != '0) mismatches++;
    if (cv != '0 || diff != '0)
      bad_words.push_back('{expected.kind, expected.frame_index, diff, cv, cycle});
    last_data  = data;
    last_align = expected.kind == KIND_ALIGN;
    if (expected.kind != KIND_ALIGN) pair_touched = 1'b0;
  endfunction

  initial clear();

  always @(posedge i_clk) begin
    sent_word_t word;
    int position;

    cycle++;

    // Send the next word
    word = next_word();
    word.sent = cycle + 1;
    sent.push_back(word);
    if (sent.size() > 4096) void'(sent.pop_front());
    o_tx_data <= word.data;
    o_tx_k <= word.k;

    // Follow loss of lock
    if (i_rx_lol && !lol_previous) lol_rise = cycle;
    if (!i_rx_lol && lol_previous) lol_fall = cycle;
    lol_previous = i_rx_lol;

    if (!i_enable || i_rx_lol) begin
      aligned = 1'b0;
      buffer_count = 0;
    end else begin
      if (i_rx_cv != '0) begin
        if (raw_cv_words == 0) raw_cv_first = cycle;
        raw_cv_last = cycle;
        raw_cv_words++;
        if (i_rx_cv == '1) raw_full_cv_words++;
      end

      // Find the comma and note the rotation it implies
      position = 0;
      if (!aligned) begin
        position = -1;
        for (int i = WORD_BYTES - 1; i >= 0; i--) if (i_rx_k[i] && i_rx_cv[i] == 1'b0) position = i;
        if (position >= 0) begin
          aligned = 1'b1;
          rotations.push_back((WORD_BYTES - position) % WORD_BYTES);
        end
      end

      // Realign and check whole words
      if (aligned) begin
        for (int i = position; i < WORD_BYTES; i++) begin
          buffer_data[buffer_count] = i_rx_data[i*8+:8];
          buffer_k[buffer_count] = i_rx_k[i];
          buffer_cv[buffer_count] = i_rx_cv[i];
          buffer_count++;
        end
        if (buffer_count >= WORD_BYTES) begin
          check_word({buffer_data[3], buffer_data[2], buffer_data[1], buffer_data[0]}, {
                     buffer_k[3], buffer_k[2], buffer_k[1], buffer_k[0]}, {
                     buffer_cv[3], buffer_cv[2], buffer_cv[1], buffer_cv[0]});
          for (int i = WORD_BYTES; i < buffer_count; i++) begin
            buffer_data[i-WORD_BYTES] = buffer_data[i];
            buffer_k[i-WORD_BYTES] = buffer_k[i];
            buffer_cv[i-WORD_BYTES] = buffer_cv[i];
          end
          buffer_count -= WORD_BYTES;
        end
      end
    end
  end

endmodule
