// Ledger-MLI lane receive word path

module ldg_lane_rx
  import ldg_pkg::*;
#(
    parameter int LANE_INDEX = 0,
    parameter logic [SCRAMBLE_BITS-1:0] SEED = SCRAMBLE_SEED
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY
    input logic [WORD_BITS-1:0] i_phy_rx_data,
    input logic [BYTES_PER_WORD-1:0] i_phy_rx_k,
    input logic [BYTES_PER_WORD-1:0] i_phy_rx_cv,
    input logic i_phy_rx_lol,

    // Lane state and configuration
    input logic i_active,
    input logic i_active_next,
    input logic i_rx_unused,

    // ALIGN interval by lane-set tag
    input logic [7:0] i_rx_interval,
    input logic i_rx_new_valid,
    input logic [3:0] i_rx_tag_new,
    input logic [7:0] i_rx_interval_new,

    // Multi-lane layer
    output logic o_rx_valid,
    output logic [WORD_BITS-1:0] o_rx_word,
    output logic [BYTES_PER_WORD-1:0] o_rx_k,
    output logic o_rx_damaged,

    // Word classes for the handshake and the disconnect rules
    output logic o_lol,
    output logic o_init_good,
    output init_step_e o_init_step,
    output logic o_init_link_reset,
    output logic o_word_ok,
    output logic o_stuck
);

  localparam int BYTE_BITS = 8;
  localparam int ROTATION_BITS = 2;
  localparam int OFFSET_BITS = ROTATION_BITS + 1;
  localparam int INTERVAL_BITS = 8;
  localparam int TAG_BITS = 4;
  localparam int ALIGN_COUNT_BITS = INTERVAL_BITS + 1;
  localparam int ADVANCE_BITS = 2;

  // Equal words in a row that mark a stuck lane. A healthy lane sends two at most.
  localparam int STUCK_RUN = 16;
  localparam int RUN_COUNT_BITS = $clog2(STUCK_RUN + 1);

  // ALIGN word fields
  localparam int ALIGN_TAG_LSB = 16;

  // Words of an ALIGN pair
  localparam logic [ALIGN_COUNT_BITS-1:0] PAIR_WORDS = 2;

  localparam logic [LANE_BITS-1:0] LANE_NUMBER = LANE_BITS'(LANE_INDEX);

  // INIT word fields
  typedef struct packed {
    logic [BYTE_BITS-1:0] crc;
    logic [BYTE_BITS-LANE_BITS-1:0] reserved2;
    logic [LANE_BITS-1:0] lane;
    logic [3:0] reserved1;
    logic alternate;
    logic link_reset;
    init_step_e step;
    logic [BYTE_BITS-1:0] code;
  } init_word_t;

  // Input stage
  word_t in_data_r;
  kflags_t in_k_r;
  kflags_t in_cv_r;
  logic in_lol_r;
  logic [WORD_BITS-1:BYTE_BITS] hist_data_r;
  logic [BYTES_PER_WORD-1:1] hist_k_r;
  logic [BYTES_PER_WORD-1:1] hist_cv_r;

  // Comma alignment
  logic [BYTES_PER_WORD-1:0] comma_at;
  logic [ROTATION_BITS-1:0] comma_position;
  logic [ROTATION_BITS-1:0] rotation_r;
  logic [ROTATION_BITS-1:0] rotation_nxt;
  logic [2*WORD_BITS-1:0] window_data;
  logic [2*BYTES_PER_WORD-1:0] window_k;
  logic [2*BYTES_PER_WORD-1:0] window_cv;
  logic [OFFSET_BITS-1:0] window_offset;
  word_t aligned_data;
  kflags_t aligned_k;
  kflags_t aligned_cv;

  // Word checks
  // A received INIT word may carry either alternation bit
  /* verilator lint_off UNUSEDSIGNAL */
  init_word_t aligned_init;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BYTE_BITS-1:0] aligned_code;
  logic known_code;
  logic crc_good;
  logic comma_code;
  logic align_code;
  logic idle_word;
  logic init_shape;
  logic word_error;
  logic align_good;
  logic init_good;
  logic valid_nxt;
  logic word_nxt;

  // ALIGN words
  logic align_second;
  logic align_switch;
  logic [TAG_BITS-1:0] align_tag;
  logic regular_good;
  logic switch_good;

  // ALIGN slots and seed loads
  logic damaged_word;
  logic damaged_last_r;
  logic lost_first;
  logic regular_second;
  logic switch_second;
  logic regular_slot;
  logic switch_slot;
  logic slot;
  logic run_end;
  logic missing_end;
  logic load;
  logic regular_run_r;
  logic run_good_r;
  logic first_slot_r;
  logic first_switch_r;
  logic switch_first_last_r;
  logic switch_second_last_r;
  logic [ADVANCE_BITS-1:0] advance;
  logic [ALIGN_COUNT_BITS-1:0] number;
  logic [ALIGN_COUNT_BITS:0] number_nxt;
  logic [ALIGN_COUNT_BITS-1:0] since_r;
  logic synced_r;
  logic align_armed_r;
  logic align_missed_r;
  logic pair_missing;
  logic stuck_lane;

  // Interval of the newest tag seen, and of the gap in progress
  logic [TAG_BITS-1:0] seen_tag_r;
  logic [INTERVAL_BITS-1:0] seen_interval_r;
  logic seen_valid_r;
  logic [INTERVAL_BITS-1:0] tag_interval;
  logic [INTERVAL_BITS-1:0] gap_interval_r;

  // Repeats and runs of equal words
  word_t last_data_r;
  kflags_t last_k_r;
  kflags_t last_cv_r;
  logic same_word;
  logic repeat_error;
  logic [RUN_COUNT_BITS-1:0] same_run_r;
  logic [RUN_COUNT_BITS-1:0] same_run;
  logic stuck_run;

  // Descrambler
  logic [SCRAMBLE_BITS-1:0] rx_scramble_r;
  logic [SCRAMBLE_BITS-1:0] rx_scramble_from;
  logic [SCRAMBLE_BITS-1:0] rx_scramble_once;
  logic [SCRAMBLE_BITS-1:0] rx_scramble_twice;
  word_t rx_mask;
  word_t rx_plain;
  word_t rx_word_nxt;
  kflags_t rx_k_nxt;

  // Receive outputs and classification
  logic rx_valid_r;
  word_t rx_word_r;
  kflags_t rx_k_r;
  logic rx_damaged_r;
  logic stuck_r;
  logic cls_lol_r;
  logic cls_init_good_r;
  init_step_e cls_init_step_r;
  logic cls_link_reset_r;
  logic cls_word_ok_r;

  // Register the PHY word and keep one word of history
  always_ff @(posedge i_clk) begin
    in_data_r   <= i_phy_rx_data;
    hist_data_r <= in_data_r[WORD_BITS-1:BYTE_BITS];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_k_r    <= '0;
      in_cv_r   <= '0;
      in_lol_r  <= 1'b1;
      hist_k_r  <= '0;
      hist_cv_r <= '0;
    end else begin
      in_k_r    <= i_phy_rx_k;
      in_cv_r   <= i_phy_rx_cv;
      in_lol_r  <= i_phy_rx_lol;
      hist_k_r  <= in_k_r[BYTES_PER_WORD-1:1];
      hist_cv_r <= in_cv_r[BYTES_PER_WORD-1:1];
    end
  end

  // Find a comma in any byte, lowest byte first
  always_comb begin
    comma_position = '0;
    for (int b = BYTES_PER_WORD - 1; b >= 0; b--) begin
      comma_at[b] = in_k_r[b] && !in_cv_r[b] &&
          ((in_data_r[b*BYTE_BITS+:BYTE_BITS] == K28_5) ||
           (in_data_r[b*BYTE_BITS+:BYTE_BITS] == K28_1));
      if (comma_at[b]) begin
        comma_position = ROTATION_BITS'(b);
      end
    end
  end

  // Track the comma position outside ACTIVE and keep it in ACTIVE
  always_comb begin
    rotation_nxt = rotation_r;
    if (in_lol_r) begin
      rotation_nxt = '0;
    end else if ((!i_active || i_rx_unused) && (|comma_at)) begin
      rotation_nxt = comma_position;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_r <= '0;
    end else begin
      rotation_r <= rotation_nxt;
    end
  end

  // Rotate bytes so the comma lands in byte 0. Byte 0 of the previous word
  // never reaches the aligned word, so it is not kept.
  assign window_data = {in_data_r, hist_data_r, BYTE_BITS'(0)};
  assign window_k = {in_k_r, hist_k_r, 1'b0};
  assign window_cv = {in_cv_r, hist_cv_r, 1'b0};
  assign window_offset = (rotation_r == '0) ? OFFSET_BITS'(BYTES_PER_WORD) :
      OFFSET_BITS'(rotation_r);
  assign aligned_data = window_data[window_offset*BYTE_BITS+:WORD_BITS];
  assign aligned_k = window_k[window_offset+:BYTES_PER_WORD];
  assign aligned_cv = window_cv[window_offset+:BYTES_PER_WORD];

  // Classify the aligned word
  assign aligned_init = init_word_t'(aligned_data);
  assign aligned_code = aligned_init.code;
  assign crc_good = (crc8_word(aligned_data) == aligned_init.crc);
  assign comma_code = aligned_k[0] && (aligned_code == K28_5);
  assign align_code = aligned_k[0] && (aligned_code == K28_1);
  assign idle_word = (aligned_k == K_CONTROL) &&
      ((aligned_data == WORD_IDLE) || (aligned_data == WORD_IDLE_ALTERNATE));

  always_comb begin
    unique case (aligned_code)
      K28_5, K28_1, K27_7, K29_7, K28_0, K28_2, K28_3, K28_4, K28_6, K23_7, K30_7:
      known_code = 1'b1;
      default: known_code = 1'b0;
    endcase
  end

  assign init_shape = comma_code && crc_good && (aligned_init.step != INIT_NONE) &&
      (aligned_init.reserved1 == '0) && (aligned_init.reserved2 == '0);

  assign word_error = (|aligned_cv) || (|aligned_k[BYTES_PER_WORD-1:1]) ||
      (aligned_k[0] && !known_code) || (comma_code && !idle_word && !init_shape) ||
      (align_code && !crc_good);

  assign align_good = align_code && !word_error;
  assign init_good = init_shape && !word_error && (aligned_init.lane == LANE_NUMBER);

  // Compare with the word of the cycle before
  // The transmitter never sends a control word other than IDLE and ALIGN twice
  // in a row on one lane, so such a repeat is damaged and never decoded.
  assign same_word = (aligned_data == last_data_r) && (aligned_k == last_k_r) &&
      (aligned_cv == last_cv_r);
  assign repeat_error = same_word && !word_error && (aligned_k == K_CONTROL) && !comma_code &&
      !align_code;

  // Pass a word up in ACTIVE while the PHY is locked. The next state is used so
  // that no word is presented in the cycle after a disconnect.
  assign valid_nxt = i_active_next && !in_lol_r;
  assign word_nxt = valid_nxt && !i_rx_unused;

  // Find a stuck lane by its run of equal words, whatever the word and the ALIGN interval
  assign same_run = same_word ? ((same_run_r == RUN_COUNT_BITS'(STUCK_RUN)) ?
      same_run_r : same_run_r + 1'b1) : RUN_COUNT_BITS'(1);
  assign stuck_run = (same_run == RUN_COUNT_BITS'(STUCK_RUN));
  assign stuck_lane = word_nxt && ((pair_missing && align_missed_r) || stuck_run);

  always_ff @(posedge i_clk) begin
    last_data_r <= aligned_data;
    last_k_r    <= aligned_k;
    last_cv_r   <= aligned_cv;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_run_r <= '0;
    end else if (!word_nxt) begin
      same_run_r <= '0;
    end else begin
      same_run_r <= same_run;
    end
  end

  // Split ALIGN words by kind
  assign align_second = aligned_data[ALIGN_SECOND_BIT];
  assign align_switch = aligned_data[ALIGN_SWITCH_BIT];
  assign align_tag = aligned_data[ALIGN_TAG_LSB+:TAG_BITS];
  assign regular_good = align_good && !align_switch;
  assign switch_good = align_good && align_switch;

  // Take words as ALIGN slots
  // A damaged word stands in for the first word of a regular pair at word P,
  // and for the second word of any pair after its first.
  assign damaged_word = word_error || repeat_error;
  assign lost_first = synced_r && damaged_word && !regular_run_r &&
      (since_r == ALIGN_COUNT_BITS'(gap_interval_r));
  assign regular_second = damaged_word && first_slot_r && !first_switch_r;
  assign switch_second = damaged_word && first_slot_r && first_switch_r;
  assign regular_slot = regular_good || lost_first || regular_second;
  assign switch_slot = switch_good || switch_second;
  assign slot = regular_slot || switch_slot;

  // Load the seed after each regular run, or where the follower of a pair that
  // brought no slot was due
  assign run_end = regular_run_r && !regular_slot;
  assign missing_end = synced_r && !regular_run_r && !regular_slot &&
      ({1'b0, since_r} >= {1'b0, ALIGN_COUNT_BITS'(gap_interval_r)} + {1'b0, PAIR_WORDS});
  assign load = run_end || missing_end;
  assign pair_missing = word_nxt && align_armed_r && ((run_end && !run_good_r) || missing_end);

  // Count the words that the far end sent for each word received
  // The far end steps its scrambler on switching ALIGN words, so a word of a
  // switching pair that the PHY dropped is counted with the word after it, and
  // a repeated one is not counted.
  always_comb begin
    advance = ADVANCE_BITS'(1);
    if (switch_good && !align_second) begin
      if (switch_first_last_r) begin
        advance = '0;
      end
    end else if (switch_good) begin
      if (switch_second_last_r) begin
        advance = '0;
      end else if (!switch_first_last_r && !damaged_last_r) begin
        advance = ADVANCE_BITS'(2);
      end
    end
  end

  assign number = load ? '0 : since_r;
  assign number_nxt = {1'b0, number} + (ALIGN_COUNT_BITS + 1)'(advance);

  // Resolve the interval of a tag on its first ALIGN word
  assign tag_interval = (seen_valid_r && (align_tag == seen_tag_r)) ? seen_interval_r :
      ((i_rx_new_valid && (align_tag == i_rx_tag_new)) ? i_rx_interval_new : i_rx_interval);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regular_run_r        <= 1'b0;
      run_good_r           <= 1'b0;
      first_slot_r         <= 1'b0;
      first_switch_r       <= 1'b0;
      switch_first_last_r  <= 1'b0;
      switch_second_last_r <= 1'b0;
      damaged_last_r       <= 1'b0;
      since_r              <= '0;
    end else begin
      regular_run_r        <= regular_slot;
      run_good_r           <= regular_slot && (regular_good || (regular_run_r && run_good_r));
      first_slot_r         <= (align_good && !align_second) || lost_first;
      first_switch_r       <= switch_good;
      switch_first_last_r  <= switch_good && !align_second;
      switch_second_last_r <= switch_good && align_second;
      damaged_last_r       <= damaged_word;
      since_r              <= number_nxt[ALIGN_COUNT_BITS] ? '1 : number_nxt[ALIGN_COUNT_BITS-1:0];
    end
  end

  // Keep the word numbers from the first regular ALIGN word after lock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r        <= 1'b0;
      seen_valid_r    <= 1'b0;
      seen_tag_r      <= '0;
      seen_interval_r <= '0;
      gap_interval_r  <= '0;
    end else if (in_lol_r) begin
      synced_r     <= 1'b0;
      seen_valid_r <= 1'b0;
    end else begin
      if (align_good) begin
        seen_valid_r    <= 1'b1;
        seen_tag_r      <= align_tag;
        seen_interval_r <= tag_interval;
      end
      if (regular_good) begin
        synced_r <= 1'b1;
      end
      if (load) begin
        gap_interval_r <= seen_interval_r;
      end
    end
  end

  // Descramble from the seed at each load
  // A regular ALIGN slot holds the register, and any other word steps it once
  // for each word that the far end sent.
  assign rx_scramble_from = load ? SEED : rx_scramble_r;
  assign rx_scramble_once = scramble_next(rx_scramble_from);
  assign rx_scramble_twice = scramble_next(rx_scramble_once);
  assign rx_mask = scramble_mask(rx_scramble_from);
  assign rx_plain = (aligned_k == K_DATA) ? aligned_data ^ rx_mask : aligned_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_scramble_r <= SEED;
    end else if (regular_slot) begin
      rx_scramble_r <= rx_scramble_from;
    end else if (advance == ADVANCE_BITS'(1)) begin
      rx_scramble_r <= rx_scramble_once;
    end else if (advance == ADVANCE_BITS'(2)) begin
      rx_scramble_r <= rx_scramble_twice;
    end else begin
      rx_scramble_r <= rx_scramble_from;
    end
  end

  // Track missing pairs in ACTIVE, from the first good ALIGN word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_armed_r  <= 1'b0;
      align_missed_r <= 1'b0;
    end else if (!i_active_next) begin
      align_armed_r  <= 1'b0;
      align_missed_r <= 1'b0;
    end else if (word_nxt) begin
      if (align_good) begin
        align_armed_r  <= 1'b1;
        align_missed_r <= 1'b0;
      end else if (pair_missing) begin
        align_missed_r <= 1'b1;
      end
    end
  end

  // Give the multi-lane layer the K28.1 code in ALIGN slots only
  // Deskew drops every K28.1 word and marks the word after a run, so a damaged
  // word in a slot must read K28.1 and one elsewhere must not, or the lane
  // would shift against the others.
  always_comb begin
    rx_word_nxt = rx_plain;
    rx_k_nxt = aligned_k;
    if (damaged_word && slot) begin
      rx_word_nxt[BYTE_BITS-1:0] = CODE_ALIGN;
      rx_k_nxt = K_CONTROL;
    end else if (damaged_word && align_code) begin
      rx_k_nxt[0] = 1'b0;
    end
  end

  // Present the word to the multi-lane layer
  always_ff @(posedge i_clk) begin
    rx_word_r <= rx_word_nxt;
    rx_k_r    <= rx_k_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r       <= 1'b0;
      rx_damaged_r     <= 1'b0;
      stuck_r          <= 1'b0;
      cls_lol_r        <= 1'b1;
      cls_init_good_r  <= 1'b0;
      cls_init_step_r  <= INIT_NONE;
      cls_link_reset_r <= 1'b0;
      cls_word_ok_r    <= 1'b0;
    end else begin
      rx_valid_r       <= word_nxt;
      rx_damaged_r     <= word_nxt && (word_error || repeat_error || pair_missing);
      stuck_r          <= stuck_lane;
      cls_lol_r        <= in_lol_r;
      cls_init_good_r  <= init_good && !in_lol_r;
      cls_init_step_r  <= aligned_init.step;
      cls_link_reset_r <= aligned_init.link_reset;
      cls_word_ok_r    <= !word_error && !init_shape && !in_lol_r;
    end
  end

  // Drive the outputs
  assign o_rx_valid = rx_valid_r;
  assign o_rx_word = rx_word_r;
  assign o_rx_k = rx_k_r;
  assign o_rx_damaged = rx_damaged_r;
  assign o_lol = cls_lol_r;
  assign o_init_good = cls_init_good_r;
  assign o_init_step = cls_init_step_r;
  assign o_init_link_reset = cls_link_reset_r;
  assign o_word_ok = cls_word_ok_r;
  assign o_stuck = stuck_r;

`ifndef SYNTHESIS
  // Assertions
  a_repeat_damaged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_nxt && repeat_error |=> o_rx_damaged)
  else $error("repeated control word not marked damaged");

  a_scramble_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_scramble_r != '0)
  else $error("descrambler state reached zero");

  a_align_armed_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) align_armed_r |-> i_active)
  else $error("ALIGN check armed outside ACTIVE");

  a_align_code_in_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_valid && o_rx_k[0] && (o_rx_word[BYTE_BITS-1:0] == CODE_ALIGN) |-> $past(
      slot
  ))
  else $error("K28.1 passed up outside an ALIGN slot");

  a_number_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      synced_r && !regular_run_r |-> {1'b0, since_r} <= {1'b0, ALIGN_COUNT_BITS'(gap_interval_r)} +
      (ALIGN_COUNT_BITS + 1)'(PAIR_WORDS + 1))
  else $error("word number past the window of a regular pair");

  a_load_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !regular_slot)
  else $error("seed loaded inside a regular run");
`endif

endmodule
