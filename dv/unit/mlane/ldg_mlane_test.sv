// Multi-lane transmit and receive test

module ldg_mlane_test
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int SEED = 1,
    parameter int GROUPS = 4000,
    parameter int ALIGN_INTERVAL = 32,
    parameter int DAMAGE_PERCENT = 1
);

  localparam int GROUP_WORDS = LANES + 2;
  localparam int GROUP_COUNT_BITS = $clog2(GROUP_WORDS + 1);
  localparam int ROW_COUNT_BITS = $clog2(LANES + 1);
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int BASE_DELAY = 2;
  localparam int MAX_SKEW = 16;
  localparam int MAX_SPREAD = 17;
  localparam int CYCLE_LIMIT = 40 * GROUPS + 20000;
  localparam realtime PERIOD = 12.8ns;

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
  logic [2:0][WORD_BITS-1:0] lset_words;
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
      .i_align_interval(8'(ALIGN_INTERVAL)),
      .i_tag(tag),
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
  word_t expected_lsets[$][3];
  bit damaged_positions[int];
  int expected_crc_errors;
  int seen_crc_errors;
  group_t pending[$];

  // Generator state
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

  // Build the next group or groups of the stream
  function automatic void generate_groups();
    group_t group;
    int pick = $urandom_range(99);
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
      word_t trio[3];
      trio[0] = seal_control(CODE_LSET, 8'($urandom_range(1, 3)), 8'($urandom));
      trio[1] = seal_control(CODE_LSET_ROLES, 8'($urandom), 8'($urandom));
      trio[2] = seal_control(CODE_LSET_DIRS, 8'($urandom), 8'($urandom));
      for (int i = 0; i < 3; i++) begin
        group.mode = 2'd2;
        group.count = 1;
        group.words[0] = trio[i];
        group.control[0] = 1'b1;
        pending.push_back(group);
      end
      expected_lsets.push_back(trio);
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
      if (row_words < GROUP_WORDS && $urandom_range(3) == 0) add_control(group);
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
      if ($urandom_range(3) == 0) add_control(group);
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
        void'(pending.pop_front());
        offer = 1'b0;
      end
      if (!offer && traffic_on) begin
        if (pending.size() == 0 && (generated < GROUPS || frame_open)) begin
          generate_groups();
          generated++;
        end
        offer = (pending.size() != 0) && ($urandom_range(99) < 85);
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

  // Lane channels with skew and ALIGN slips
  typedef struct {
    word_t   word;
    kflags_t k;
  } lane_word_t;

  lane_word_t channel[LANES][$];
  int skew[LANES];
  int slip[LANES];
  bit slipped[LANES];
  bit started[LANES];
  int slips_done;
  int damage_done;
  bit damage_on;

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
      if (!rst_n) begin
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
        if (!drop) channel[lane].push_back(item);
        if (repeat_word) channel[lane].push_back(item);
        if (channel[lane].size() > BASE_DELAY + skew[lane]) started[lane] = 1'b1;
      end

      // Deliver one word a cycle once the lane is up
      if (rst_n && started[lane] && channel[lane].size() != 0) begin
        lane_word_t out;
        bit damage;
        out = channel[lane].pop_front();
        damage = damage_on && (out.k == K_DATA) && ($urandom_range(999) < 10 * DAMAGE_PERCENT);
        if (damage) begin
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
      if (|deskew_error) fail($sformatf("deskew error %b without misalignment", deskew_error));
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
        for (int i = 0; i < 3; i++) begin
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

  // Map switch on a running link
  task automatic switch_map(logic [LANES-1:0] map);
    int wait_cycles = 0;
    tx_map_next <= map;
    hot_map <= ~map;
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
  endtask

  int last_report;

  initial begin
    int wait_cycles;
    int seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("mlane: LANES=%0d VCS=%0d FRAME_WORDS=%0d ALIGN_INTERVAL=%0d seed=%0d", LANES, VCS,
             FRAME_WORDS, ALIGN_INTERVAL, seed);

    for (int lane = 0; lane < LANES; lane++) skew[lane] = $urandom_range(MAX_SKEW);
    $display("mlane: lane skews %p", skew);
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
      if (++wait_cycles > 4 * (ALIGN_INTERVAL + 2) + 100) fail("lanes did not deskew");
    end
    if (rx_map !== '1) fail("receive map is not every lane after the first ALIGN pair");
    if (align_tag !== tag) fail("ALIGN tag differs");
    $display("mlane: all lanes deskewed after %0d cycles", cycles);
    repeat (4) @(posedge clk);
    checking   = 1'b1;
    traffic_on = 1'b1;
    damage_on  = DAMAGE_PERCENT > 0;

    // Run traffic, with map switches where there is more than one lane
    while (generated < GROUPS) begin
      @(posedge clk);
      if (LANES > 1 && generated == GROUPS / 3 && tx_map == '1) begin
        logic [LANES-1:0] map;
        do map = LANES'($urandom); while (map == '0 || map == '1);
        switch_map(map);
        $display("mlane: switched to map %b at group %0d, %0d frames checked", map, generated,
                 frames_checked);
      end
      if (LANES > 1 && generated == 2 * GROUPS / 3 && tx_map != '1) begin
        switch_map('1);
        $display("mlane: switched back to every lane at group %0d, %0d frames checked", generated,
                 frames_checked);
      end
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
    $display(
        "mlane: %0d frames, %0d rows, %0d control words, %0d damaged words (%0d rows), %0d ALIGN slips, %0d CRC-8 errors, %0d start-up damage rows",
        frames_checked, rows_checked, controls_checked, damage_done, damaged_rows, slips_done,
        seen_crc_errors, orphan_rows);
    $display("TEST PASSED");
    $finish;
  end

endmodule
