// PHY and channel model, one lane direction

module ldg_tb_phy_channel
  import ldg_tb_8b10b_pkg::*;
#(
    parameter int LATENCY = 40,
    parameter int SKEW = -1,
    parameter int MAX_SKEW = 16,
    parameter int LOCK_CYCLES = 16
) (
    input logic i_clk,
    input int unsigned i_seed,

    input logic [WORD_BITS-1:0] i_tx_data,
    input logic [WORD_BYTES-1:0] i_tx_k,
    input logic i_tx_quiet,
    input logic i_tx_pd,
    input logic i_tx_in_frame,
    input int i_tx_position,

    input logic i_rx_pd,
    output logic [WORD_BITS-1:0] o_rx_data,
    output logic [WORD_BYTES-1:0] o_rx_k,
    output logic [WORD_BYTES-1:0] o_rx_cv,
    output logic o_rx_lol
);

  localparam int DEPTH_BITS = $clog2(LATENCY + MAX_SKEW + 8);
  localparam int DEPTH = 1 << DEPTH_BITS;
  localparam int MAX_BURST = 8;
  localparam int MAX_LEAD = 4;
  localparam int MAX_AIM_OFFSET = 300;

  // Forced elastic event on a target word
  localparam logic [1:0] SLIP_NONE = 2'd0;
  localparam logic [1:0] SLIP_DROP = 2'd1;
  localparam logic [1:0] SLIP_REPEAT = 2'd2;

  typedef enum int {
    FAULT_FLIP,
    FAULT_BURST,
    FAULT_SILENT,
    FAULT_REPLACE,
    FAULT_ALIGN_CODE,
    FAULT_ALIGN_SWAP
  } fault_e;

  typedef struct packed {
    logic present;
    logic [WORD_BITS-1:0] data;
    logic [WORD_BYTES-1:0] k;
    logic [LINE_BITS-1:0] symbols;
    logic [WORD_BYTES-1:0] rd_after;
    logic [WORD_BYTES-1:0] mark;
    logic flipped;
    logic [3:0] burst_words;
    logic in_frame;
    logic align_code;
    logic [1:0] slip;
    logic no_slip;
  } line_word_t;

  typedef struct packed {
    logic present;
    logic [WORD_BITS-1:0] data;
    logic [WORD_BYTES-1:0] k;
    logic [WORD_BYTES-1:0] cv;
    logic [WORD_BYTES-1:0] mark;
  } rx_word_t;

  // Results the test reads
  phy_stats_t stats = '{default: 0};
  int skew = 0;
  int rotation = 0;
  longint unsigned cycle = 0;
  bit damage_seen = 1'b0;
  longint unsigned damage_cycle;
  realtime damage_time;
  int hits = 0;
  realtime hit_time;
  int hit_position;
  bit slip_planned = 1'b0;
  bit slip_done = 1'b0;
  int slip_kind;
  realtime slip_time;
  word_kind_e hit_kind;
  logic [WORD_BITS-1:0] hit_data;

  // Configuration
  bit started = 1'b0;
  bit skew_set = 1'b0;
  int unsigned align_threshold = 0;
  logic [63:0] random_state;

  // Armed fault
  bit fault_armed = 1'b0;
  fault_e fault_type;
  word_kind_e fault_kind;
  int fault_data_index;
  int fault_words;
  int fault_bits;
  int fault_byte;
  int fault_lead;
  logic [WORD_BITS-1:0] fault_mask;
  logic [WORD_BITS-1:0] fault_value;
  logic [WORD_BITS-1:0] fault_data;
  logic [WORD_BYTES-1:0] fault_k;
  logic [1:0] fault_slip;
  int fault_position = -1;
  int fault_offset = 0;
  bit fault_aimed = 1'b0;
  bit fault_slip_first = 1'b0;
  int aim_wait = 0;
  int slip_wait = 0;
  int quiet_words = 0;
  int flip_words_left = 0;
  bit damage_pending = 1'b0;
  bit damage_report = 1'b0;
  logic [1:0] slip_armed = 2'd0;

  // ALIGN words still to replace, and which of them are damaged rather than sent as data
  int swap_left = 0;
  int swap_index = 0;
  logic [7:0] swap_damaged;

  // Regular ALIGN pitch of the sent stream in words, for an aim at a switching pair
  bit fault_switch_only = 1'b0;
  int align_pitch = 0;
  longint unsigned tx_words = 0;
  longint unsigned regular_start = 0;
  longint unsigned pair_start = 0;
  bit regular_known = 1'b0;
  bit tx_switching = 1'b0;

  // Transmitter
  bit tx_rd = 1'b0;
  bit tx_in_frame = 1'b0;
  int tx_frame_data = 0;

  // Delay line and elastic buffer, with the time each word was sent
  line_word_t line[DEPTH];
  realtime sent_time[DEPTH];
  word_kind_e line_kind[DEPTH];
  int line_position[DEPTH];
  logic [DEPTH_BITS-1:0] write_pointer;
  logic [DEPTH_BITS-1:0] read_pointer;
  int nominal_fill;
  bit last_read_align = 1'b0;
  bit repeat_pending = 1'b0;
  int correction_owed = 0;
  int burst_symbols_left = 0;

  // Receiver
  bit rx_rd = 1'b0;
  bit rx_rd_known = 1'b0;
  bit locked = 1'b0;
  int lock_wait;
  bit stuck_on = 1'b0;
  bit dead_on = 1'b0;
  int fixed_rotation = -1;

  // Freeze armed on a presented word, and the word it froze on
  bit freeze_armed = 1'b0;
  logic [WORD_BITS-1:0] freeze_mask;
  logic [WORD_BITS-1:0] freeze_value;
  logic [WORD_BYTES-1:0] freeze_k;
  bit frozen = 1'b0;
  logic [WORD_BITS-1:0] frozen_data;
  logic [WORD_BYTES-1:0] frozen_k;
  realtime frozen_time;
  rx_word_t rx_previous = '0;
  rx_word_t rx_current = '0;
  logic [WORD_BITS-1:0] out_data = '0;
  logic [WORD_BYTES-1:0] out_k = '0;
  logic [WORD_BYTES-1:0] out_cv = '0;
  logic out_lol = 1'b1;

  // Draw from the lane's own xorshift generator
  function automatic logic [31:0] draw();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return 32'((random_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int draw_below(input int unsigned limit);
    return int'((64'(draw()) * 64'(limit)) >> 32);
  endfunction

  // Configuration calls
  function automatic void set_skew(input int words);
    if (started) $error("%m: skew must be set before the first clock edge");
    else if (words < 0 || words > MAX_SKEW) $error("%m: skew %0d outside 0..%0d", words, MAX_SKEW);
    else begin
      skew = words;
      skew_set = 1'b1;
    end
  endfunction

  // Give the chance per ALIGN pair of a dropped or repeated word
  function automatic void set_clock_correction(input real probability);
    if (probability >= 1.0) align_threshold = 32'hFFFF_FFFF;
    else if (probability <= 0.0) align_threshold = 0;
    else align_threshold = int'(probability * 4294967296.0);
  endfunction

  // Fault calls
  function automatic bit arm(input fault_e kind_of_fault, input word_kind_e kind,
                             input int data_index);
    if (fault_armed || flip_words_left != 0 || burst_symbols_left != 0 || aim_wait != 0 ||
        swap_left != 0) begin
      $error("%m: a fault is already in progress");
      return 1'b0;
    end
    fault_armed = 1'b1;
    fault_type = kind_of_fault;
    fault_kind = kind;
    fault_data_index = data_index;
    fault_mask = '0;
    fault_value = '0;
    fault_lead = 0;
    fault_slip = SLIP_NONE;
    fault_position = -1;
    fault_offset = 0;
    fault_aimed = 1'b0;
    fault_slip_first = 1'b0;
    fault_switch_only = 1'b0;
    slip_planned = 1'b0;
    slip_done = 1'b0;
    damage_seen = 1'b0;
    damage_pending = 1'b0;
    return 1'b1;
  endfunction

  function automatic void flip_bits(input int n_words, input int bits_per_word,
                                    input word_kind_e kind = KIND_ANY, input int data_index = 0);
    if (n_words < 1 || bits_per_word < 1 || bits_per_word > LINE_BITS) begin
      $error("%m: flip_bits(%0d, %0d) out of range", n_words, bits_per_word);
      return;
    end
    if (!arm(FAULT_FLIP, kind, data_index)) return;
    fault_words = n_words;
    fault_bits  = bits_per_word;
  endfunction

  // Mask and value narrow the target to words whose masked bits match, such as one LSET answer.
  // A lead starts the burst that many words before the target, and a slip of 1 drops the target
  // word in the elastic buffer and of 2 repeats it, whatever its damage.
  function automatic void burst(input int len, input word_kind_e kind = KIND_ANY,
                                input int data_index = 0, input logic [WORD_BITS-1:0] mask = '0,
                                input logic [WORD_BITS-1:0] value = '0, input int lead = 0,
                                input int slip = 0);
    if (len < 1 || len > MAX_BURST || lead < 0 || lead > MAX_LEAD || slip < 0 || slip > 2) begin
      $error("%m: burst(%0d) with lead %0d and slip %0d out of range", len, lead, slip);
      return;
    end
    if (!arm(FAULT_BURST, kind, data_index)) return;
    fault_words = len;
    fault_mask  = mask;
    fault_value = value & mask;
    fault_lead  = lead;
    fault_slip  = 2'(slip);
  endfunction

  // Burst aimed at a sent word and started offset words from it. A position of 0 or more takes
  // only the frame word of that position (SOF 0, END last). A slip drops or repeats an ALIGN word
  // of the pair that the target starts, one that the burst leaves whole, to model the PHY's
  // elastic buffer on a damaged pair. The PHY slips no other word near the burst.
  function automatic void burst_aimed(input int len, input word_kind_e kind, input int position,
                                      input int offset, input logic [WORD_BITS-1:0] mask,
                                      input logic [WORD_BITS-1:0] value, input int slip);
    if (len < 1 || len > MAX_BURST || offset < -MAX_BURST - 2 || offset > MAX_AIM_OFFSET) begin
      $error("%m: burst_aimed(%0d, offset %0d) out of range", len, offset);
      return;
    end
    if (!arm(FAULT_BURST, kind, 0)) return;
    fault_words = len;
    fault_mask = mask;
    fault_value = value & mask;
    fault_position = position;
    fault_offset = offset;
    fault_slip = 2'(slip);
    fault_aimed = 1'b1;
  endfunction

  // Burst aimed at the first word of a switching ALIGN pair, one with byte 2 bit 6 set. For a
  // sender without that flag, a pair that starts neither interval + 2 words after the last
  // regular pair nor that far after the last pair of any kind is taken as the switching pair.
  // A slip drops or repeats the pair's first word when the burst leaves it whole.
  function automatic void burst_switch_pair(input int len, input int offset, input int interval,
                                            input int slip = 0);
    burst_aimed(len, KIND_ALIGN, -1, offset, 32'h0080_0000, '0, slip);
    if (!fault_armed) return;
    fault_switch_only = 1'b1;
    fault_slip_first = 1'b1;
    if (align_pitch != interval + 2) set_align_interval(interval);
  endfunction

  // Give the sender's ALIGN interval for telling its switching pairs from its regular ones,
  // while no switch is under way. The next pair is taken as regular.
  function automatic void set_align_interval(input int interval);
    align_pitch = interval + 2;
    regular_known = 1'b0;
  endfunction

  // Replace the next ALIGN words, from the first word of a regular pair on, one word for each
  // bit of a pattern: bit 0 for the first. A clear bit sends a data word coded as valid symbols
  // in its place, and a set bit damages every byte of the ALIGN word.
  function automatic void replace_align(input int words, input logic [7:0] damaged);
    if (words < 1 || words > 8) begin
      $error("%m: replace_align(%0d) out of range", words);
      return;
    end
    if (!arm(FAULT_ALIGN_SWAP, KIND_ALIGN, 0)) return;
    fault_words = words;
    fault_mask = 32'h00C0_0000;
    fault_value = '0;
    swap_damaged = damaged;
  endfunction

  function automatic void silent_byte(input int byte_index, input word_kind_e kind = KIND_DATA,
                                      input int data_index = 0);
    if (byte_index < 0 || byte_index >= WORD_BYTES) begin
      $error("%m: silent_byte(%0d) out of range", byte_index);
      return;
    end
    if (!arm(FAULT_SILENT, kind, data_index)) return;
    fault_byte = byte_index;
  endfunction

  // Send another word in place of the next one that matches, coded as valid symbols, as a
  // multi-bit error that leaves a good control word with another value
  function automatic void replace(input logic [WORD_BITS-1:0] mask,
                                  input logic [WORD_BITS-1:0] value,
                                  input logic [WORD_BITS-1:0] data,
                                  input logic [WORD_BYTES-1:0] k);
    if (!arm(FAULT_REPLACE, KIND_ANY, 0)) return;
    fault_mask = mask;
    fault_value = value & mask;
    fault_data = data;
    fault_k = k;
  endfunction

  // Replace one received word by K28.1 with every byte flagged, as a disparity error on a
  // K28.1 symbol reads. A lead of 1 or more takes the word that many words before the first
  // word of an ALIGN pair, a word between frames for KIND_ANY and a word of the kind inside a
  // frame otherwise. A lead of 0 takes the word that the kind and index name.
  function automatic void align_code(input word_kind_e kind = KIND_DATA, input int data_index = 0,
                                     input int lead = 0);
    if (lead < 0 || lead >= LATENCY) begin
      $error("%m: align_code lead %0d out of range", lead);
      return;
    end
    if (!arm(FAULT_ALIGN_CODE, kind, data_index)) return;
    fault_lead = lead;
  endfunction

  // Drop (1) or repeat (2) the first word of the next ALIGN pair that no fault touches, such as
  // to undo a slip forced by a burst
  function automatic void slip_next_pair(input int slip);
    if (slip < 1 || slip > 2) $error("%m: slip_next_pair(%0d) out of range", slip);
    else slip_armed = 2'(slip);
  endfunction

  function automatic void cancel_fault();
    fault_armed = 1'b0;
  endfunction

  // No fault armed or still in progress, so a new one can be armed
  function automatic bit fault_idle();
    return !fault_armed && flip_words_left == 0 && burst_symbols_left == 0 && aim_wait == 0 &&
        slip_wait == 0 && swap_left == 0;
  endfunction

  function automatic void lose_lock(input int cycles);
    locked = 1'b0;
    lock_wait = cycles;
    stats.forced_lock_losses++;
  endfunction

  function automatic void stuck(input bit on);
    stuck_on = on;
    if (!on) freeze_armed = 1'b0;
  endfunction

  // Hold loss of lock whatever arrives, as a receiver that has failed for good
  function automatic void dead(input bit on);
    dead_on = on;
  endfunction

  // Stick the port on the first presented word whose masked bits and K flags match
  function automatic void freeze_on(input logic [WORD_BITS-1:0] mask,
                                    input logic [WORD_BITS-1:0] value,
                                    input logic [WORD_BYTES-1:0] k);
    freeze_mask = mask;
    freeze_value = value & mask;
    freeze_k = k;
    frozen = 1'b0;
    freeze_armed = 1'b1;
  endfunction

  // Take this byte rotation at every later lock, or a random one for -1
  function automatic void set_rotation(input int bytes);
    if (bytes < -1 || bytes >= WORD_BYTES) $error("%m: rotation %0d outside -1..3", bytes);
    else fixed_rotation = bytes;
  endfunction

  // Wait until the damaged word has reached the receive port
  task automatic wait_damage(output longint unsigned at_cycle);
    wait (damage_seen);
    at_cycle = damage_cycle;
  endtask

  // Check a sent word against the armed target
  function automatic bit target_hit(input word_kind_e kind, input logic [WORD_BITS-1:0] data,
                                    input logic [WORD_BYTES-1:0] k);
    if (fault_kind != KIND_ANY && fault_kind != kind) return 1'b0;
    if ((data & fault_mask) != fault_value) return 1'b0;
    if (fault_position >= 0 && i_tx_position != fault_position) return 1'b0;
    if (fault_kind == KIND_DATA && fault_data_index > 0 &&
        !(tx_in_frame && tx_frame_data == fault_data_index))
      return 1'b0;
    if (fault_type == FAULT_SILENT && k[fault_byte]) return 1'b0;
    if (fault_type == FAULT_ALIGN_CODE && fault_lead > 0) return 1'b0;
    if (fault_switch_only && !tx_switching) return 1'b0;
    return 1'b1;
  endfunction

  // The head is of the kind asked for and lies exactly lead words before the first word of a pair
  function automatic bit lead_hit(input int lead);
    line_word_t word;
    word = line[read_pointer];
    if (!word.present) return 1'b0;
    if (fault_kind == KIND_ANY && word.in_frame) return 1'b0;
    if (fault_kind != KIND_ANY && !(word.in_frame && classify_word(word.data, word.k) == fault_kind))
      return 1'b0;
    for (int i = 0; i < lead; i++) begin
      word = line[read_pointer+DEPTH_BITS'(i)];
      if (!word.present || (word.k == CONTROL_K && word.data[7:0] == CODE_ALIGN)) return 1'b0;
    end
    word = line[read_pointer+DEPTH_BITS'(lead)];
    return word.present && word.k == CONTROL_K && word.data[7:0] == CODE_ALIGN;
  endfunction

  function automatic bit clean_align(input line_word_t word);
    return word.present && word.k == CONTROL_K && word.data[7:0] == CODE_ALIGN &&
        word.mark == '0 && word.burst_words == '0 && word.slip == SLIP_NONE && !word.no_slip;
  endfunction

  function automatic void start();
    random_state = {i_seed, ~i_seed} ^ 64'h9E37_79B9_7F4A_7C15;
    if (random_state == '0) random_state = 64'h1;
    if (!skew_set) skew = (SKEW >= 0) ? SKEW : draw_below(MAX_SKEW + 1);
    nominal_fill = LATENCY + skew - 1;
    for (int i = 0; i < DEPTH; i++) line[i] = '0;
    read_pointer = '0;
    write_pointer = DEPTH_BITS'(nominal_fill - 1);
    lock_wait = LOCK_CYCLES;
    started = 1'b1;
  endfunction

  // Start an aimed burst at a word already in the delay line
  function automatic void start_aimed(input logic [DEPTH_BITS-1:0] index);
    line[index].burst_words = 4'(fault_words);
    stats.words_burst += longint'(fault_words);
    damage_pending = 1'b1;
    hits++;
    hit_time = sent_time[index];
    hit_kind = line_kind[index];
    hit_data = line[index].data;
    hit_position = line_position[index];
  endfunction

  // Mark the ALIGN word that the elastic buffer drops or repeats
  function automatic void plan_slip(input logic [DEPTH_BITS-1:0] index);
    if (line[index].present && line[index].k == CONTROL_K && line[index].data[7:0] == CODE_ALIGN)
    begin
      line[index].slip = fault_slip;
      slip_planned = 1'b1;
      slip_kind = int'(fault_slip);
    end
  endfunction

  // Place an aimed burst, its slip and the words around it, once the word at index is stored
  function automatic void aim(input logic [DEPTH_BITS-1:0] index, input bit target);
    int low;
    int high;
    if (quiet_words > 0) begin
      line[index].no_slip = 1'b1;
      quiet_words--;
    end
    if (slip_wait > 0) begin
      slip_wait--;
      if (slip_wait == 0) plan_slip(index);
    end
    if (aim_wait > 0) begin
      aim_wait--;
      if (aim_wait == 0) start_aimed(index);
    end
    if (!target) return;

    // Start the burst now or after the offset
    if (fault_offset > 0) aim_wait = fault_offset;
    else start_aimed(index + DEPTH_BITS'(fault_offset));

    // Keep natural slips off the words around the burst
    for (int i = 0; i <= 4 || i <= -fault_offset; i++) line[index-DEPTH_BITS'(i)].no_slip = 1'b1;
    quiet_words = (fault_offset + fault_words > 2 ? fault_offset + fault_words : 2) + 2;

    // Slip the second word of the pair, or else the first, if the burst leaves it whole. On a
    // rotated port the burst also takes the end of the word sent before its start.
    if (fault_slip == SLIP_NONE) return;
    low  = fault_offset - (rotation != 0 ? 1 : 0);
    high = fault_offset + fault_words - 1;
    if (fault_slip_first) begin
      if (0 < low || 0 > high) plan_slip(index);
    end else if (1 < low || 1 > high) slip_wait = 1;
    else if (0 < low || 0 > high) plan_slip(index);
  endfunction

  // Encode, damage and store one sent word
  function automatic void transmit();
    line_word_t word;
    logic [WORD_BITS-1:0] data;
    logic [WORD_BYTES-1:0] k;
    logic [LINE_BITS-1:0] flips;
    word_kind_e kind;
    bit valid;
    bit hit;
    bit rd;
    int position;
    logic [DEPTH_BITS-1:0] index;

    word = '0;
    data = i_tx_data;
    kind = KIND_OTHER;
    hit = 1'b0;
    k = i_tx_k;
    word.present = !(i_tx_quiet || i_tx_pd);
    tx_switching = 1'b0;
    if (!word.present) begin
      tx_rd = 1'b0;
      tx_in_frame = 1'b0;
      regular_known = 1'b0;
    end else begin
      stats.words_sent++;
      tx_words++;

      // Sort the first word of each ALIGN pair into regular and switching
      if (k == CONTROL_K && data[7:0] == CODE_ALIGN && !data[23]) begin
        tx_switching = data[22] || (align_pitch > 0 && regular_known &&
                                    tx_words - regular_start != longint'(align_pitch) &&
                                    tx_words - pair_start != longint'(align_pitch));
        if (!tx_switching) begin
          regular_start = tx_words;
          regular_known = 1'b1;
        end
        pair_start = tx_words;
      end

      // Track the position inside a frame
      kind = classify_word(data, i_tx_k);
      if (kind == KIND_SOF) begin
        tx_in_frame   = 1'b1;
        tx_frame_data = 0;
      end else if (kind == KIND_DATA && tx_in_frame) begin
        tx_frame_data++;
      end

      // Fire the armed fault
      hit = fault_armed && target_hit(kind, data, i_tx_k);
      if (hit && fault_aimed) begin
        fault_armed = 1'b0;
      end else if (hit) begin
        fault_armed = 1'b0;
        damage_pending = 1'b1;
        hits++;
        hit_time = $realtime;
        hit_kind = kind;
        hit_data = data;
        hit_position = i_tx_position;
        case (fault_type)
          FAULT_FLIP: flip_words_left = fault_words;
          FAULT_BURST: begin
            // Start the burst on a word still in the delay line when it leads the target
            if (fault_lead > 0)
              line[write_pointer-DEPTH_BITS'(fault_lead)].burst_words = 4'(fault_words);
            else word.burst_words = 4'(fault_words);
            word.slip = fault_slip;
            stats.words_burst += longint'(fault_words);
          end
          FAULT_REPLACE: begin
            data = fault_data;
            k = fault_k;
          end
          FAULT_ALIGN_CODE: word.align_code = 1'b1;
          FAULT_ALIGN_SWAP: begin
            swap_left  = fault_words;
            swap_index = 0;
          end
          default: begin
            data[fault_byte*BYTE_BITS+:BYTE_BITS] ^= 8'(draw_below(255) + 1);
            word.mark[fault_byte] = 1'b1;
            stats.silent_planted++;
          end
        endcase
      end
      word.in_frame = i_tx_in_frame;
      if (kind == KIND_END) tx_in_frame = 1'b0;

      // Put a data word or a damaged word in place of an ALIGN word
      if (swap_left > 0 && kind == KIND_ALIGN) begin
        if (swap_damaged[swap_index]) begin
          word.burst_words = 4'd1;
          stats.words_burst++;
        end else begin
          data = draw();
          k = '0;
          word.mark = '1;
        end
        swap_index++;
        swap_left--;
      end

      // Slip the first word of a pair as asked
      if (slip_armed != SLIP_NONE && !hit && kind == KIND_ALIGN && !data[23] && !fault_armed) begin
        word.slip  = slip_armed;
        slip_armed = SLIP_NONE;
      end

      // Encode byte 0 first
      rd = tx_rd;
      for (int i = 0; i < WORD_BYTES; i++) begin
        word.symbols[i*SYMBOL_BITS+:SYMBOL_BITS] =
            encode(data[i*BYTE_BITS+:BYTE_BITS], k[i], rd, valid);
        word.rd_after[i] = rd;
        if (!valid) begin
          stats.invalid_k_sent++;
          $warning("%m: invalid K character %02x in byte %0d", data[i*BYTE_BITS+:BYTE_BITS], i);
        end
      end
      tx_rd = rd;

      // Flip bits on the line
      if (flip_words_left > 0) begin
        flips = '0;
        for (int n = 0; n < fault_bits; n++) begin
          do position = draw_below(LINE_BITS); while (flips[position]);
          flips[position] = 1'b1;
        end
        word.symbols ^= flips;
        for (int i = 0; i < WORD_BYTES; i++) word.mark[i] = |flips[i*SYMBOL_BITS+:SYMBOL_BITS];
        word.flipped = 1'b1;
        flip_words_left--;
        stats.words_flipped++;
      end
    end
    word.data = data;
    word.k = k;
    index = write_pointer;
    line[index] = word;
    sent_time[index] = $realtime;
    line_kind[index] = kind;
    line_position[index] = word.present ? i_tx_position : -1;
    write_pointer++;
    aim(index, hit && fault_aimed);
  endfunction

  // Decode one line word, starting a burst where it is due
  function automatic rx_word_t decode_word(input line_word_t word, input bit burst_ahead,
                                           input int burst_words_ahead);
    rx_word_t result;
    symbol_t symbol;
    logic [7:0] value;
    bit k;
    bit code_violation;
    bit disparity_error;
    bit rd;
    bit rd_known;

    result = '0;
    result.present = word.present;
    if (!word.present) begin
      rx_rd_known = 1'b0;
      result.data = draw();
      result.k = 4'(draw());
      result.cv = '1;
      return result;
    end
    if (word.burst_words != 0 && rotation == 0) burst_symbols_left = WORD_BYTES * word.burst_words;

    rd = rx_rd;
    rd_known = rx_rd_known;
    for (int i = 0; i < WORD_BYTES; i++) begin
      if (burst_ahead && i == rotation) burst_symbols_left = WORD_BYTES * burst_words_ahead;
      symbol = word.symbols[i*SYMBOL_BITS+:SYMBOL_BITS];
      result.mark[i] = word.mark[i];
      if (burst_symbols_left > 0) begin
        symbol = invalid_symbol(word.rd_after[i], draw());
        result.mark[i] = 1'b1;
        burst_symbols_left--;
      end
      decode(symbol, rd, rd_known, value, k, code_violation, disparity_error);
      rd_known = 1'b1;
      result.data[i*BYTE_BITS+:BYTE_BITS] = value;
      result.k[i] = k;
      result.cv[i] = code_violation || disparity_error;
    end
    rx_rd = rd;
    rx_rd_known = rd_known;

    // Read the word as K28.1 with a code violation on every byte
    if (word.align_code) begin
      result.data = {draw() >> 8, CODE_ALIGN};
      result.k = CONTROL_K;
      result.cv = '1;
      result.mark = '1;
    end

    // Sort flipped words by what the receiver made of them
    if (word.flipped) begin
      if (result.cv != '0) stats.flipped_detected++;
      else if (result.data != word.data || result.k != word.k) stats.flipped_silent++;
      else stats.flipped_masked++;
    end
    return result;
  endfunction

  // Read the delay line through the elastic buffer
  function automatic void receive();
    line_word_t head;
    line_word_t next;
    int fill;
    bit burst_ahead;
    bit drop;
    bit aimed_slip;

    if (repeat_pending) begin
      repeat_pending = 1'b0;
      stats.align_repeated++;
      return;
    end

    fill = int'(DEPTH_BITS'(write_pointer - read_pointer));
    head = line[read_pointer];
    next = line[read_pointer+1'b1];

    // Carry out a forced slip of the target word, damaged or not. An aimed slip that leaves
    // the fill outside nominal and one word above owes the opposite slip at the next clean
    // pair, so that lanes stay within the deskew range.
    if (head.slip != SLIP_NONE) begin
      aimed_slip = slip_planned && !slip_done;
      line[read_pointer].slip = SLIP_NONE;
      slip_done = 1'b1;
      slip_time = $realtime;
      if (head.slip == SLIP_DROP) begin
        if (aimed_slip && fill <= nominal_fill) correction_owed = 1;
        void'(decode_word(head, 1'b0, 0));
        read_pointer++;
        head = next;
        next = line[read_pointer+1'b1];
        stats.align_dropped++;
      end else begin
        if (aimed_slip && fill > nominal_fill) correction_owed = -1;
        repeat_pending = 1'b1;
      end
    end

    // Correct the clock on the first word of a clean ALIGN pair. The fill only
    // moves between nominal and one word above it, because deskew absorbs one
    // slipped word beyond the skew and no more.
    if (!repeat_pending && burst_symbols_left == 0 && !last_read_align && clean_align(
            head
        ) && clean_align(
            next
        ) && (correction_owed != 0 || (align_threshold != 0 && draw() <= align_threshold))) begin
      drop = correction_owed != 0 ? correction_owed < 0 : fill > nominal_fill;
      correction_owed = 0;
      if (drop) begin
        void'(decode_word(head, 1'b0, 0));
        read_pointer++;
        head = next;
        next = line[read_pointer+1'b1];
        stats.align_dropped++;
      end else begin
        repeat_pending = 1'b1;
      end
    end

    // Take the word before a pair that a lead fault aims at
    if (fault_armed && fault_type == FAULT_ALIGN_CODE && fault_lead > 0 && lead_hit(fault_lead)
        ) begin
      fault_armed = 1'b0;
      damage_pending = 1'b1;
      hits++;
      hit_time = sent_time[read_pointer];
      hit_kind = classify_word(head.data, head.k);
      hit_data = head.data;
      head.align_code = 1'b1;
    end

    // Start a burst in this word when the target straddles the word boundary
    burst_ahead = next.burst_words != 0 && rotation != 0;
    rx_current  = decode_word(head, burst_ahead, int'(next.burst_words));
    if (burst_ahead) line[read_pointer+1'b1].burst_words = '0;
    last_read_align = clean_align(head);
    read_pointer++;
  endfunction

  // Lock, rotate and drive the receive port
  function automatic void present();
    logic [2*WORD_BITS-1:0] data_pair;
    logic [2*WORD_BYTES-1:0] k_pair;
    logic [2*WORD_BYTES-1:0] cv_pair;
    logic [2*WORD_BYTES-1:0] mark_pair;
    logic [WORD_BITS-1:0] data;
    logic [WORD_BYTES-1:0] k;
    logic [WORD_BYTES-1:0] cv;
    logic [WORD_BYTES-1:0] mark;

    // Follow signal and lock
    if (!rx_previous.present || i_rx_pd || dead_on) begin
      locked = 1'b0;
      lock_wait = LOCK_CYCLES;
    end else if (!locked) begin
      if (lock_wait > 0) begin
        lock_wait--;
      end else begin
        locked = 1'b1;
        rotation = draw_below(WORD_BYTES);
        if (fixed_rotation >= 0) rotation = fixed_rotation;
        rx_rd_known = 1'b0;
        stats.locks_acquired++;
      end
    end

    // Rotate across the word boundary
    data_pair = {rx_current.data, rx_previous.data} >> (rotation * BYTE_BITS);
    k_pair = {rx_current.k, rx_previous.k} >> rotation;
    cv_pair = {rx_current.cv, rx_previous.cv} >> rotation;
    mark_pair = {rx_current.mark, rx_previous.mark} >> rotation;
    data = data_pair[WORD_BITS-1:0];
    k = k_pair[WORD_BYTES-1:0];
    cv = cv_pair[WORD_BYTES-1:0];
    mark = mark_pair[WORD_BYTES-1:0];
    if (damage_pending && mark != '0) begin
      damage_pending = 1'b0;
      damage_report  = 1'b1;
    end

    if (stuck_on) begin
      stats.stuck_cycles++;
      out_cv  = '0;
      out_lol = 1'b0;
    end else if (!locked) begin
      out_data = draw();
      out_k = 4'(draw());
      out_cv = 4'(draw());
      out_lol = 1'b1;
    end else begin
      stats.cv_bytes += longint'($countones(cv));
      out_data = data;
      out_k = k;
      out_cv = cv;
      out_lol = 1'b0;

      // Freeze from this word on, so the port repeats it with its K flags
      if (freeze_armed && cv == '0 && k == freeze_k && (data & freeze_mask) == freeze_value) begin
        freeze_armed = 1'b0;
        stuck_on = 1'b1;
        frozen = 1'b1;
        frozen_data = data;
        frozen_k = k;
        frozen_time = $realtime;
      end
    end
  endfunction

  always @(posedge i_clk) begin
    if (!started) start();
    cycle++;

    // Report a damaged word seen on the port since the last edge
    if (damage_report) begin
      damage_report = 1'b0;
      damage_cycle  = cycle;
      damage_time   = $realtime;
      damage_seen   = 1'b1;
    end

    rx_previous = rx_current;
    transmit();
    receive();
    present();
    o_rx_data <= out_data;
    o_rx_k <= out_k;
    o_rx_cv <= out_cv;
    o_rx_lol <= out_lol;
  end

  // Latency must leave room for the elastic buffer
  initial begin
    assert (LATENCY >= 4)
    else $fatal(1, "%m: LATENCY %0d below 4", LATENCY);
    assert (SKEW <= MAX_SKEW)
    else $fatal(1, "%m: SKEW %0d above MAX_SKEW %0d", SKEW, MAX_SKEW);
  end

endmodule
