// Ledger-MLI lane layer

module ldg_lane
  import ldg_pkg::*;
#(
    parameter int LANE_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY
    output logic [WORD_BITS-1:0] o_phy_tx_data,
    output logic [BYTES_PER_WORD-1:0] o_phy_tx_k,
    output logic o_phy_tx_quiet,
    output logic o_phy_pd,
    input logic [WORD_BITS-1:0] i_phy_rx_data,
    input logic [BYTES_PER_WORD-1:0] i_phy_rx_k,
    input logic [BYTES_PER_WORD-1:0] i_phy_rx_cv,
    input logic i_phy_rx_lol,

    // Role and configuration
    input logic [1:0] i_role,
    input logic [1:0] i_dir,
    input logic i_standby,
    input logic [7:0] i_align_interval,
    input logic [15:0] i_error_window,
    input logic [7:0] i_error_threshold,
    input logic [11:0] i_quiet_time,

    // Multi-lane layer
    input logic [WORD_BITS-1:0] i_tx_word,
    input logic [BYTES_PER_WORD-1:0] i_tx_k,
    output logic o_rx_valid,
    output logic [WORD_BITS-1:0] o_rx_word,
    output logic [BYTES_PER_WORD-1:0] o_rx_k,
    output logic o_rx_damaged,

    // Status and events
    output logic [2:0] o_state,
    output logic o_active,
    output logic o_far_link_reset,
    output logic o_rx_error,
    output logic o_disconnect
);

  localparam int BYTE_BITS = 8;
  localparam int ROTATION_BITS = 2;
  localparam int OFFSET_BITS = ROTATION_BITS + 1;
  localparam int RUN_LENGTH = 8;
  localparam int RUN_BITS = $clog2(RUN_LENGTH);
  localparam int TIMER_BITS = 12;
  localparam int INTERVAL_BITS = 8;
  localparam int ALIGN_COUNT_BITS = INTERVAL_BITS + 1;
  localparam int WINDOW_BITS = 16;
  localparam int ERROR_COUNT_BITS = 8;

  // Equal words in a row that mark a stuck lane. A healthy lane sends two at most.
  localparam int STUCK_RUN = 16;
  localparam int RUN_COUNT_BITS = $clog2(STUCK_RUN + 1);

  // Scrambler seed of this lane
  localparam logic [SCRAMBLE_BITS-1:0] LANE_SEED = SCRAMBLE_SEED ^
      {LANE_BITS'(LANE_INDEX), (SCRAMBLE_BITS - LANE_BITS)'(0)};

  // ALIGN word fields
  localparam int ALIGN_SECOND_BIT = 23;
  localparam logic [INTERVAL_BITS:0] ALIGN_PAIR_WORDS = 2;

  // Words allowed past the interval before a pair counts as missing
  localparam logic [ALIGN_COUNT_BITS-1:0] ALIGN_SLACK = 4;

  // A missing pair moves the reference to where it should have started, which
  // leaves the current word at offset 2, so the next word is at offset 3.
  localparam logic [ALIGN_COUNT_BITS-1:0] ALIGN_RESTART = 3;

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

  function automatic word_t init_word(init_step_e step, logic alternate, logic link_reset);
    logic [BYTE_BITS-1:0] step_byte;
    logic [BYTE_BITS-1:0] lane_byte;
    step_byte = {4'b0000, alternate, link_reset, step};
    lane_byte = BYTE_BITS'(LANE_NUMBER);
    return seal_control(CODE_IDLE_INIT, step_byte, lane_byte);
  endfunction

  // Mask of one word, 32 steps of the scrambler from a state
  function automatic word_t scramble_mask(logic [SCRAMBLE_BITS-1:0] state);
    logic [SCRAMBLE_BITS-1:0] value;
    word_t mask;
    value = state;
    for (int step = 0; step < WORD_BITS; step++) begin
      mask[step] = value[SCRAMBLE_BITS-1] ^ value[SCRAMBLE_TAP];
      value = {value[SCRAMBLE_BITS-2:0], mask[step]};
    end
    return mask;
  endfunction

  // State after those 32 steps
  function automatic logic [SCRAMBLE_BITS-1:0] scramble_next(logic [SCRAMBLE_BITS-1:0] state);
    logic [SCRAMBLE_BITS-1:0] value;
    value = state;
    for (int step = 0; step < WORD_BITS; step++) begin
      value = {value[SCRAMBLE_BITS-2:0], value[SCRAMBLE_BITS-1] ^ value[SCRAMBLE_TAP]};
    end
    return value;
  endfunction

  lane_state_e state_r;
  lane_state_e state_nxt;
  logic role_on;
  logic init_phase;

  // Direction in use while ACTIVE
  logic [1:0] live_dir_r;
  logic tx_unused;
  logic rx_unused;
  logic wake;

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

  // ALIGN pair tracking
  logic align_armed_r;
  logic align_last_r;
  logic align_missed_r;
  logic [ALIGN_COUNT_BITS-1:0] align_count_r;
  logic [ALIGN_COUNT_BITS-1:0] align_limit;
  logic pair_start;
  logic pair_missing;
  logic stuck_lane;

  // Repeats and runs of equal words
  word_t last_data_r;
  kflags_t last_k_r;
  kflags_t last_cv_r;
  logic same_word;
  logic repeat_error;
  logic [RUN_COUNT_BITS-1:0] same_run_r;
  logic [RUN_COUNT_BITS-1:0] same_run;
  logic stuck_run;

  // Descrambler and its restart after each ALIGN run
  logic [SCRAMBLE_BITS-1:0] rx_scramble_r;
  logic [SCRAMBLE_BITS-1:0] rx_scramble_from;
  logic rx_run_r;
  logic rx_run_second_r;
  logic rx_slot_r;
  logic [ALIGN_COUNT_BITS-1:0] rx_since_r;
  logic rx_slot;
  logic rx_restart;
  word_t rx_mask;
  word_t rx_plain;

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

  // Handshake
  logic [RUN_BITS-1:0] run_count_r;
  logic run_qualifies;
  logic run_done;
  logic [TIMER_BITS-1:0] state_cycles_r;
  logic init_timeout;
  logic quiet_done;
  logic link_reset_flag_r;
  logic far_reset_seen_r;
  logic far_reset_hit;
  logic far_link_reset_r;

  // Error window
  logic [WINDOW_BITS-1:0] window_cycles_r;
  logic [ERROR_COUNT_BITS-1:0] window_errors_r;
  logic [ERROR_COUNT_BITS:0] error_total;
  logic window_end;
  logic over_threshold;
  logic far_restart;
  logic disconnect;
  logic disconnect_r;

  // Transmitter
  word_t tx_data_nxt;
  kflags_t tx_k_nxt;
  logic tx_quiet_nxt;
  logic alternate_r;
  logic tx_comma;
  logic tx_align;
  logic [SCRAMBLE_BITS-1:0] tx_scramble_r;
  word_t tx_mask;
  word_t tx_line;
  word_t tx_data_r;
  kflags_t tx_k_r;
  logic tx_quiet_r;
  logic pd_r;

  assign role_on = (i_role == ROLE_ACTIVE) || (i_role == ROLE_HOT);
  assign init_phase = (state_r == LANE_STANDBY) || (state_r == LANE_INIT1) ||
      (state_r == LANE_INIT2) || (state_r == LANE_INIT3);

  // Narrow the direction in ACTIVE, and wake when a quiet direction is wanted
  // again. A woken lane goes through QUIET so that the far end restarts too.
  assign tx_unused = (state_r == LANE_ACTIVE) && (live_dir_r == DIR_IN);
  assign rx_unused = (state_r == LANE_ACTIVE) && (live_dir_r == DIR_OUT);
  assign wake = (live_dir_r != DIR_BOTH) && (i_dir != live_dir_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_dir_r <= DIR_BOTH;
    end else if ((state_nxt != LANE_ACTIVE) || (state_r != LANE_ACTIVE)) begin
      live_dir_r <= DIR_BOTH;
    end else if (live_dir_r == DIR_BOTH) begin
      live_dir_r <= i_dir;
    end
  end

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
    end else if (((state_r != LANE_ACTIVE) || rx_unused) && (|comma_at)) begin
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
      K28_5, K28_1, K27_7, K29_7, K28_0, K28_2, K28_3, K28_4, K28_6, K23_7: known_code = 1'b1;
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
  assign valid_nxt = (state_nxt == LANE_ACTIVE) && !in_lol_r;
  assign word_nxt = valid_nxt && !rx_unused;

  // Check for missing ALIGN pairs
  assign align_limit = ALIGN_COUNT_BITS'(i_align_interval) + ALIGN_SLACK;
  assign pair_start = align_good && !align_last_r;
  assign pair_missing = word_nxt && align_armed_r && !pair_start && (align_count_r >= align_limit);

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

  // Restart the descrambler where the sender restarted after an ALIGN run. A
  // damaged word after a first ALIGN word stands in for the second, and a run
  // lost to a burst is placed where it was due.
  assign rx_slot = rx_run_r && !rx_run_second_r && word_error;
  assign rx_restart = !align_good && (rx_slot_r || (rx_run_r && !rx_slot) ||
      (!rx_run_r && (rx_since_r == ALIGN_COUNT_BITS'(i_align_interval) + ALIGN_PAIR_WORDS)));
  assign rx_scramble_from = rx_restart ? LANE_SEED : rx_scramble_r;
  assign rx_mask = scramble_mask(rx_scramble_from);
  assign rx_plain = (aligned_k == K_DATA) ? aligned_data ^ rx_mask : aligned_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_scramble_r   <= LANE_SEED;
      rx_run_r        <= 1'b0;
      rx_run_second_r <= 1'b0;
      rx_slot_r       <= 1'b0;
      rx_since_r      <= '0;
    end else if (align_good) begin
      rx_run_r        <= 1'b1;
      rx_run_second_r <= aligned_data[ALIGN_SECOND_BIT];
      rx_slot_r       <= 1'b0;
    end else begin
      rx_scramble_r <= scramble_next(rx_scramble_from);
      rx_run_r      <= 1'b0;
      rx_slot_r     <= rx_slot;
      if (rx_restart) begin
        rx_since_r <= ALIGN_COUNT_BITS'(1);
      end else if (rx_since_r != '1) begin
        rx_since_r <= rx_since_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_armed_r  <= 1'b0;
      align_last_r   <= 1'b0;
      align_missed_r <= 1'b0;
      align_count_r  <= '0;
    end else if (state_nxt != LANE_ACTIVE) begin
      align_armed_r  <= 1'b0;
      align_last_r   <= 1'b0;
      align_missed_r <= 1'b0;
      align_count_r  <= '0;
    end else if (word_nxt) begin
      align_last_r <= align_good;
      if (pair_start) begin
        align_armed_r  <= 1'b1;
        align_missed_r <= 1'b0;
        align_count_r  <= ALIGN_COUNT_BITS'(1);
      end else if (pair_missing) begin
        align_missed_r <= 1'b1;
        align_count_r  <= ALIGN_RESTART;
      end else if (align_armed_r) begin
        align_count_r <= align_count_r + 1'b1;
      end
    end
  end

  // Present the word to the multi-lane layer
  always_ff @(posedge i_clk) begin
    rx_word_r <= rx_plain;
    rx_k_r    <= aligned_k;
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

  // Count good words for the INIT handshake
  always_comb begin
    unique case (state_r)
      LANE_INIT1: run_qualifies = cls_init_good_r;
      LANE_INIT2: run_qualifies = cls_init_good_r && (cls_init_step_r != INIT_1);
      LANE_INIT3: run_qualifies = (cls_init_good_r && (cls_init_step_r == INIT_3)) || cls_word_ok_r;
      default: run_qualifies = 1'b0;
    endcase
  end

  assign run_done = run_qualifies && (run_count_r == RUN_BITS'(RUN_LENGTH - 1));
  assign init_timeout = (state_cycles_r == '1);
  assign quiet_done = ({1'b0, state_cycles_r} + 1'b1) >= {1'b0, i_quiet_time};

  // Count lane errors in windows from ACTIVE entry
  assign window_end = ({1'b0, window_cycles_r} + 1'b1) >= {1'b0, i_error_window};
  assign error_total = {1'b0, window_errors_r} + (ERROR_COUNT_BITS + 1)'(rx_damaged_r);
  assign over_threshold = rx_damaged_r && (error_total > {1'b0, i_error_threshold});
  // A good INIT1 or INIT2 word in ACTIVE means the far end has restarted its handshake
  assign far_restart = cls_init_good_r && (cls_init_step_r inside {INIT_1, INIT_2});
  assign disconnect = (cls_lol_r && !rx_unused) || stuck_r || over_threshold || far_restart;

  // Choose the next lane state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      LANE_OFF: begin
        state_nxt = i_standby ? LANE_STANDBY : LANE_INIT1;
      end
      LANE_STANDBY: begin
        if (cls_init_good_r) begin
          state_nxt = LANE_INIT1;
        end
      end
      LANE_INIT1: begin
        if (run_done) begin
          state_nxt = LANE_INIT2;
        end
      end
      LANE_INIT2: begin
        if (run_done) begin
          state_nxt = LANE_INIT3;
        end else if (cls_lol_r || init_timeout) begin
          state_nxt = LANE_INIT1;
        end
      end
      LANE_INIT3: begin
        if (run_done) begin
          state_nxt = LANE_ACTIVE;
        end else if (cls_lol_r || init_timeout) begin
          state_nxt = LANE_INIT1;
        end
      end
      LANE_ACTIVE: begin
        if (disconnect || wake) begin
          state_nxt = LANE_QUIET;
        end
      end
      LANE_QUIET: begin
        // Only the quiet period after a reset may end in STANDBY. After a
        // disconnect both ends restart, so neither can wait for the other.
        if (quiet_done) begin
          state_nxt = (link_reset_flag_r && i_standby) ? LANE_STANDBY : LANE_INIT1;
        end
      end
      default: begin
        state_nxt = LANE_OFF;
      end
    endcase

    if (!role_on) begin
      state_nxt = LANE_OFF;
    end
  end

  // Start from QUIET after a reset, so that a far end still in ACTIVE loses lock
  // and reinitializes too
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= LANE_QUIET;
      state_cycles_r <= '0;
      run_count_r    <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_nxt != state_r) begin
        state_cycles_r <= '0;
        run_count_r    <= '0;
      end else begin
        if (!init_timeout) begin
          state_cycles_r <= state_cycles_r + 1'b1;
        end
        run_count_r <= run_qualifies ? run_count_r + 1'b1 : '0;
      end
    end
  end

  // Advance the error window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_cycles_r <= '0;
      window_errors_r <= '0;
    end else if (state_r != LANE_ACTIVE) begin
      window_cycles_r <= '0;
      window_errors_r <= '0;
    end else if (window_end) begin
      window_cycles_r <= '0;
      window_errors_r <= '0;
    end else begin
      window_cycles_r <= window_cycles_r + 1'b1;
      window_errors_r <= error_total[ERROR_COUNT_BITS-1:0];
    end
  end

  // Track the link-reset flags
  assign far_reset_hit = init_phase && cls_init_good_r && cls_link_reset_r && !far_reset_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_reset_flag_r <= 1'b1;
      far_reset_seen_r  <= 1'b0;
      far_link_reset_r  <= 1'b0;
      disconnect_r      <= 1'b0;
    end else begin
      if (state_nxt == LANE_ACTIVE) begin
        link_reset_flag_r <= 1'b0;
      end
      far_reset_seen_r <= init_phase && (far_reset_seen_r || far_reset_hit);
      far_link_reset_r <= far_reset_hit;
      disconnect_r     <= (state_r == LANE_ACTIVE) && disconnect && role_on;
    end
  end

  // Select the transmit word
  always_comb begin
    tx_data_nxt  = WORD_IDLE;
    tx_k_nxt     = K_CONTROL;
    tx_quiet_nxt = 1'b0;
    unique case (state_r)
      LANE_INIT1: tx_data_nxt = init_word(INIT_1, alternate_r, link_reset_flag_r);
      LANE_INIT2: tx_data_nxt = init_word(INIT_2, alternate_r, link_reset_flag_r);
      LANE_INIT3: tx_data_nxt = init_word(INIT_3, alternate_r, link_reset_flag_r);
      LANE_ACTIVE: begin
        tx_data_nxt  = i_tx_word;
        tx_k_nxt     = i_tx_k;
        tx_quiet_nxt = tx_unused;
      end
      default:    tx_quiet_nxt = 1'b1;
    endcase

    // Alternate IDLE from the multi-lane layer
    if ((state_r == LANE_ACTIVE) && (i_tx_k == K_CONTROL) && (i_tx_word[7:0] == K28_5)) begin
      tx_data_nxt[ALTERNATE_BIT] = alternate_r;
    end
  end

  // Scramble data words, restarting after each ALIGN run
  assign tx_mask  = scramble_mask(tx_scramble_r);
  assign tx_comma = (tx_k_nxt == K_CONTROL) && (tx_data_nxt[7:0] == K28_5);
  assign tx_align = tx_k_nxt[0] && (tx_data_nxt[7:0] == K28_1);
  assign tx_line  = (tx_k_nxt == K_DATA) ? tx_data_nxt ^ tx_mask : tx_data_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alternate_r   <= 1'b0;
      tx_scramble_r <= LANE_SEED;
    end else if (tx_align) begin
      tx_scramble_r <= LANE_SEED;
    end else if (!tx_quiet_nxt) begin
      if (tx_comma) begin
        alternate_r <= !alternate_r;
      end
      tx_scramble_r <= scramble_next(tx_scramble_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_data_r  <= WORD_IDLE;
      tx_k_r     <= K_CONTROL;
      tx_quiet_r <= 1'b1;
      pd_r       <= 1'b0;
    end else begin
      tx_data_r  <= tx_line;
      tx_k_r     <= tx_k_nxt;
      tx_quiet_r <= tx_quiet_nxt;
      pd_r       <= (state_r == LANE_OFF);
    end
  end

  // Drive the outputs
  assign o_phy_tx_data = tx_data_r;
  assign o_phy_tx_k = tx_k_r;
  assign o_phy_tx_quiet = tx_quiet_r;
  assign o_phy_pd = pd_r;
  assign o_rx_valid = rx_valid_r;
  assign o_rx_word = rx_word_r;
  assign o_rx_k = rx_k_r;
  assign o_rx_damaged = rx_damaged_r;
  assign o_state = state_r;
  assign o_active = (state_r == LANE_ACTIVE);
  assign o_far_link_reset = far_link_reset_r;
  assign o_rx_error = rx_damaged_r;
  assign o_disconnect = disconnect_r;

`ifndef SYNTHESIS
  // Assertions
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LANE_OFF, LANE_STANDBY, LANE_INIT1, LANE_INIT2, LANE_INIT3, LANE_ACTIVE,
                      LANE_QUIET})
  else $error("lane state out of range");

  a_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LANE_OFF, LANE_STANDBY, LANE_QUIET} |=> o_phy_tx_quiet)
  else $error("transmitter not quiet in OFF, STANDBY or QUIET");

  a_send_when_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LANE_INIT1, LANE_INIT2, LANE_INIT3} || (state_r == LANE_ACTIVE && !tx_unused)
      |=> !o_phy_tx_quiet)
  else $error("transmitter quiet in an INIT state or ACTIVE");

  a_one_way_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_dir_r != DIR_BOTH) |-> (state_r == LANE_ACTIVE))
  else $error("one-way direction outside ACTIVE");

  a_unused_rx_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_unused |=> !o_rx_valid && !o_rx_error)
  else $error("unused receiver reported a word or an error");

  a_pd_only_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == LANE_OFF) |=> o_phy_pd)
  else $error("PHY not powered down in OFF");

  a_pd_not_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != LANE_OFF) |=> !o_phy_pd)
  else $error("PHY powered down outside OFF");

  a_role_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !role_on |=> (state_r == LANE_OFF))
  else $error("cold spare or off role did not turn the lane off");

  a_rx_valid_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_valid |-> (state_r == LANE_ACTIVE))
  else $error("word presented outside ACTIVE");

  a_damaged_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_damaged |-> o_rx_valid)
  else $error("damage flag without a word");

  a_disconnect_from_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disconnect |-> (state_r inside {LANE_QUIET, LANE_OFF}) && ($past(
      state_r
  ) == LANE_ACTIVE))
  else $error("disconnect pulse without leaving ACTIVE");

  a_lol_disconnects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LANE_ACTIVE) && cls_lol_r && !rx_unused && role_on |=> o_disconnect)
  else $error("loss of lock in ACTIVE did not disconnect");

  a_flag_cleared_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LANE_ACTIVE) |-> !link_reset_flag_r)
  else $error("link-reset flag still set in ACTIVE");

  a_far_reset_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_far_link_reset |=> !o_far_link_reset)
  else $error("far-end link reset pulse longer than a cycle");

  a_repeat_damaged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_nxt && repeat_error |=> o_rx_damaged)
  else $error("repeated control word not marked damaged");

  a_control_no_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tx_quiet_nxt && (tx_k_nxt == K_CONTROL) && !tx_align && !tx_quiet_r &&
      (tx_k_r == K_CONTROL) |-> (tx_line != tx_data_r))
  else $error("control word other than ALIGN sent twice in a row");

  a_comma_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tx_quiet_nxt && tx_comma |-> (tx_line[ALTERNATE_BIT] == alternate_r))
  else $error("K28.5 word without its alternation bit");

  a_scramble_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tx_scramble_r != '0) && (rx_scramble_r != '0))
  else $error("scrambler state reached zero");

  // A constant payload never sends the same word twice in a row
  a_mask_changes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_mask != scramble_mask(
      scramble_next(tx_scramble_r)
  ))
  else $error("scrambler mask repeated");

  a_stuck_run_disconnects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stuck_r && role_on && (state_r == LANE_ACTIVE) |=> o_disconnect)
  else $error("run of equal words did not disconnect");

  a_align_armed_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_armed_r |-> (state_r == LANE_ACTIVE))
  else $error("ALIGN check armed outside ACTIVE");
`endif

endmodule
