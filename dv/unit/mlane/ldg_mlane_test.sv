// Multi-lane transmit and receive test

module ldg_mlane_test
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int SEED = 1,
    parameter int GROUPS = 4000,
    parameter int DAMAGE_PERCENT = 1
);

  localparam int GROUP_WORDS = LANES + 2;
  localparam int GROUP_COUNT_BITS = $clog2(GROUP_WORDS + 1);
  localparam int ROW_COUNT_BITS = $clog2(LANES + 1);
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int BASE_DELAY = 2;
  localparam int MAX_SKEW = 16;
  // Skew plus a word slipped early on one lane and late on another
  localparam int MAX_SPREAD = 18;
  localparam int CYCLE_LIMIT = 40 * GROUPS + 20000;
  localparam realtime PERIOD = 12.8ns;

  // ALIGN interval driven into the unit, +align_interval=N, and the rows it gives
  localparam int ALIGN_INTERVAL_MIN = 40;
  int align_interval = 32;
  int align_rows;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // Transmitter
  logic [LANES-1:0] lane_active;
  logic [LANES-1:0] tx_map;
  logic [LANES-1:0] tx_map_next;
  logic switch_now;
  logic [LANES-1:0] hot_map;
  logic [3:0] tag;
  logic grp_valid;
  logic grp_ready;
  logic [GROUP_COUNT_BITS-1:0] grp_count;
  logic [GROUP_WORDS-1:0][WORD_BITS-1:0] grp_words;
  logic [GROUP_WORDS-1:0] grp_control;
  logic [1:0] grp_mode;
  logic [LANES-1:0][WORD_BITS-1:0] tx_word;
  logic [LANES-1:0][BYTES_PER_WORD-1:0] tx_k;
  logic align_sent;

  // Receiver
  logic [LANES-1:0] rx_valid;
  logic [LANES-1:0][WORD_BITS-1:0] rx_word;
  logic [LANES-1:0][BYTES_PER_WORD-1:0] rx_k;
  logic [LANES-1:0] rx_damaged;
  logic [LANES-1:0] rx_set;
  logic [LANES-1:0] deskewed;
  logic [LANES-1:0] rx_map;
  logic align_seen;
  logic [3:0] align_tag;
  logic [LANES-1:0] deskew_error;
  logic row_valid;
  logic row_sof_valid;
  logic [WORD_BITS-1:0] row_sof;
  logic [ROW_COUNT_BITS-1:0] row_count;
  logic [LANES-1:0][WORD_BITS-1:0] row_data;
  logic row_end_valid;
  logic [WORD_BITS-1:0] row_end;
  logic row_damaged;
  ack_t ack;
  nack_t nack;
  fct_t [VCS-1:0] fct;
  logic lset_valid;
  logic [LSET_WORDS-1:0][WORD_BITS-1:0] lset_words;
  logic [3:0] crc8_errors;

  ldg_mlane_tx #(
      .LANES(LANES)
  ) u_tx (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_lane_active(lane_active),
      .o_tx_map(tx_map),
      .i_tx_map_next(tx_map_next),
      .i_switch_now(switch_now),
      .i_hot_map(hot_map),
      .i_align_interval(8'(align_interval)),
      .i_tag(tag),
      .i_grp_flush(1'b0),
      .i_grp_valid(grp_valid),
      .o_grp_ready(grp_ready),
      .i_grp_count(grp_count),
      .i_grp_words(grp_words),
      .i_grp_control(grp_control),
      .i_grp_mode(grp_mode),
      .o_lane_word(tx_word),
      .o_lane_k(tx_k),
      .o_align_sent(align_sent)
  );

  ldg_mlane_rx #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_rx (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_lane_valid(rx_valid),
      .i_lane_word(rx_word),
      .i_lane_k(rx_k),
      .i_lane_damaged(rx_damaged),
      .i_rx_set(rx_set),
      .o_deskewed(deskewed),
      .o_rx_map(rx_map),
      .o_align_seen(align_seen),
      .o_align_tag(align_tag),
      .o_deskew_error(deskew_error),
      .o_row_valid(row_valid),
      .o_row_sof_valid(row_sof_valid),
      .o_row_sof(row_sof),
      .o_row_count(row_count),
      .o_row_data(row_data),
      .o_row_end_valid(row_end_valid),
      .o_row_end(row_end),
      .o_row_damaged(row_damaged),
      .o_ack(ack),
      .o_nack(nack),
      .o_fct(fct),
      .o_lset_valid(lset_valid),
      .o_lset_words(lset_words),
      .o_crc8_errors(crc8_errors)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  bit debug;
  initial debug = $test$plusargs("debug");
  // Cycle watchdog
  int cycles;
  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) fail($sformatf("watchdog expired after %0d cycles", cycles));
  end

  // Reference: frames and control words as sent
  typedef struct {
    int id;
    word_t sof;
    word_t payload[$];
    word_t end_word;
  } frame_t;

  typedef struct {
    logic [1:0] mode;
    int count;
    word_t words[GROUP_WORDS];
    logic control[GROUP_WORDS];
  } group_t;

  frame_t expected_frames[$];
  seq_t expected_acks[$];
  nack_t expected_nacks[$];
  credit_t expected_fcts[VCS][$];
  word_t expected_lsets[$][LSET_WORDS];
  bit damaged_positions[int];
  int expected_crc_errors;
  int seen_crc_errors;
  group_t pending[$];

  // Generator state
  bit stress;
  frame_t building;
  bit frame_open;
  int frame_id;
  int next_index;
  int stripe_index;
  int last_ack_index = -100;
  int last_fct_index[8] = '{default: -100};
  int sent_frames;
  int sent_controls;

  function automatic word_t payload_word(int id, int index);
    return {id[15:0], index[7:0], 8'($urandom)};
  endfunction

  // A control word that decodes on its own lane row
  function automatic bit control_word(output word_t word);
    int pick = $urandom_range(9);
    if (pick < 5 && stripe_index - last_ack_index >= LANES) begin
      last_ack_index = stripe_index;
      word = make_ack(seq_t'($urandom));
      if ($urandom_range(19) == 0) begin
        word[31:24] ^= 8'h5A;
        expected_crc_errors++;
      end else begin
        expected_acks.push_back(seq_t'(word[8+:SEQ_BITS]));
      end
      return 1'b1;
    end
    if (pick >= 5) begin
      int vc = $urandom_range(7);
      credit_t limit = credit_t'($urandom);
      if (stripe_index - last_fct_index[vc] < LANES) return 1'b0;
      last_fct_index[vc] = stripe_index;
      word = make_fct(vc_t'(vc), limit);
      if (vc < VCS) expected_fcts[vc].push_back(limit);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_control(ref group_t group);
    word_t word;
    if (group.count < GROUP_WORDS && control_word(word)) begin
      group.words[group.count]   = word;
      group.control[group.count] = 1'b1;
      group.count++;
      stripe_index++;
      sent_controls++;
    end
  endfunction

  // Frame lengths of the back-to-back bursts: whole rows fill the transmit gearbox, and then
  // frames one word past a row end leave short rows that the row former takes one a cycle
  int stress_frames;

  function automatic int stress_length();
    int phase = stress_frames++ % 48;
    if (phase < 16) return LANES;
    if (phase < 40) return LANES + 1;
    return 1;
  endfunction

  // Build the next group or groups of the stream
  function automatic void generate_groups();
    group_t group;
    int pick = stress ? 100 : $urandom_range(99);
    group.mode  = 2'd0;
    group.count = 0;
    for (int i = 0; i < GROUP_WORDS; i++) begin
      group.words[i]   = '0;
      group.control[i] = 1'b0;
    end

    if (pick < 3) begin
      nack_t value;
      value.valid = 1'b1;
      value.seq = seq_t'($urandom);
      value.recovery = recovery_t'($urandom);
      group.mode = 2'd1;
      group.count = 1;
      group.words[0] = make_nack(value.seq, value.recovery);
      group.control[0] = 1'b1;
      expected_nacks.push_back(value);
      pending.push_back(group);
      sent_controls++;
      return;
    end

    if (pick < 5) begin
      word_t set[LSET_WORDS];
      set[0] = seal_control(CODE_LSET, 8'($urandom_range(1, 3)), 8'($urandom));
      set[1] = seal_control(CODE_LSET_ROLES, 8'($urandom), 8'($urandom));
      set[2] = seal_control(CODE_LSET_DIRS, 8'($urandom), 8'($urandom));
      set[3] = seal_control(CODE_LSET_INTERVAL, 8'($urandom), 8'h00);
      for (int i = 0; i < LSET_WORDS; i++) begin
        group.mode = 2'd2;
        group.count = 1;
        group.words[0] = set[i];
        group.control[0] = 1'b1;
        pending.push_back(group);
      end
      expected_lsets.push_back(set);
      sent_controls++;
      return;
    end

    if (pick < 12) begin
      int tries = $urandom_range(1, GROUP_WORDS);
      for (int i = 0; i < tries; i++) add_control(group);
      if (group.count > 0) pending.push_back(group);
      return;
    end

    // Next row of a frame, with a control word before or after it where there is room
    begin
      int row_words;
      bit first;
      bit last;
      int chunk;
      first = !frame_open;
      if (first) begin
        int length = ($urandom_range(3) == 0) ? FRAME_WORDS : $urandom_range(1, FRAME_WORDS);
        if (stress) length = stress_length();
        building.id  = frame_id++;
        building.sof = make_sof(1'b0, 1'($urandom), vc_t'($urandom), seq_t'($urandom));
        building.payload.delete();
        for (int i = 0; i < length; i++) building.payload.push_back(payload_word(building.id, i));
        building.end_word = make_end(END_EOP, 2'($urandom), 16'($urandom));
        frame_open = 1'b1;
        next_index = 0;
        expected_frames.push_back(building);
      end
      chunk = building.payload.size() - next_index;
      if (chunk > LANES) chunk = LANES;
      last = next_index + chunk == building.payload.size();
      row_words = int'(first) + chunk + int'(last);
      if (!stress && row_words < GROUP_WORDS && $urandom_range(3) == 0) add_control(group);
      if (first) begin
        group.words[group.count]   = building.sof;
        group.control[group.count] = 1'b1;
        group.count++;
        stripe_index++;
      end
      for (int i = 0; i < chunk; i++) begin
        group.words[group.count]   = building.payload[next_index++];
        group.control[group.count] = 1'b0;
        group.count++;
        stripe_index++;
      end
      if (last) begin
        group.words[group.count]   = building.end_word;
        group.control[group.count] = 1'b1;
        group.count++;
        stripe_index++;
        frame_open = 1'b0;
        sent_frames++;
      end
      if (!stress && $urandom_range(3) == 0) add_control(group);
      pending.push_back(group);
    end
  endfunction

  // Producer with random gaps
  int generated;
  bit traffic_on;
  always @(posedge clk) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
    end else begin
      bit offer;
      offer = grp_valid;
      if (grp_valid && grp_ready) begin
        record_group(pending.pop_front());
        offer = 1'b0;
      end
      if (!offer && traffic_on) begin
        if (pending.size() == 0 && (generated < GROUPS || frame_open)) begin
          generate_groups();
          generated++;
        end
        offer = (pending.size() != 0) && (stress || $urandom_range(99) < 85);
      end
      grp_valid <= offer;
      if (offer) begin
        grp_mode  <= pending[0].mode;
        grp_count <= GROUP_COUNT_BITS'(pending[0].count);
        for (int i = 0; i < GROUP_WORDS; i++) begin
          grp_words[i]   <= pending[0].words[i];
          grp_control[i] <= pending[0].control[i];
        end
      end
    end
  end

  // Transmit reference: every accepted word in order, with its row kind
  typedef struct {
    logic [1:0] mode;
    word_t word;
    bit control;
  } tx_entry_t;

  tx_entry_t tx_expected[$];

  function automatic void record_group(group_t group);
    for (int i = 0; i < group.count; i++) begin
      tx_entry_t entry;
      entry.mode = group.mode;
      entry.word = group.words[i];
      entry.control = group.control[i];
      tx_expected.push_back(entry);
    end
  endfunction

  function automatic bit is_idle(word_t word, kflags_t k);
    return (k == K_CONTROL) && (word == WORD_IDLE);
  endfunction

  // Transmit lane rows: striping over the map of the last ALIGN pair, IDLE fill at the row end,
  // whole-row NACK and LSET, ALIGN pairs on every lane that is up, active or hot
  logic [LANES-1:0] check_map;
  logic [LANES-1:0] row_active;
  logic [LANES-1:0] row_hot;
  logic [LANES-1:0] pair_map;
  bit pair_open;
  bit switch_seen;
  int run_rows;
  bit after_pair;
  int align_pairs;
  int merged_runs;
  int stripe_words_checked;
  int rows_by_width[LANES+1];
  word_t last_tx_word[LANES];
  logic [BYTES_PER_WORD-1:0] last_tx_k[LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      check_map = '1;
      pair_open = 1'b0;
      switch_seen = 1'b0;
      run_rows = 0;
      after_pair = 1'b0;
    end else begin
      automatic bit align_row = 1'b0;
      automatic bit second = 1'b0;

      // No lane carries a control word other than IDLE and ALIGN twice in a row
      for (int lane = 0; lane < LANES; lane++) begin
        if (tx_k[lane] == K_CONTROL && last_tx_k[lane] == K_CONTROL &&
            tx_word[lane] == last_tx_word[lane] && tx_word[lane][7:0] != CODE_ALIGN &&
            tx_word[lane][7:0] != CODE_IDLE_INIT) begin
          fail($sformatf("lane %0d sends %h twice in a row", lane, tx_word[lane]));
        end
        last_tx_word[lane] = tx_word[lane];
        last_tx_k[lane] = tx_k[lane];
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (tx_k[lane] == K_CONTROL && tx_word[lane][7:0] == CODE_ALIGN) begin
          align_row = 1'b1;
          second = tx_word[lane][23];
        end
      end

      if (align_row && !second) begin
        // First word of a pair carries the map that applies after it
        automatic logic [LANES-1:0] next_map = '0;
        automatic logic [LANES-1:0] lanes;
        for (int lane = 0; lane < LANES; lane++) begin
          if (tx_k[lane] == K_CONTROL && tx_word[lane][7:0] == CODE_ALIGN) begin
            next_map = tx_word[lane][8+:LANES];
          end
        end
        if (pair_open) fail("first ALIGN word inside a pair");

        // A pair right after another one extends its run, and the next run still starts
        // ALIGN_INTERVAL + 2 rows after the start of this one
        if (after_pair) begin
          merged_runs++;
        end else begin
          if (!switch_seen && run_rows != align_rows + 2 && align_pairs > 0) begin
            fail($sformatf("%0d lane rows from one ALIGN run to the next, expected %0d", run_rows,
                           align_rows + 2));
          end
          run_rows = 0;
        end
        lanes = row_active | check_map | row_hot | next_map;
        for (int lane = 0; lane < LANES; lane++) begin
          if (lanes[lane] && (tx_k[lane] != K_CONTROL ||
                              tx_word[lane] != make_align(MAX_LANES'(next_map), 1'b0, tag))) begin
            fail($sformatf("lane %0d carries %h in the first ALIGN row", lane, tx_word[lane]));
          end
          if (!lanes[lane] && !is_idle(tx_word[lane], tx_k[lane])) begin
            fail($sformatf("lane %0d is not up but carries %h", lane, tx_word[lane]));
          end
        end
        pair_map = next_map;
        pair_open = 1'b1;
        switch_seen = 1'b0;
      end else if (align_row) begin
        automatic logic [LANES-1:0] lanes = row_active | pair_map | row_hot;
        if (!pair_open) fail("second ALIGN word without a first");
        for (int lane = 0; lane < LANES; lane++) begin
          if (lanes[lane] && (tx_k[lane] != K_CONTROL ||
                              tx_word[lane] != make_align(MAX_LANES'(pair_map), 1'b1, tag))) begin
            fail($sformatf("lane %0d carries %h in the second ALIGN row", lane, tx_word[lane]));
          end
          if (!lanes[lane] && !is_idle(tx_word[lane], tx_k[lane])) begin
            fail($sformatf("lane %0d is not up but carries %h", lane, tx_word[lane]));
          end
        end
        check_map = pair_map;
        pair_open = 1'b0;
        align_pairs++;
        after_pair = 1'b1;
      end else begin
        automatic int first_lane = -1;
        if (pair_open) fail("ALIGN pair cut short");
        after_pair = 1'b0;
        for (int lane = LANES - 1; lane >= 0; lane--) if (check_map[lane]) first_lane = lane;
        if (first_lane >= 0 && tx_k[first_lane] == K_CONTROL &&
            (tx_word[first_lane][7:0] inside {CODE_NACK, CODE_LSET, CODE_LSET_ROLES, CODE_LSET_DIRS,
                                               CODE_LSET_INTERVAL})) begin
          // Replicated row, on the map lanes and for LSET on the hot lanes too
          automatic word_t word = tx_word[first_lane];
          automatic logic [1:0] mode = (word[7:0] == CODE_NACK) ? 2'd1 : 2'd2;
          automatic logic [LANES-1:0] lanes = check_map | ((mode == 2'd2) ? row_hot : '0);
          if (tx_expected.size() == 0 || tx_expected[0].mode != mode || tx_expected[0].word != word) begin
            fail($sformatf("replicated row %h out of order", word));
          end
          void'(tx_expected.pop_front());
          for (int lane = 0; lane < LANES; lane++) begin
            if (lanes[lane] && (tx_k[lane] != K_CONTROL || tx_word[lane] != word)) begin
              fail($sformatf("lane %0d carries %h in a row of %h", lane, tx_word[lane], word));
            end
            if (!lanes[lane] && !is_idle(tx_word[lane], tx_k[lane])) begin
              fail($sformatf("lane %0d outside the row carries %h", lane, tx_word[lane]));
            end
          end
        end else begin
          // Stripe row: word j on the j-th map lane, IDLE after the last word
          automatic int width = 0;
          automatic bit filled = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (!check_map[lane]) begin
              if (!is_idle(tx_word[lane], tx_k[lane])) begin
                fail($sformatf("lane %0d outside the map %b carries %h", lane, check_map,
                               tx_word[lane]));
              end
            end else if (is_idle(tx_word[lane], tx_k[lane])) begin
              filled = 1'b1;
            end else begin
              if (filled) fail($sformatf("lane %0d carries a word after IDLE fill", lane));
              if (tx_expected.size() == 0 || tx_expected[0].mode != 2'd0) begin
                fail($sformatf("lane %0d carries %h, no stripe word is due", lane, tx_word[lane]));
              end
              if (tx_word[lane] != tx_expected[0].word ||
                  tx_k[lane] != (tx_expected[0].control ? K_CONTROL : K_DATA)) begin
                fail($sformatf("lane %0d carries %h/%b, expected %h as word %0d of the row", lane,
                               tx_word[lane], tx_k[lane], tx_expected[0].word, width));
              end
              void'(tx_expected.pop_front());
              stripe_words_checked++;
              width++;
            end
          end
          if (width != 0) rows_by_width[width]++;
        end
      end
      if (switch_now) switch_seen = 1'b1;
      run_rows++;
    end
    row_active = lane_active;
    row_hot = hot_map;
  end

  // Lane channels with skew and ALIGN slips
  typedef struct {
    word_t   word;
    kflags_t k;
    bit      lost;
  } lane_word_t;

  lane_word_t channel[LANES][$];
  int skew[LANES];
  int slip[LANES];
  bit slipped[LANES];
  bit started[LANES];
  bit powered[LANES];
  int slips_done;
  int damage_done;
  bit damage_on;
  int extra_words[LANES];
  int dropped_words[LANES];

  // Both words of a lane's next ALIGN pair replaced by damaged data words, and the deskew error
  // that each such pair must give
  bit lose_armed[LANES];
  bit lose_run[LANES];
  int lose_words[LANES];
  int lose_run_words[LANES];
  int lost_pairs;
  int deskew_expected[LANES];

  function automatic int spread_with(int lane, int offset);
    int lowest = 1000;
    int highest = -1000;
    for (int l = 0; l < LANES; l++) begin
      int delay = skew[l] + ((l == lane) ? offset : slip[l]);
      if (delay < lowest) lowest = delay;
      if (delay > highest) highest = delay;
    end
    return highest - lowest;
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_word_t item;
      bit is_align;
      item.word = tx_word[lane];
      item.k = tx_k[lane];
      is_align = item.k[0] && (item.word[7:0] == CODE_ALIGN);
      item.lost = 1'b0;

      // Lose the first two words of an ALIGN run, and expect a deskew error when the run had no
      // more. A longer run keeps a K28.1 word, so it gives none.
      if (lose_armed[lane] && is_align && !lose_run[lane] && !item.word[23]) begin
        lose_run[lane] = 1'b1;
        lose_words[lane] = 0;
        lose_run_words[lane] = 0;
      end
      if (lose_run[lane]) begin
        if (is_align) begin
          lose_run_words[lane]++;
          if (lose_words[lane] < 2) begin
            item.lost = 1'b1;
            lose_words[lane]++;
          end
          slipped[lane] = 1'b1;
        end else begin
          lose_run[lane] = 1'b0;
          lose_armed[lane] = 1'b0;
          if (lose_run_words[lane] == 2) begin
            deskew_expected[lane]++;
            lost_pairs++;
          end
          if (debug) begin
            $display("%0d lost %0d of %0d ALIGN words on lane %0d", cycles, lose_words[lane],
                     lose_run_words[lane], lane);
          end
        end
      end
      if (!rst_n || !powered[lane]) begin
        channel[lane].delete();
        started[lane] = 1'b0;
        slip[lane] = 0;
        slipped[lane] = 1'b0;
      end else begin
        // Drop or repeat one ALIGN word of a pair now and then
        automatic bit drop = 1'b0;
        automatic bit repeat_word = 1'b0;
        if (started[lane] && is_align && !slipped[lane] && $urandom_range(24) == 0) begin
          automatic int offset = slip[lane] + (($urandom_range(1) == 0) ? -1 : 1);
          if (offset >= -1 && offset <= 1 && skew[lane] + BASE_DELAY + offset >= 1 && spread_with(
                  lane, offset
              ) <= MAX_SPREAD) begin
            slipped[lane] = 1'b1;
            slips_done++;
            drop = offset < slip[lane];
            repeat_word = !drop;
            slip[lane] = offset;
            if (debug) $display("%0d slip lane %0d to %0d", cycles, lane, offset);
          end
        end
        if (!is_align) slipped[lane] = 1'b0;

        // Move a lane later or earlier by IDLE words, never inside an ALIGN pair
        if (dropped_words[lane] > 0 && !is_align && item.word == WORD_IDLE) begin
          dropped_words[lane]--;
          drop = 1'b1;
        end
        if (!drop) channel[lane].push_back(item);
        if (repeat_word) channel[lane].push_back(item);
        if (extra_words[lane] > 0 && !is_align) begin
          lane_word_t idle_word;
          idle_word.word = WORD_IDLE;
          idle_word.k = K_CONTROL;
          channel[lane].push_back(idle_word);
          extra_words[lane]--;
        end
        if (channel[lane].size() > BASE_DELAY + skew[lane]) started[lane] = 1'b1;
      end

      // Deliver one word a cycle once the lane is up
      if (rst_n && powered[lane] && started[lane] && channel[lane].size() != 0) begin
        lane_word_t out;
        bit damage;
        out = channel[lane].pop_front();
        damage = damage_on && (out.k == K_DATA) && ($urandom_range(999) < 10 * DAMAGE_PERCENT);
        if (out.lost) begin
          out.word = $urandom;
          out.k = K_DATA;
          damage = 1'b1;
        end else if (damage) begin
          damaged_positions[int'(out.word[31:8])] = 1'b1;
          out.word ^= 32'h0000_0F00 << (4 * $urandom_range(4));
          damage_done++;
        end
        rx_valid[lane]   <= 1'b1;
        rx_word[lane]    <= out.word;
        rx_k[lane]       <= out.k;
        rx_damaged[lane] <= damage;
      end else begin
        rx_valid[lane]   <= 1'b0;
        rx_word[lane]    <= '0;
        rx_k[lane]       <= '0;
        rx_damaged[lane] <= 1'b0;
      end
    end
  end

  // Frame row checker
  bit in_frame;
  int payload_index;
  int rows_checked;
  int frames_checked;
  int damaged_rows;
  int controls_checked;
  bit checking;
  bit first_sof_seen;
  int orphan_rows;

  function automatic int position_key(int id, int index);
    return (id & 16'hFFFF) * 256 + (index & 8'hFF);
  endfunction

  always @(posedge clk) begin
    if (rst_n && checking) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (deskew_error[lane]) begin
          if (deskew_expected[lane] == 0) begin
            fail($sformatf("deskew error %b without misalignment", deskew_error));
          end
          deskew_expected[lane]--;
        end
      end
      seen_crc_errors += int'(crc8_errors);

      if (row_valid) begin
        automatic bit any_damage = 1'b0;
        if (debug) begin
          $display("%0d row sof=%b/%h count=%0d data=%h end=%b/%h dmg=%b", cycles, row_sof_valid,
                   row_sof, row_count, row_data, row_end_valid, row_end, row_damaged);
        end
        rows_checked++;
        if (row_sof_valid) begin
          if (in_frame) fail("SOF inside a frame");
          if (expected_frames.size() == 0) fail("row with no frame expected");
          if (row_sof !== expected_frames[0].sof) begin
            fail($sformatf(
                 "frame %0d SOF %h, expected %h",
                 expected_frames[0].id,
                 row_sof,
                 expected_frames[0].sof
                 ));
          end
          in_frame = 1'b1;
          payload_index = 0;
        end
        // Damage markers left from lanes that joined the set late come out ahead of the first SOF
        if (!in_frame && !row_sof_valid && !row_end_valid && row_damaged && !first_sof_seen) begin
          orphan_rows++;
        end else begin
          if (row_sof_valid) first_sof_seen = 1'b1;
          if (!in_frame) fail($sformatf("row outside a frame (count %0d)", row_count));
          if (row_count != 0) begin
            automatic frame_t frame = expected_frames[0];
            automatic int count = int'(row_count);
            if (payload_index % LANES != 0) fail("row not aligned to the frame");
            if (payload_index + count > frame.payload.size()) fail("row longer than its frame");
            if (count != LANES && payload_index + count != frame.payload.size()) begin
              fail($sformatf(
                   "frame %0d short row of %0d at word %0d", frame.id, count, payload_index));
            end
            for (int i = 0; i < count; i++) begin
              automatic
              bit
              hit = damaged_positions.exists(
                  position_key(frame.id, payload_index + i)
              );
              any_damage |= hit;
              if (!hit && row_data[i] !== frame.payload[payload_index+i]) begin
                fail($sformatf(
                     "frame %0d word %0d is %h, expected %h",
                     frame.id,
                     payload_index + i,
                     row_data[i],
                     frame.payload[payload_index+i]
                     ));
              end
            end
            payload_index += count;
          end
          if (row_damaged !== any_damage) begin
            fail($sformatf(
                 "frame %0d row at word %0d damaged flag %b, expected %b",
                 expected_frames[0].id,
                 payload_index,
                 row_damaged,
                 any_damage
                 ));
          end
          if (row_damaged) damaged_rows++;
          if (row_end_valid) begin
            if (payload_index != expected_frames[0].payload.size()) fail("END before last word");
            if (row_end !== expected_frames[0].end_word) fail("END word differs");
            void'(expected_frames.pop_front());
            in_frame = 1'b0;
            frames_checked++;
          end
        end
      end

      // Control words in order, one each
      if (ack.valid) begin
        if (expected_acks.size() == 0) fail("unexpected ACK");
        if (ack.seq !== expected_acks[0]) fail("ACK number differs");
        void'(expected_acks.pop_front());
        controls_checked++;
      end
      if (nack.valid) begin
        if (expected_nacks.size() == 0) fail("unexpected or repeated NACK");
        if (nack.seq !== expected_nacks[0].seq || nack.recovery !== expected_nacks[0].recovery) begin
          fail("NACK differs");
        end
        void'(expected_nacks.pop_front());
        controls_checked++;
      end
      for (int vc = 0; vc < VCS; vc++) begin
        if (fct[vc].valid) begin
          if (expected_fcts[vc].size() == 0) fail($sformatf("unexpected FCT on VC %0d", vc));
          if (fct[vc].limit !== expected_fcts[vc][0]) fail($sformatf("FCT on VC %0d differs", vc));
          void'(expected_fcts[vc].pop_front());
          controls_checked++;
        end
      end
      if (lset_valid) begin
        if (expected_lsets.size() == 0) fail("unexpected LSET");
        for (int i = 0; i < LSET_WORDS; i++) begin
          if (lset_words[i] !== expected_lsets[0][i]) fail($sformatf("LSET word %0d differs", i));
        end
        void'(expected_lsets.pop_front());
        controls_checked++;
      end
    end
  end

  function automatic int outstanding();
    int total = expected_frames.size() + expected_acks.size() + expected_nacks.size() +
        expected_lsets.size() + pending.size();
    for (int vc = 0; vc < VCS; vc++) total += expected_fcts[vc].size();
    return total;
  endfunction

  // Occupancy peaks of the two gearboxes
  int tx_peak;
  int rx_peak;
  always @(posedge clk) begin
    if (int'(u_tx.fifo_count) > tx_peak) tx_peak = int'(u_tx.fifo_count);
    if (int'(u_rx.u_row_former.fifo_count) > rx_peak) rx_peak = int'(u_rx.u_row_former.fifo_count);
  end

  function automatic logic [LANES-1:0] powered_lanes();
    logic [LANES-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++) lanes[lane] = powered[lane];
    return lanes;
  endfunction

  // Lane-set change on a running link: lanes that join are powered and deskewed first, the map
  // switches at the next ALIGN pair, and lanes that leave are powered down once both ends switched
  task automatic reconfigure(logic [LANES-1:0] map, logic [LANES-1:0] hot, bit merge);
    logic [LANES-1:0] keep = map | hot;
    logic [LANES-1:0] joining = keep & ~powered_lanes();
    int wait_cycles = 0;
    if (joining != '0) begin
      for (int lane = 0; lane < LANES; lane++) if (joining[lane]) powered[lane] = 1'b1;
      lane_active <= lane_active | joining;
      rx_set <= rx_set | joining;
      @(posedge clk);
      while ((deskewed & joining) != joining) begin
        @(posedge clk);
        if (++wait_cycles > 4 * (align_rows + 2) + 100) fail("joining lanes did not deskew");
      end
    end

    wait_cycles = 0;
    tx_map_next <= map;
    hot_map <= hot;

    // Time a merged switch to land while the second row of a regular pair is built
    if (merge) begin
      @(posedge clk);
      while (u_tx.row_state_r != 1'b1) @(posedge clk);
    end
    switch_now <= 1'b1;
    @(posedge clk);
    switch_now <= 1'b0;
    while (tx_map !== map) begin
      @(posedge clk);
      if (++wait_cycles > 8) fail("transmit map did not switch at the next lane row");
    end
    wait_cycles = 0;
    while (rx_map !== map) begin
      @(posedge clk);
      if (++wait_cycles > 4 * (MAX_SKEW + 16)) fail("receive map did not follow the switch");
    end

    for (int lane = 0; lane < LANES; lane++) if (!keep[lane]) powered[lane] = 1'b0;
    lane_active <= lane_active & keep;
    rx_set <= rx_set & keep;
    repeat (3) @(posedge clk);
    if (deskewed !== rx_set) begin
      fail($sformatf("deskewed lanes %b, receive set %b", deskewed, rx_set));
    end
  endtask

  // Map of K lanes with a random hot subset of the others
  function automatic void pick_set(int width, output logic [LANES-1:0] map,
                                   output logic [LANES-1:0] hot);
    int order[LANES];
    for (int lane = 0; lane < LANES; lane++) order[lane] = lane;
    order.shuffle();
    map = '0;
    hot = '0;
    for (int i = 0; i < LANES; i++) begin
      if (i < width) map[order[i]] = 1'b1;
      else hot[order[i]] = 1'($urandom_range(1));
    end
  endfunction

  int last_report;

  initial begin
    int wait_cycles;
    int seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("align_interval=%d", align_interval));
    align_rows = (align_interval < ALIGN_INTERVAL_MIN) ? ALIGN_INTERVAL_MIN : align_interval;
    void'($urandom(seed));
    $display("mlane: LANES=%0d VCS=%0d FRAME_WORDS=%0d align_interval=%0d (%0d rows) seed=%0d",
             LANES, VCS, FRAME_WORDS, align_interval, align_rows, seed);

    for (int lane = 0; lane < LANES; lane++) skew[lane] = $urandom_range(MAX_SKEW);
    if (LANES > 1) begin
      // Put the full skew range between two lanes
      int order[LANES];
      for (int lane = 0; lane < LANES; lane++) order[lane] = lane;
      order.shuffle();
      skew[order[0]] = 0;
      skew[order[1]] = MAX_SKEW;
    end
    $display("mlane: lane skews %p", skew);
    for (int lane = 0; lane < LANES; lane++) powered[lane] = 1'b1;
    lane_active = '1;
    tx_map_next = '1;
    hot_map = '0;
    switch_now = 1'b0;
    tag = 4'($urandom);
    rx_set = '1;
    grp_mode = '0;
    grp_count = '0;
    grp_words = '0;
    grp_control = '0;
    rx_valid = '0;
    rx_word = '0;
    rx_k = '0;
    rx_damaged = '0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // Wait for every lane to join the set
    wait_cycles = 0;
    while (deskewed !== '1) begin
      @(posedge clk);
      if (++wait_cycles > 4 * (align_rows + 2) + 100) fail("lanes did not deskew");
    end
    if (rx_map !== '1) fail("receive map is not every lane after the first ALIGN pair");
    if (align_tag !== tag) fail("ALIGN tag differs");
    $display("mlane: all lanes deskewed after %0d cycles", cycles);
    repeat (4) @(posedge clk);
    checking   = 1'b1;
    traffic_on = 1'b1;
    damage_on  = DAMAGE_PERCENT > 0;

    // Random traffic, back-to-back bursts, then lane-set changes in mid-traffic
    while (generated < GROUPS / 4) @(posedge clk);
    stress = 1'b1;
    $display("mlane: back-to-back bursts from group %0d", generated);
    while (generated < GROUPS / 2) @(posedge clk);
    stress = 1'b0;
    $display("mlane: bursts done, gearbox peaks %0d words transmit, %0d receive", tx_peak, rx_peak);

    begin
      int changes;
      changes = (LANES > 1) ? LANES : 1;
      for (int change = 0; change < changes; change++) begin
        logic [LANES-1:0] map;
        logic [LANES-1:0] hot;
        while (generated < GROUPS / 2 + change * (GROUPS / 2) / (changes + 1)) @(posedge clk);
        if (change == changes - 1) begin
          map = '1;
          hot = '0;
        end else begin
          pick_set(LANES - 1 - change, map, hot);
        end
        reconfigure(map, hot, change == 0);
        $display("mlane: map %b hot %b at group %0d, %0d frames checked", map, hot, generated,
                 frames_checked);
      end
    end

    // Lose an ALIGN pair on each lane in turn while every lane is active. The lane stays in the
    // set, its frame words stay in place, and it counts one deskew error.
    if (LANES > 1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lose_armed[lane] = 1'b1;
        wait_cycles = 0;
        while (lose_armed[lane] || deskew_expected[lane] != 0) begin
          @(posedge clk);
          if (deskewed !== '1) fail($sformatf("deskewed lanes %b after a lost pair on lane %0d",
                                              deskewed, lane));
          if (++wait_cycles > 2 * (align_rows + 2) + 100) begin
            fail($sformatf("lost pair on lane %0d: %0d deskew errors missing", lane,
                           deskew_expected[lane]));
          end
        end
        repeat (10) @(posedge clk);
      end
      if (lost_pairs == 0) fail("no ALIGN pair was lost");
      $display("mlane: %0d ALIGN pairs lost, each lane kept in the set", lost_pairs);
    end

    while (generated < GROUPS) begin
      @(posedge clk);
      if (generated >= last_report + 1000) begin
        last_report = generated;
        $display("mlane: %0d groups sent, %0d frames and %0d control words checked", generated,
                 frames_checked, controls_checked);
      end
    end

    // Drain
    wait_cycles = 0;
    while (outstanding() != 0 || frame_open) begin
      @(posedge clk);
      if (++wait_cycles > 2000) begin
        fail($sformatf(
             "%0d frames, %0d ACKs, %0d NACKs, %0d LSETs never arrived",
             expected_frames.size(),
             expected_acks.size(),
             expected_nacks.size(),
             expected_lsets.size()
             ));
      end
    end
    repeat (50) @(posedge clk);
    if (seen_crc_errors != expected_crc_errors) begin
      fail($sformatf("%0d CRC-8 errors counted, %0d sent", seen_crc_errors, expected_crc_errors));
    end
    if (DAMAGE_PERCENT > 0 && damaged_rows == 0) fail("no damaged row was seen");
    if (slips_done == 0) fail("no ALIGN word was slipped");
    if (tx_expected.size() != 0) fail($sformatf("%0d words never left the transmitter", tx_expected.size()));
    for (int width = 1; width <= LANES; width++) begin
      if (rows_by_width[width] == 0) fail($sformatf("no lane row of %0d stripe words", width));
    end
    if (merged_runs == 0) fail("no switching pair was sent right after another pair");
    $display("mlane: %0d stripe words checked on the lanes, %0d ALIGN pairs (%0d merged into the run before), rows by width %p",
             stripe_words_checked, align_pairs, merged_runs, rows_by_width);
    $display("mlane: gearbox peaks %0d words transmit, %0d receive", tx_peak, rx_peak);

    // Put the latest lane 19 or more words behind the earliest on an idle link, then bring it back
    if (LANES > 1) begin
      int late_lane = 0;
      logic [LANES-1:0] errors_seen = '0;
      checking  = 1'b0;
      damage_on = 1'b0;
      for (int lane = 1; lane < LANES; lane++) if (skew[lane] > skew[late_lane]) late_lane = lane;
      extra_words[late_lane] = 5;
      wait_cycles = 0;
      while (deskewed[late_lane] || errors_seen[late_lane] == 1'b0) begin
        @(posedge clk);
        errors_seen |= deskew_error;
        if (++wait_cycles > 3 * (align_rows + 2) + 100) begin
          fail($sformatf("lane %0d, 5 words later, kept deskewed %b, deskew errors %b", late_lane,
                         deskewed, errors_seen));
        end
      end
      repeat (2 * (align_rows + 2)) begin
        @(posedge clk);
        errors_seen |= deskew_error;
      end
      if (errors_seen != (LANES)'(1) << late_lane) begin
        fail($sformatf("deskew errors %b, only lane %0d is out of range", errors_seen, late_lane));
      end
      $display("mlane: lane %0d left the set with a deskew error %0d words out of range", late_lane,
               5);
      dropped_words[late_lane] = 5;
      wait_cycles = 0;
      while (deskewed !== '1) begin
        @(posedge clk);
        if (++wait_cycles > 4 * (align_rows + 2) + 100) fail("lane did not rejoin in range");
      end
      $display("mlane: lane %0d rejoined %0d cycles after it came back in range", late_lane,
               wait_cycles);
    end
    // Bring the earliest lane up just before a switching pair that follows a regular pair by a
    // few rows, so its first mark is the switching pair's while the set releases the regular one
    if (LANES > 1) begin
      int join_lane = 0;
      int watch_lane;
      int gap;
      int pair_start;
      int pair_gap;
      logic [3:0] new_tag;
      logic [LANES-1:0] others;
      logic [LANES-1:0] errors_seen = '0;
      for (int lane = 1; lane < LANES; lane++) if (skew[lane] < skew[join_lane]) join_lane = lane;
      others = ~((LANES)'(1) << join_lane);
      watch_lane = (join_lane == 0) ? 1 : 0;
      reconfigure(others, '0, 0);

      // Wait for the first word of a regular pair at the transmitter
      while (!(tx_k[watch_lane][0] && tx_word[watch_lane][7:0] == CODE_ALIGN &&
               !tx_word[watch_lane][23])) begin
        @(posedge clk);
      end
      pair_start = cycles;
      gap = 2 + int'($urandom_range(8));
      repeat (gap) @(posedge clk);
      new_tag = tag + 4'd1;
      tag <= new_tag;
      switch_now <= 1'b1;
      powered[join_lane] = 1'b1;
      lane_active <= lane_active | ~others;
      hot_map <= ~others;
      rx_set <= rx_set | ~others;
      @(posedge clk);
      switch_now <= 1'b0;
      while (!(tx_k[watch_lane][0] && tx_word[watch_lane][7:0] == CODE_ALIGN &&
               tx_word[watch_lane][19:16] == new_tag)) begin
        @(posedge clk);
      end
      pair_gap = cycles - pair_start;
      if (pair_gap < 3 || pair_gap > 16) fail($sformatf("switching pair %0d rows after the regular pair", pair_gap));

      // The lane must join at the switching pair's release, not the regular pair's
      wait_cycles = 0;
      while (!deskewed[join_lane]) begin
        @(posedge clk);
        errors_seen |= deskew_error;
        if (++wait_cycles > 4 * (align_rows + 2) + 100) fail("lane did not join after the switch");
      end
      if (align_tag !== new_tag) begin
        fail($sformatf("lane %0d joined at the release of tag %h, before the switching pair (tag %h)",
                       join_lane, align_tag, new_tag));
      end
      repeat (2 * (align_rows + 2)) begin
        @(posedge clk);
        errors_seen |= deskew_error;
      end
      if (errors_seen != '0) fail($sformatf("deskew errors %b after the join", errors_seen));
      if (!deskewed[join_lane]) fail("joined lane left the set");
      $display("mlane: lane %0d came up at a switching pair %0d rows after a regular pair and joined at it",
               join_lane, pair_gap);
    end

    $display(
        "mlane: %0d frames, %0d rows, %0d control words, %0d damaged words (%0d rows), %0d ALIGN slips, %0d CRC-8 errors, %0d start-up damage rows",
        frames_checked, rows_checked, controls_checked, damage_done, damaged_rows, slips_done,
        seen_crc_errors, orphan_rows);
    $display("TEST PASSED");
    $finish;
  end

endmodule
