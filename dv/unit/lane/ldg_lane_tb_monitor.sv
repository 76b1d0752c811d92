// Lane test receive monitor and reference model

module ldg_lane_tb_monitor
  import ldg_pkg::*;
#(
    parameter string NAME = "B",
    parameter int LANE_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input longint unsigned i_cycle,

    // Configuration of the receiving lane
    input logic [7:0] i_rx_interval,
    input logic i_rx_new_valid,
    input logic [3:0] i_rx_tag_new,
    input logic [7:0] i_rx_interval_new,
    input logic [15:0] i_error_window,
    input logic [ 7:0] i_error_threshold,

    // Channel into the receiving lane
    input logic i_phy_rx_lol,
    input logic i_record_valid,
    input logic [31:0] i_record_data,
    input logic [3:0] i_record_k,
    input logic i_record_damaged,

    // Receiving lane
    input logic i_rx_valid,
    input logic [31:0] i_rx_word,
    input logic [3:0] i_rx_k,
    input logic i_rx_damaged,
    input logic i_deskew_error,
    input logic [2:0] i_state,
    input logic i_active,
    input logic i_far_link_reset,
    input logic i_rx_error,
    input logic i_disconnect
);

  // A disconnect must follow its cause within this many cycles
  localparam int DISCONNECT_DELAY = 4;

  // Equal words in a row that mark a stuck lane
  localparam int STUCK_RUN = 16;
  localparam int HISTORY = 256;

  // A state change must be explained by a run among this many recent words
  localparam int RUN_LENGTH = 8;
  localparam int RUN_WINDOW = 20;

  // A delivered word as sent on the line, its data descrambled, and what the
  // ALIGN model made of it
  typedef struct packed {
    logic [31:0] data;
    logic [3:0] k;
    logic damaged;
    logic [31:0] plain;
    logic slot;
    logic missing;
  } record_t;

  // Results read by the test
  int words_checked;
  int errors_seen;
  int errors_expected;
  int injected_seen;
  int missing_pairs;
  int slots_damaged;
  int align_codes_outside;
  int gap_interval;
  int switch_pairs_seen;
  int repeats;
  int longest_run;
  int disconnects;
  int far_resets;
  int activations;
  int reinit_cycles_last;
  int reinit_cycles_max;
  bit synced;
  longint unsigned disconnect_cycle;

  // Set by the test while it holds the link down on purpose
  bit reinit_ignore;

  // Set by the test while the receiver is unused (outbound only), and while a
  // direction change may restart the lane
  bit rx_off;
  bit wake_ok;

  record_t delivered[$];
  record_t pending[$];
  record_t recent[$];
  logic [2:0] last_state;

  // Expected disconnect
  bit disconnect_expected;
  longint unsigned disconnect_deadline;
  string disconnect_cause;

  // ALIGN pair model
  longint unsigned word_index;
  bit pair_armed;
  bit pair_missed;

  // Run model and the word before
  record_t last_want;
  bit last_known;
  int run_length;

  // Descrambler and ALIGN slot model over the delivered words, numbered from
  // the last seed load, with the interval of the newest tag seen
  localparam logic [30:0] SEED = 31'h05A5_A5A5 ^ {3'(LANE_INDEX), 28'h0};
  logic [30:0] scramble_state = SEED;
  bit model_regular_last = 1'b0;
  bit model_run_good = 1'b0;
  bit model_first_last = 1'b0;
  bit model_first_switch = 1'b0;
  bit model_switch_first_last = 1'b0;
  bit model_switch_second_last = 1'b0;
  bit model_damaged_last = 1'b0;
  bit model_synced = 1'b0;
  int model_since = 0;
  int model_gap = 0;
  bit model_seen_valid = 1'b0;
  logic [3:0] model_seen_tag;
  int model_seen_interval = 0;
  record_t model_last;
  bit model_last_known = 1'b0;

  // Error window model
  longint unsigned active_start;
  longint unsigned window_index;
  int window_errors;
  bit was_active;
  bit reinit_pending;

  task automatic fail(string reason);
    $display("TEST FAILED: monitor %s at cycle %0d: %s", NAME, i_cycle, reason);
    $fatal(1, reason);
  endtask

  task automatic expect_disconnect(string cause);
    if (!disconnect_expected) begin
      disconnect_expected = 1'b1;
      disconnect_deadline = i_cycle + DISCONNECT_DELAY;
      disconnect_cause = cause;
    end
  endtask

  function automatic bit good_align(record_t word);
    return !word.damaged && (word.k == K_CONTROL) && (word.data[7:0] == CODE_ALIGN) &&
        crc8_ok(word.data);
  endfunction

  function automatic bit good_init(record_t word, int min_step);
    return !word.damaged && (word.k == K_CONTROL) && (word.data[7:0] == CODE_IDLE_INIT) &&
        crc8_ok(word.data) && (word.data[15:12] == 0) && (int'(word.data[9:8]) >= min_step) &&
        (word.data[23:19] == 0) && (int'(word.data[18:16]) == LANE_INDEX);
  endfunction

  // INIT words of another lane or of an earlier step don't count in INIT3
  function automatic bit active_word(record_t word);
    return !word.damaged && !((word.k == K_CONTROL) && (word.data[7:0] == CODE_IDLE_INIT) &&
                              !(word.data[15:8] inside {8'h00, 8'h08}) && !good_init(word, 3));
  endfunction

  function automatic bit qualifies(lane_state_e state, record_t word);
    unique case (state)
      LANE_INIT1: return good_init(word, 1);
      LANE_INIT2: return good_init(word, 2);
      default: return active_word(word);
    endcase
  endfunction

  // Check that a handshake step follows a run of good words
  task automatic check_run(lane_state_e state);
    int run;
    int longest;
    run = 0;
    longest = 0;
    foreach (recent[i]) begin
      run = qualifies(state, recent[i]) ? run + 1 : 0;
      if (run > longest) longest = run;
    end
    if (longest < RUN_LENGTH) begin
      fail($sformatf("left state %0d after a run of only %0d good words", state, longest));
    end
  endtask

  // Compare one presented word with the next delivered word
  task automatic compare(record_t seen);
    record_t want;
    bit missing;
    bit same;
    bit repeat_word;
    if (delivered.size() == 0) fail("word presented that the channel never delivered");
    want = delivered.pop_front();

    // Missing ALIGN pair rule, armed by the first good ALIGN word in ACTIVE
    missing = 1'b0;
    if (good_align(want)) begin
      pair_armed  = 1'b1;
      pair_missed = 1'b0;
    end else if (pair_armed && want.missing) begin
      missing = 1'b1;
      missing_pairs++;
      if (pair_missed) expect_disconnect("stuck lane");
      pair_missed = 1'b1;
    end
    word_index++;

    // Repeats and runs of equal words as sent on the line
    same = last_known && (want.data == last_want.data) && (want.k == last_want.k) &&
        (want.damaged == last_want.damaged);
    repeat_word = same && !want.damaged && (want.k == K_CONTROL) &&
        (want.data[7:0] != CODE_IDLE_INIT) && (want.data[7:0] != CODE_ALIGN);
    if (repeat_word) repeats++;
    run_length = (same && run_length > 0) ? ((run_length < STUCK_RUN) ? run_length + 1 :
        run_length) : 1;
    if (run_length > longest_run) longest_run = run_length;
    if (run_length >= STUCK_RUN) expect_disconnect("stuck lane, run of equal words");
    last_want  = want;
    last_known = 1'b1;

    if (want.damaged || (repeat_word && want.slot)) begin
      if (want.damaged) injected_seen++;
      if (!seen.damaged) fail($sformatf("injected damage on %08h not flagged", want.data));

      // A damaged word reads K28.1 exactly where it takes the place of an ALIGN word
      if ((seen.k[0] && seen.data[7:0] == CODE_ALIGN) !== want.slot) begin
        fail($sformatf(
             "damaged word %08h/%h passed up as %08h/%h, %0s an ALIGN slot",
             want.data,
             want.k,
             seen.data,
             seen.k,
             want.slot ? "in" : "outside"
             ));
      end
      if (want.slot) slots_damaged++;
      else if (want.k[0] && want.data[7:0] == CODE_ALIGN) align_codes_outside++;
    end else begin
      if (seen.data !== want.plain || seen.k !== want.k) begin
        fail($sformatf(
             "received %08h/%h, expected %08h/%h (%08h on the line)",
             seen.data,
             seen.k,
             want.plain,
             want.k,
             want.data
             ));
      end
      if (seen.damaged !== (missing || repeat_word)) begin
        fail(
            $sformatf(
            "damage flag %0d on %08h, expected %0d", seen.damaged, seen.data, missing || repeat_word
            ));
      end
    end
    if (want.damaged || missing || repeat_word) errors_expected++;
    words_checked++;
  endtask

  // Find the first presented data word among the delivered words
  task automatic synchronize(record_t seen);
    int found;
    found = -1;
    for (int i = pending.size(); i < delivered.size(); i++) begin
      if (delivered[i].plain == seen.data && delivered[i].k == seen.k &&
          delivered[i].damaged == seen.damaged) begin
        found = i;
        break;
      end
    end
    if (found < 0) fail($sformatf("data word %08h was never delivered", seen.data));
    for (int i = 0; i < found - pending.size(); i++) begin
      last_want  = delivered.pop_front();
      last_known = 1'b1;
    end
    synced = 1'b1;
    while (pending.size() > 0) begin
      compare(pending.pop_front());
    end
    compare(seen);
  endtask

  always @(posedge i_clk) begin
    record_t seen;

    // Find the pairs again after loss of lock
    if (i_phy_rx_lol) begin
      model_synced = 1'b0;
      model_seen_valid = 1'b0;
      model_last_known = 1'b0;
    end

    // Descramble data words of the delivered stream
    if (i_record_valid) begin
      record_t word;
      word = '{
          data: i_record_data,
          k: i_record_k,
          damaged: i_record_damaged,
          plain: i_record_data,
          default: 1'b0
      };
      begin
        bit damaged;
        bit align;
        bit regular;
        bit switching;
        bit lost_first;
        bit regular_slot;
        bit slot;
        bit run_end;
        bit overdue;
        bit load;
        int advance;
        logic [30:0] value;

        // A repeated control word is damaged as well
        damaged = i_record_damaged || (model_last_known && !i_record_damaged &&
            (i_record_data == model_last.data) && (i_record_k == model_last.k) &&
            !model_last.damaged && (i_record_k == K_CONTROL) &&
            (i_record_data[7:0] != CODE_IDLE_INIT) && (i_record_data[7:0] != CODE_ALIGN));
        align = good_align(word);
        regular = align && !i_record_data[22];
        switching = align && i_record_data[22];

        // Slots: a damaged word in place of a regular pair's first word at word P, and in
        // place of any pair's second word after its first
        lost_first = model_synced && damaged && !model_regular_last && (model_since == model_gap);
        regular_slot = regular || lost_first ||
            (damaged && model_first_last && !model_first_switch);
        slot = regular_slot || switching || (damaged && model_first_last && model_first_switch);
        run_end = model_regular_last && !regular_slot;
        overdue = model_synced && !model_regular_last && !regular_slot &&
            (model_since >= model_gap + 2);
        load = run_end || overdue;
        word.slot = slot;
        word.missing = (run_end && !model_run_good) || overdue;

        // Words that the far end sent for this one, which a switching word dropped or
        // repeated by the PHY changes
        advance = 1;
        if (switching && !i_record_data[23]) begin
          if (model_switch_first_last) advance = 0;
        end else if (switching) begin
          if (model_switch_second_last) advance = 0;
          else if (!model_switch_first_last && !model_damaged_last) advance = 2;
        end
        if (switching && !i_record_data[23]) switch_pairs_seen++;

        if (load) begin
          model_since = 0;
          model_gap = model_seen_interval;
          gap_interval = model_gap;
        end
        if (!regular_slot) begin
          value = load ? SEED : scramble_state;
          for (int j = 0; j < 32; j++) begin
            if (i_record_k == K_DATA) word.plain[j] = i_record_data[j] ^ value[30] ^ value[27];
            if (advance > 0) value = {value[29:0], value[30] ^ value[27]};
          end
          if (advance > 1) begin
            for (int j = 0; j < 32; j++) value = {value[29:0], value[30] ^ value[27]};
          end
          scramble_state = value;
        end

        // Interval of a tag, taken on its first ALIGN word
        if (align && !(model_seen_valid && (i_record_data[19:16] == model_seen_tag))) begin
          model_seen_tag = i_record_data[19:16];
          model_seen_interval = (i_rx_new_valid && (i_record_data[19:16] == i_rx_tag_new)) ?
              int'(i_rx_interval_new) : int'(i_rx_interval);
        end
        if (align) model_seen_valid = 1'b1;
        if (regular) model_synced = 1'b1;

        model_since = (model_since + advance < 511) ? model_since + advance : 511;
        model_run_good = regular_slot && (regular || (model_regular_last && model_run_good));
        model_regular_last = regular_slot;
        model_first_last = (align && !i_record_data[23]) || lost_first;
        model_first_switch = switching;
        model_switch_first_last = switching && !i_record_data[23];
        model_switch_second_last = switching && i_record_data[23];
        model_damaged_last = damaged;
        model_last = word;
        model_last_known = 1'b1;
      end
      delivered.push_back(word);
    end

    // Keep recent words, with a gap marked as damage
    recent.push_back('{data: i_record_data, k: i_record_k,
                     damaged: i_record_damaged || !i_record_valid, plain: i_record_data,
                     default: 1'b0});
    if (recent.size() > RUN_WINDOW) void'(recent.pop_front());
    if (!synced) begin
      while (delivered.size() > HISTORY) void'(delivered.pop_front());
    end

    if (!i_rst_n) begin
      synced = 1'b0;
      pending.delete();
      disconnect_expected = 1'b0;
      was_active = 1'b0;
      reinit_pending = 1'b0;
    end else begin
      // Start the models at ACTIVE entry
      if (i_active && !was_active) begin
        activations++;
        active_start = i_cycle;
        window_index = 0;
        window_errors = 0;
        word_index = 0;
        last_known = 1'b0;
        run_length = 0;
        pair_armed = 1'b0;
        pair_missed = 1'b0;
        if (reinit_pending && !reinit_ignore) begin
          reinit_cycles_last = int'(i_cycle - disconnect_cycle);
          if (reinit_cycles_last > reinit_cycles_max) reinit_cycles_max = reinit_cycles_last;
          reinit_pending = 1'b0;
          $display("[%0d] %s: active again %0d cycles after the disconnect", i_cycle, NAME,
                   reinit_cycles_last);
        end
        reinit_pending = 1'b0;
      end

      // Handshake steps
      if (i_state != last_state) begin
        unique case (lane_state_e'(last_state))
          LANE_INIT1: if (i_state == 3'(LANE_INIT2)) check_run(LANE_INIT1);
          LANE_INIT2: if (i_state == 3'(LANE_INIT3)) check_run(LANE_INIT2);
          LANE_INIT3: if (i_state == 3'(LANE_ACTIVE)) check_run(LANE_INIT3);
          LANE_STANDBY: begin
            if (i_state == 3'(LANE_INIT1)) begin
              bit found;
              found = 1'b0;
              foreach (recent[i]) found |= good_init(recent[i], 1);
              if (!found) fail("left STANDBY without a good INIT word");
            end
          end
          default: ;
        endcase
      end

      // Presented words
      if (i_rx_valid && !i_active) fail("word presented outside ACTIVE");
      if (i_rx_valid && rx_off) fail("word presented while the receiver is off");
      if (i_rx_error !== (i_rx_valid && i_rx_damaged)) fail("rx_error differs from damage");
      if (i_rx_valid) begin
        seen = '{
            data: i_rx_word,
            k: i_rx_k,
            damaged: i_rx_damaged,
            plain: i_rx_word,
            default: 1'b0
        };
        // A good INIT1 or INIT2 word in ACTIVE: the far end restarted its handshake
        if (good_init(seen, 1) && (int'(seen.data[9:8]) <= 2)) expect_disconnect("far end restart");
        if (synced) begin
          compare(seen);
        end else if (i_rx_k == K_DATA && !i_rx_damaged) begin
          synchronize(seen);
        end else begin
          pending.push_back(seen);
          if (pending.size() > HISTORY) fail("no data word in ACTIVE");
        end
      end

      // Error window
      if (i_active) begin
        longint unsigned index;
        index = (i_cycle - active_start) / longint'((i_error_window == 0) ? 1 : i_error_window);
        if (index != window_index) begin
          window_index  = index;
          window_errors = 0;
        end
        if (i_rx_error) errors_seen++;
        if (i_deskew_error && i_rx_error) fail("deskew error in a cycle with a lane error");
        if (i_rx_error || (i_deskew_error && !rx_off)) begin
          window_errors++;
          if (window_errors > int'(i_error_threshold)) expect_disconnect("error threshold");
        end
        if (i_phy_rx_lol && !rx_off) expect_disconnect("loss of lock");
      end

      // Disconnects
      if (i_disconnect) begin
        if (!disconnect_expected) fail("disconnect without a cause");
        $display("[%0d] %s: disconnect on %s", i_cycle, NAME, disconnect_cause);
        disconnect_expected = 1'b0;
        disconnects++;
        disconnect_cycle = i_cycle;
        reinit_pending   = 1'b1;
      end else if (disconnect_expected && (i_state == 3'(LANE_OFF))) begin
        disconnect_expected = 1'b0;
      end else if (disconnect_expected && (i_cycle > disconnect_deadline)) begin
        fail($sformatf("no disconnect on %s", disconnect_cause));
      end
      if (was_active && !i_active && (i_state == 3'(LANE_QUIET)) && !i_disconnect && !wake_ok) begin
        fail("left ACTIVE for QUIET without a disconnect pulse");
      end
      if (!i_active) begin
        synced = 1'b0;
        pending.delete();
      end

      if (i_far_link_reset) begin
        far_resets++;
        $display("[%0d] %s: far-end link reset seen", i_cycle, NAME);
      end
      was_active = i_active;
    end
    last_state = i_state;
  end

endmodule
