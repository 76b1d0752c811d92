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
    input logic [7:0] i_rx_interval,
    input logic i_rx_new_valid,
    input logic [3:0] i_rx_tag_new,
    input logic [7:0] i_rx_interval_new,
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
    input logic i_deskew_error,

    // Status and events
    output logic [2:0] o_state,
    output logic o_active,
    output logic o_far_link_reset,
    output logic o_rx_error,
    output logic o_disconnect
);

  localparam int BYTE_BITS = 8;
  localparam int RUN_LENGTH = 8;
  localparam int RUN_BITS = $clog2(RUN_LENGTH);
  localparam int TIMER_BITS = 12;
  localparam int WINDOW_BITS = 16;
  localparam int ERROR_COUNT_BITS = 8;

  // Scrambler seed of this lane
  localparam logic [SCRAMBLE_BITS-1:0] LANE_SEED = SCRAMBLE_SEED ^
      {LANE_BITS'(LANE_INDEX), (SCRAMBLE_BITS - LANE_BITS)'(0)};

  localparam logic [LANE_BITS-1:0] LANE_NUMBER = LANE_BITS'(LANE_INDEX);

  function automatic word_t init_word(init_step_e step, logic alternate, logic link_reset);
    logic [BYTE_BITS-1:0] step_byte;
    logic [BYTE_BITS-1:0] lane_byte;
    step_byte = {4'b0000, alternate, link_reset, step};
    lane_byte = BYTE_BITS'(LANE_NUMBER);
    return seal_control(CODE_IDLE_INIT, step_byte, lane_byte);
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

  // Receive word path
  logic rx_valid;
  logic rx_damaged;
  logic cls_lol;
  logic cls_init_good;
  init_step_e cls_init_step;
  logic cls_link_reset;
  logic cls_word_ok;
  logic stuck;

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
  logic lane_error;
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
  logic tx_regular;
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

  // Check, align and descramble received words
  ldg_lane_rx #(
      .LANE_INDEX(LANE_INDEX),
      .SEED(LANE_SEED)
  ) u_rx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_phy_rx_data(i_phy_rx_data),
      .i_phy_rx_k(i_phy_rx_k),
      .i_phy_rx_cv(i_phy_rx_cv),
      .i_phy_rx_lol(i_phy_rx_lol),
      .i_active(state_r == LANE_ACTIVE),
      .i_active_next(state_nxt == LANE_ACTIVE),
      .i_rx_unused(rx_unused),
      .i_rx_interval(i_rx_interval),
      .i_rx_new_valid(i_rx_new_valid),
      .i_rx_tag_new(i_rx_tag_new),
      .i_rx_interval_new(i_rx_interval_new),
      .o_rx_valid(rx_valid),
      .o_rx_word(o_rx_word),
      .o_rx_k(o_rx_k),
      .o_rx_damaged(rx_damaged),
      .o_lol(cls_lol),
      .o_init_good(cls_init_good),
      .o_init_step(cls_init_step),
      .o_init_link_reset(cls_link_reset),
      .o_word_ok(cls_word_ok),
      .o_stuck(stuck)
  );

  // Count good words for the INIT handshake
  always_comb begin
    unique case (state_r)
      LANE_INIT1: run_qualifies = cls_init_good;
      LANE_INIT2: run_qualifies = cls_init_good && (cls_init_step != INIT_1);
      LANE_INIT3: run_qualifies = (cls_init_good && (cls_init_step == INIT_3)) || cls_word_ok;
      default: run_qualifies = 1'b0;
    endcase
  end

  assign run_done = run_qualifies && (run_count_r == RUN_BITS'(RUN_LENGTH - 1));
  assign init_timeout = (state_cycles_r == '1);
  assign quiet_done = ({1'b0, state_cycles_r} + 1'b1) >= {1'b0, i_quiet_time};

  // Count lane errors in windows from ACTIVE entry
  // Deskew raises its own lane error only in a cycle without a damaged word of
  // this lane, so each cycle adds one error at most, as RX_ERROR counts them.
  assign window_end = ({1'b0, window_cycles_r} + 1'b1) >= {1'b0, i_error_window};
  assign lane_error = rx_damaged || (i_deskew_error && !rx_unused);
  assign error_total = {1'b0, window_errors_r} + (ERROR_COUNT_BITS + 1)'(lane_error);
  assign over_threshold = lane_error && (error_total > {1'b0, i_error_threshold});
  // A good INIT1 or INIT2 word in ACTIVE means the far end has restarted its handshake
  assign far_restart = cls_init_good && (cls_init_step inside {INIT_1, INIT_2});
  assign disconnect = (cls_lol && !rx_unused) || stuck || over_threshold || far_restart;

  // Choose the next lane state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      LANE_OFF: begin
        state_nxt = i_standby ? LANE_STANDBY : LANE_INIT1;
      end
      LANE_STANDBY: begin
        if (cls_init_good) begin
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
        end else if (cls_lol || init_timeout) begin
          state_nxt = LANE_INIT1;
        end
      end
      LANE_INIT3: begin
        if (run_done) begin
          state_nxt = LANE_ACTIVE;
        end else if (cls_lol || init_timeout) begin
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
  assign far_reset_hit = init_phase && cls_init_good && cls_link_reset && !far_reset_seen_r;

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

  // Scramble data words, restarting after each regular ALIGN run
  // Switching ALIGN words step the register like any other word, so the far
  // end stays in step when it cannot read them.
  assign tx_mask = scramble_mask(tx_scramble_r);
  assign tx_comma = (tx_k_nxt == K_CONTROL) && (tx_data_nxt[7:0] == K28_5);
  assign tx_align = tx_k_nxt[0] && (tx_data_nxt[7:0] == K28_1);
  assign tx_regular = tx_align && !tx_data_nxt[ALIGN_SWITCH_BIT];
  assign tx_line = (tx_k_nxt == K_DATA) ? tx_data_nxt ^ tx_mask : tx_data_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alternate_r   <= 1'b0;
      tx_scramble_r <= LANE_SEED;
    end else if (tx_regular) begin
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
  assign o_rx_valid = rx_valid;
  assign o_rx_damaged = rx_damaged;
  assign o_state = state_r;
  assign o_active = (state_r == LANE_ACTIVE);
  assign o_far_link_reset = far_link_reset_r;
  assign o_rx_error = rx_damaged;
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
      (state_r == LANE_ACTIVE) && cls_lol && !rx_unused && role_on |=> o_disconnect)
  else $error("loss of lock in ACTIVE did not disconnect");

  a_flag_cleared_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LANE_ACTIVE) |-> !link_reset_flag_r)
  else $error("link-reset flag still set in ACTIVE");

  a_far_reset_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_far_link_reset |=> !o_far_link_reset)
  else $error("far-end link reset pulse longer than a cycle");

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_scramble_r != '0)
  else $error("scrambler state reached zero");

  // A constant payload never sends the same word twice in a row
  a_mask_changes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_mask != scramble_mask(
      scramble_next(tx_scramble_r)
  ))
  else $error("scrambler mask repeated");

  a_stuck_run_disconnects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stuck && role_on && (state_r == LANE_ACTIVE) |=> o_disconnect)
  else $error("run of equal words did not disconnect");
`endif

endmodule
