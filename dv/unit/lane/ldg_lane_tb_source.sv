// Lane test word source and transmit check

module ldg_lane_tb_source
  import ldg_pkg::*;
#(
    parameter int LANE_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input int unsigned i_seed,
    input logic [7:0] i_align_interval,
    input logic [11:0] i_quiet_time,

    // Lane under test
    input logic [2:0] i_state,
    input logic i_active,
    output logic [31:0] o_tx_word,
    output logic [3:0] o_tx_k,
    input logic [31:0] i_phy_tx_data,
    input logic [3:0] i_phy_tx_k,
    input logic i_phy_tx_quiet,
    input logic i_phy_pd
);

  int words_sent;
  int checks;

  logic [31:0] random_state;
  bit started;
  int rows;
  int align_words;
  bit link_reset_expected;

  // Set by the test while the lane may keep its transmitter quiet in ACTIVE
  bit tx_off;
  logic [2:0] last_state;
  int quiet_cycles;
  logic [31:0] last_word;
  logic [3:0] last_k;
  bit last_valid;

  // Set by the test to send one payload word in every row between ALIGN pairs
  bit constant_payload;
  logic [31:0] constant_word;

  // Set by the test: a fixed tag for ALIGN words instead of random ones, the interval
  // of that tag (0 for i_align_interval), and a switching pair to a new tag and interval
  bit fixed_tag;
  logic [3:0] tag_now;
  int interval_now;
  bit switch_request;
  logic [3:0] switch_tag;
  int switch_interval;
  int switches_sent;
  int switches_taken_by_regular;

  // ALIGN pair being sent
  int gap_now;
  bit pair_switching;
  bit after_pair;

  // Scrambler and alternation model: the scrambler state, seeded after each regular
  // ALIGN word sent, and the alternation bit of the next K28.5 word
  localparam logic [30:0] SEED = 31'h05A5_A5A5 ^ {3'(LANE_INDEX), 28'h0};
  logic [30:0] scramble_state;
  bit alternate;
  int k28_5_sent;
  int scrambled_sent;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  // Mask a data word with 32 steps of x^31 + x^28 + 1 from the model state
  function automatic logic [31:0] scramble(logic [31:0] word);
    logic [31:0] sent;
    logic [30:0] value;
    value = scramble_state;
    for (int j = 0; j < 32; j++) begin
      sent[j] = word[j] ^ value[30] ^ value[27];
      value   = {value[29:0], value[30] ^ value[27]};
    end
    return sent;
  endfunction

  function automatic logic [30:0] scramble_step(logic [30:0] state);
    logic [30:0] value;
    value = state;
    for (int j = 0; j < 32; j++) value = {value[29:0], value[30] ^ value[27]};
    return value;
  endfunction

  function automatic logic [31:0] init_expected(init_step_e step, bit link_reset, bit alt);
    return seal_control(CODE_IDLE_INIT, {4'b0000, alt, link_reset, step}, 8'(LANE_INDEX));
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: lane %0d transmit: %s", LANE_INDEX, reason);
    $fatal(1, reason);
  endtask

  // Pick a control word that the lane layer passes through untouched
  function automatic logic [31:0] control_word();
    logic [31:0] kind;
    logic [31:0] field;
    kind  = next_random();
    field = next_random();
    unique case (kind % 8)
      0: return make_sof(1'b0, field[0], field[3:1], field[9:4]);
      1: return make_end(end_kind_e'(field[1:0]), field[3:2], field[31:16]);
      2: return make_ack(field[5:0]);
      3: return make_nack(field[5:0], field[11:8]);
      4: return make_fct(field[2:0], field[15:4]);
      5: return seal_control(CODE_LSET, {6'h00, field[1:0]}, field[15:8]);
      6: return seal_control(CODE_LSET_DIRS, field[7:0], field[15:8]);
      default: return seal_control(CODE_LSET_ROLES, field[7:0], field[15:8]);
    endcase
  endfunction

  // Tag of the next ALIGN word
  function automatic logic [3:0] align_tag();
    logic [31:0] value;
    value = next_random();
    return fixed_tag ? tag_now : value[3:0];
  endfunction

  // Generate the next word as the multi-lane layer would
  always @(posedge i_clk) begin
    if (!started) begin
      random_state = i_seed | 32'h1;
      started = 1'b1;
    end
    if (!i_active) begin
      rows = 1000;
      gap_now = 0;
      align_words = 0;
      after_pair = 1'b0;
      o_tx_word <= WORD_IDLE;
      o_tx_k <= K_CONTROL;
    end else if (align_words > 0) begin
      // Second word of the pair
      o_tx_word <= make_align(8'(1 << LANE_INDEX), 1'b1, align_tag(), pair_switching);
      o_tx_k <= K_CONTROL;
      align_words = 0;
      after_pair = 1'b1;
      if (pair_switching) rows++;
      words_sent++;
    end else if (rows >= gap_now) begin
      // Regular pair, which takes a switch still waiting
      if (switch_request) begin
        tag_now = switch_tag;
        interval_now = switch_interval;
        switch_request = 1'b0;
        switches_taken_by_regular++;
      end
      gap_now = (interval_now > 0) ? interval_now : int'(i_align_interval);
      pair_switching = 1'b0;
      o_tx_word <= make_align(8'(1 << LANE_INDEX), 1'b0, align_tag(), 1'b0);
      o_tx_k <= K_CONTROL;
      align_words = 1;
      rows = 0;
      words_sent++;
    end else if (switch_request && !after_pair && (rows + 2 < gap_now)) begin
      // Switching pair, a row apart from every regular pair
      tag_now = switch_tag;
      interval_now = switch_interval;
      switch_request = 1'b0;
      switches_sent++;
      pair_switching = 1'b1;
      o_tx_word <= make_align(8'(1 << LANE_INDEX), 1'b0, align_tag(), 1'b1);
      o_tx_k <= K_CONTROL;
      align_words = 1;
      rows++;
      words_sent++;
    end else begin
      int choice;
      choice = int'(next_random() % 100);
      if (constant_payload) begin
        o_tx_word <= constant_word;
        o_tx_k <= K_DATA;
      end else if (choice < 25) begin
        o_tx_word <= WORD_IDLE;
        o_tx_k <= K_CONTROL;
      end else if (choice < 35) begin
        logic [31:0] word;
        // Send IDLE where a control word would repeat, as the multi-lane layer does
        word = control_word();
        o_tx_word <= (word == o_tx_word && o_tx_k == K_CONTROL) ? WORD_IDLE : word;
        o_tx_k <= K_CONTROL;
      end else begin
        o_tx_word <= next_random();
        o_tx_k <= K_DATA;
      end
      after_pair = 1'b0;
      rows++;
      words_sent++;
    end
  end

  // Check the PHY outputs against the state of the cycle before
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_reset_expected = 1'b1;
      last_valid = 1'b0;
      quiet_cycles = 0;
      alternate = 1'b0;
      scramble_state = SEED;
    end else begin
      if (last_valid) begin
        checks++;
        unique case (lane_state_e'(last_state))
          LANE_OFF: begin
            if (!i_phy_tx_quiet || !i_phy_pd) fail("OFF must be quiet and powered down");
          end
          LANE_STANDBY, LANE_QUIET: begin
            if (!i_phy_tx_quiet || i_phy_pd) fail("STANDBY and QUIET must be quiet and powered");
          end
          LANE_INIT1, LANE_INIT2, LANE_INIT3: begin
            init_step_e step;
            logic [31:0] want;
            step = init_step_e'(last_state - 3'(LANE_INIT1) + 3'd1);
            want = init_expected(step, link_reset_expected, alternate);
            if (i_phy_tx_quiet || i_phy_pd) fail("INIT state must send");
            if (i_phy_tx_data !== want || i_phy_tx_k !== K_CONTROL) begin
              fail($sformatf("INIT word %08h, expected %08h", i_phy_tx_data, want));
            end
          end
          LANE_ACTIVE: begin
            logic [31:0] want;
            want = last_word;
            if (last_k == K_DATA) begin
              want = scramble(last_word);
            end else if (last_k == K_CONTROL && last_word[7:0] == CODE_IDLE_INIT) begin
              want[11] = alternate;
            end
            if (i_phy_pd) fail("ACTIVE must be powered");
            if (i_phy_tx_quiet && !tx_off) fail("ACTIVE must send");
            if (!i_phy_tx_quiet && (i_phy_tx_data !== want || i_phy_tx_k !== last_k)) begin
              fail($sformatf(
                   "sent %08h/%h for %08h/%h, expected %08h",
                   i_phy_tx_data,
                   i_phy_tx_k,
                   last_word,
                   last_k,
                   want
                   ));
            end
            if (!i_phy_tx_quiet && last_k == K_DATA) scrambled_sent++;
          end
          default: fail($sformatf("illegal state %0d", last_state));
        endcase
      end
      if ((i_state == 3'(LANE_ACTIVE)) != i_active) fail("o_active disagrees with o_state");

      // Time the quiet period
      if (i_state == 3'(LANE_QUIET)) begin
        quiet_cycles++;
      end else begin
        if (last_valid && (last_state == 3'(LANE_QUIET)) && (i_state != 3'(LANE_OFF)) &&
            (quiet_cycles != int'(i_quiet_time))) begin
          fail($sformatf("QUIET lasted %0d cycles", quiet_cycles));
        end
        quiet_cycles = 0;
      end
      if (i_active) link_reset_expected = 1'b0;
      last_valid = 1'b1;

      // Follow the stream and the alternation bit of what was sent
      if (!i_phy_tx_quiet && !i_phy_pd) begin
        if (i_phy_tx_k == K_CONTROL && i_phy_tx_data[7:0] == CODE_IDLE_INIT) begin
          alternate = !alternate;
          k28_5_sent++;
        end
        if (i_phy_tx_k[0] && i_phy_tx_data[7:0] == CODE_ALIGN && !i_phy_tx_data[22]) begin
          scramble_state = SEED;
        end else begin
          scramble_state = scramble_step(scramble_state);
        end
      end
    end
    last_state = i_state;
    last_word  = o_tx_word;
    last_k     = o_tx_k;
  end

endmodule
