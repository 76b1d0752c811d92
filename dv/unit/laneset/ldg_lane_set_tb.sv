// Lane set handshake test

module ldg_lane_set_tb
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int SEED  = 1
);

  localparam realtime PERIOD = 12.8ns;
  localparam int ENDS = 2;
  localparam int CYCLE_LIMIT = 400000;
  localparam int ALIGN_PERIOD = 70;
  localparam int QUIET_CYCLES = 16;
  localparam int INIT_CYCLES = 150;
  localparam int SETTLE_CYCLES = 300;

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;

  typedef struct {
    int due;
    bit is_align;
    map_t lanes;
    word_t [LSET_WORDS-1:0] words;
    map_t map;
    logic [3:0] tag;
    logic [7:0] interval;
  } message_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // Link reset of one end alone, and the far-end reset that the other end sees
  logic end_rst_n[ENDS];
  logic far_reset[ENDS];

  // Ports of both ends
  field_t cfg_role[ENDS];
  field_t cfg_dir[ENDS];
  logic [7:0] cfg_interval[ENDS];
  logic commit[ENDS];
  logic master[ENDS];
  bit equal_masters;
  logic commit_done[ENDS];
  logic commit_refused[ENDS];
  map_t lane_active[ENDS];
  map_t deskewed[ENDS];
  map_t rx_map[ENDS];
  logic rx_align_seen[ENDS];
  logic [3:0] rx_align_tag[ENDS];
  logic align_sent[ENDS];
  field_t lane_role[ENDS];
  field_t lane_dir[ENDS];
  field_t table_role[ENDS];
  field_t table_dir[ENDS];
  logic [7:0] table_interval[ENDS];
  logic [7:0] tx_interval[ENDS];
  logic [7:0] rx_interval[ENDS];
  logic rx_new_valid[ENDS];
  logic [3:0] rx_tag_new[ENDS];
  logic [7:0] rx_interval_new[ENDS];
  map_t tx_map[ENDS];
  map_t tx_map_next[ENDS];
  logic switch_now[ENDS];
  logic tx_queued[ENDS];
  logic take_hold[ENDS];
  map_t hot_map[ENDS];
  map_t rx_set[ENDS];
  logic [3:0] tag[ENDS];
  logic link_up[ENDS];
  logic replay_hold[ENDS];
  logic auto_switched[ENDS];
  logic [5:0] frame_limit_rows[ENDS];
  logic lset_valid[ENDS];
  logic lset_ready[ENDS];
  word_t [LSET_WORDS-1:0] lset_words[ENDS];
  logic lset_in_valid[ENDS];
  word_t [LSET_WORDS-1:0] lset_in_words[ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    ldg_lane_set #(
        .LANES(LANES)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n && end_rst_n[e]),
        .i_far_reset(far_reset[e]),
        .i_cfg_role(cfg_role[e]),
        .i_cfg_dir(cfg_dir[e]),
        .i_cfg_interval(cfg_interval[e]),
        .i_cfg_master(master[e]),
        .i_commit(commit[e]),
        .o_commit_done(commit_done[e]),
        .o_commit_refused(commit_refused[e]),
        .i_lane_active(lane_active[e]),
        .i_deskewed(deskewed[e]),
        .i_rx_map(rx_map[e]),
        .i_rx_align_seen(rx_align_seen[e]),
        .i_rx_align_tag(rx_align_tag[e]),
        .i_align_sent(align_sent[e]),
        .o_lane_role(lane_role[e]),
        .o_lane_dir(lane_dir[e]),
        .o_table_role(table_role[e]),
        .o_table_dir(table_dir[e]),
        .o_table_interval(table_interval[e]),
        .i_tx_map(tx_map[e]),
        .o_tx_map_next(tx_map_next[e]),
        .o_switch_now(switch_now[e]),
        .i_tx_queued(tx_queued[e]),
        .o_take_hold(take_hold[e]),
        .o_hot_map(hot_map[e]),
        .o_rx_set(rx_set[e]),
        .o_tag(tag[e]),
        .o_tx_interval(tx_interval[e]),
        .o_rx_interval(rx_interval[e]),
        .o_rx_new_valid(rx_new_valid[e]),
        .o_rx_tag_new(rx_tag_new[e]),
        .o_rx_interval_new(rx_interval_new[e]),
        .o_link_up(link_up[e]),
        .o_replay_hold(replay_hold[e]),
        .o_auto_switched(auto_switched[e]),
        .o_frame_limit_rows(frame_limit_rows[e]),
        .o_lset_valid(lset_valid[e]),
        .i_lset_ready(lset_ready[e]),
        .o_lset_words(lset_words[e]),
        .i_lset_valid(lset_in_valid[e]),
        .i_lset_words(lset_in_words[e])
    );
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  // Cycle watchdog of each case
  int cycle;
  int case_start;
  always @(posedge clk) begin
    cycle++;
    if (cycle - case_start > CYCLE_LIMIT) fail("watchdog expired");
  end

  // Reference helpers, from the specification
  function automatic map_t role_map(field_t roles, lane_role_e role);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) map[lane] = roles[lane] == role;
    return map;
  endfunction

  function automatic map_t powered(field_t roles);
    return role_map(roles, ROLE_ACTIVE) | role_map(roles, ROLE_HOT);
  endfunction

  function automatic map_t dir_map(field_t dirs, bit outbound);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = (dirs[lane] == DIR_BOTH) || (dirs[lane] == (outbound ? DIR_OUT : DIR_IN));
    end
    return map;
  endfunction

  function automatic field_t fill_roles(lane_role_e role);
    field_t roles;
    for (int lane = 0; lane < LANES; lane++) roles[lane] = role;
    return roles;
  endfunction

  // Link state driven by the test
  map_t broken[ENDS];  // direction from end e
  map_t deskew_fault[ENDS];
  bit calm;
  int lose_request_word[ENDS];  // word index to damage in the next request, -1 none
  int lose_answer_word[ENDS];
  int lost_count;
  int refuse_sent[ENDS];
  int min_delay = 40;
  int max_delay = 60;

  // Link-reset flags of an end's lanes, carried in their INIT words until the
  // lane is up again. The far end takes one while none of its lanes is up.
  bit flag_due[ENDS][LANES];
  int flag_at[LANES];
  int init_need[LANES];
  bit far_window[ENDS];
  int far_resets[ENDS];
  int far_flags_late[ENDS];

  // Link model
  message_t channel[ENDS][$];
  int last_due[ENDS];
  int send_wait[ENDS];
  bit sending[ENDS];
  int align_count[ENDS];
  bit pair_second[ENDS];
  bit switch_pending[ENDS];
  int quiet_count[ENDS][LANES];
  int init_count[LANES];
  bit deskew_join[ENDS];
  field_t last_dir[ENDS];
  int wake_count[ENDS];

  function automatic void push(int from, message_t message);
    message.due = cycle + int'($urandom_range(max_delay, min_delay));
    if (message.due <= last_due[from]) message.due = last_due[from] + 1;
    last_due[from] = message.due;
    channel[from].push_back(message);
  endfunction

  // Damage one word so that the receiver drops the set
  function automatic bit lset_lost(int from, word_t [LSET_WORDS-1:0] words);
    int index;
    index = (words[0][9:8] == LSET_REQUEST) ? lose_request_word[from] : lose_answer_word[from];
    if (index < 0) return 1'b0;
    words[index][20] = ~words[index][20];
    if (crc8_ok(words[index])) fail("damaged LSET word still passes its CRC-8");
    if (words[0][9:8] == LSET_REQUEST) lose_request_word[from] = -1;
    else lose_answer_word[from] = -1;
    lost_count++;
    return 1'b1;
  endfunction

  // Interval that a lane receiver takes for the gap after a pair, by its tag
  // The pair is checked against the interval that the far end's transmitter
  // sent it with, and the set it names must be the one in force afterwards.
  int interval_checks[ENDS];
  int interval_due[ENDS];
  logic [7:0] interval_expected[ENDS];
  logic [3:0] interval_tag[ENDS];
  int lset_taken_at[ENDS];

  function automatic void check_align_interval(int e, message_t message);
    logic [7:0] taken;
    taken = (rx_new_valid[e] && rx_tag_new[e] == message.tag) ? rx_interval_new[e] :
        rx_interval[e];
    if (taken != message.interval) begin
      fail($sformatf("end %0d takes interval %0d for a pair with tag %0d sent at interval %0d", e,
                     taken, message.tag, message.interval));
    end
    interval_checks[e]++;
    interval_due[e] = cycle + 2;
    interval_expected[e] = message.interval;
    interval_tag[e] = message.tag;
  endfunction

  // Clear what an end sends and what it has taken from the far end
  task automatic clear_end(int e);
    sending[e] = 0;
    align_count[e] = 0;
    pair_second[e] = 0;
    switch_pending[e] = 0;
    tx_map[e] <= '1;
    align_sent[e] <= 1'b0;
    lset_ready[e] <= 1'b0;
    lset_in_valid[e] <= 1'b0;
    rx_map[e] <= '0;
    rx_align_tag[e] <= '0;
    rx_align_seen[e] <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENDS; e++) begin
        channel[e].delete();
        last_due[e] = 0;
        clear_end(e);
        lset_in_words[e] <= '0;
        lane_active[e] <= '1;
        deskewed[e] <= '1;
        for (int lane = 0; lane < LANES; lane++) quiet_count[e][lane] = 0;
        last_dir[e] = '0;
      end
      for (int lane = 0; lane < LANES; lane++) init_count[lane] = 0;
    end else begin
      for (int e = 0; e < ENDS; e++) begin
        automatic int far = 1 - e;
        automatic message_t message;

        // Hold an end in its own link reset: lanes down, nothing sent or taken
        // Words it sent before the reset are still on the line.
        if (!end_rst_n[e]) begin
          clear_end(e);
          lane_active[e] <= '0;
          while (channel[far].size() != 0 && channel[far][0].due <= cycle) begin
            void'(channel[far].pop_front());
          end
          continue;
        end

        // Transmitter ALIGN pairs, at once after o_switch_now
        align_sent[e] <= 1'b0;
        if (pair_second[e]) begin
          pair_second[e] = 0;
          align_sent[e] <= 1'b1;
          if (switch_now[e]) switch_pending[e] = 1;
        end else if (align_count[e] >= ALIGN_PERIOD || switch_pending[e] || switch_now[e]) begin
          tx_map[e] <= tx_map_next[e];
          message = '{default: '0};
          message.is_align = 1;
          message.lanes = lane_active[e] | tx_map[e] | hot_map[e] | tx_map_next[e];
          message.map = tx_map_next[e];
          message.tag = tag[e];
          message.interval = tx_interval[e];
          push(e, message);
          pair_second[e] = 1;
          align_count[e] = 0;
          switch_pending[e] = 0;
        end else begin
          align_count[e]++;
        end

        // LSET rows go out on map and hot lanes, with backpressure
        // The link layer drops the LSET row it is sending at a far-end reset
        lset_ready[e] <= 1'b0;
        if (far_reset[e]) begin
          sending[e] = 0;
        end else if (lset_valid[e] && !sending[e] && !lset_ready[e]) begin
          sending[e]   = 1;
          send_wait[e] = 3 + int'($urandom_range(4));
        end else if (sending[e]) begin
          send_wait[e]--;
          if (send_wait[e] == 0) begin
            sending[e] = 0;
            lset_ready[e] <= 1'b1;
            if (lset_words[e][0][9:8] == LSET_REFUSE) refuse_sent[e]++;
            if (!lset_lost(e, lset_words[e])) begin
              message = '{default: '0};
              message.lanes = (tx_map[e] | hot_map[e]) & lane_active[e];
              message.words = lset_words[e];
              push(e, message);
            end
          end
        end

        // Deliver from the far end
        rx_align_seen[e] <= 1'b0;
        lset_in_valid[e] <= 1'b0;
        deskew_join[e] = 0;
        if (channel[far].size() != 0 && channel[far][0].due <= cycle) begin
          automatic map_t usable;
          message = channel[far].pop_front();
          usable  = message.lanes & ~broken[far] & rx_set[e] & lane_active[e];
          if (message.is_align) begin
            if (usable != '0) begin
              check_align_interval(e, message);
              rx_map[e] <= message.map;
              rx_align_tag[e] <= message.tag;
              rx_align_seen[e] <= 1'b1;
              deskew_join[e] = 1;
            end
          end else if ((usable & deskewed[e]) != '0) begin
            lset_in_valid[e] <= 1'b1;
            lset_in_words[e] <= message.words;
            lset_taken_at[e] = cycle;
          end
        end
      end

      // Raise a far-end reset for one cycle
      far_reset[0] <= 1'b0;
      far_reset[1] <= 1'b0;

      // Lanes drop at once on a broken inbound direction or power-down, and
      // after the quiet time when the far end stops
      for (int lane = 0; lane < LANES; lane++) begin
        automatic map_t powered0 = powered(lane_role[0]);
        automatic map_t powered1 = powered(lane_role[1]);
        automatic bit   both_powered = powered0[lane] && powered1[lane];
        automatic bit healthy = !broken[0][lane] && !broken[1][lane] && end_rst_n[0] &&
            end_rst_n[1];
        for (int e = 0; e < ENDS; e++) begin
          automatic int far = 1 - e;
          if (!lane_active[far][lane] || broken[e][lane]) quiet_count[e][lane]++;
          else quiet_count[e][lane] = 0;
          if (broken[far][lane] || !(e == 0 ? powered0[lane] : powered1[lane]) ||
              quiet_count[e][lane] > QUIET_CYCLES) begin
            lane_active[e][lane] <= 1'b0;
          end
        end
        if (both_powered && healthy && !lane_active[0][lane] && !lane_active[1][lane]) begin
          init_count[lane]++;

          // Take the far end's link-reset flag from the INIT words
          for (int e = 0; e < ENDS; e++) begin
            if (flag_due[1-e][lane] && init_count[lane] == flag_at[lane]) begin
              flag_due[1-e][lane] = 0;
              if (lane_active[e] == '0) begin
                $display("lane_set_tb: end %0d takes the far end's reset on lane %0d at cycle %0d",
                         e, lane, cycle);
                far_reset[e] <= 1'b1;
                far_resets[e]++;
                far_window[1-e] = 0;
              end else begin
                far_flags_late[e]++;
              end
            end
          end
          if (init_count[lane] >= init_need[lane]) begin
            lane_active[0][lane] <= 1'b1;
            lane_active[1][lane] <= 1'b1;
            init_count[lane] = 0;
            init_need[lane] = INIT_CYCLES;
            flag_due[0][lane] = 0;
            flag_due[1][lane] = 0;
          end
        end else begin
          init_count[lane] = 0;
        end
      end

      // A one-way lane that is given its quiet direction again restarts
      for (int e = 0; e < ENDS; e++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (last_dir[e][lane] != DIR_BOTH && lane_dir[e][lane] != last_dir[e][lane]) begin
            lane_active[0][lane] <= 1'b0;
            lane_active[1][lane] <= 1'b0;
            wake_count[e]++;
          end
          last_dir[e][lane] = lane_dir[e][lane];
        end
      end

      // Receive lanes deskew at the next ALIGN pair
      for (int e = 0; e < ENDS; e++) begin
        automatic map_t keep = deskewed[e] & rx_set[e] & lane_active[e] & ~broken[1-e];
        if (deskew_join[e]) keep = rx_set[e] & lane_active[e] & ~broken[1-e];
        if (!end_rst_n[e]) keep = '0;
        deskewed[e] <= keep & ~deskew_fault[e];
      end
    end
  end

  // Transmit queue: a frame taken while the link is up and takes are allowed
  // keeps the queue busy for a random number of cycles
  int queue_left[ENDS];
  int limit_holds[ENDS];
  int limit_down_switches[ENDS];

  always @(posedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (!rst_n) begin
        queue_left[e] = 0;
      end else if (link_up[e] && !take_hold[e] && $urandom_range(7) == 0) begin
        automatic int frame = 1 + int'($urandom_range(60));
        if (frame > queue_left[e]) queue_left[e] = frame;
      end else if (link_up[e] && queue_left[e] != 0) begin
        queue_left[e]--;
      end
      tx_queued[e] <= queue_left[e] != 0;
    end
  end

  // Frame limit in rows of a transmit map
  function automatic int map_limit(map_t map);
    int words = 32 * $countones(map) < frame_words(LANES) ? 32 * $countones(map) :
        frame_words(LANES);
    return words / LANES;
  endfunction

  // A switch that changes the frame limit with the link up waits for an empty
  // queue and blocks new frames. Any other switch goes at once.
  logic queued_before[ENDS];

  always @(posedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (rst_n && switch_now[e]) begin
        if (map_limit(tx_map_next[e]) != map_limit(tx_map[e])) begin
          if (link_up[e]) begin
            if (!take_hold[e]) fail($sformatf("end %0d changes its frame limit taking frames", e));
            if (tx_queued[e] || queued_before[e]) begin
              fail($sformatf("end %0d changes its frame limit with frames queued", e));
            end
            limit_holds[e]++;
          end else begin
            limit_down_switches[e]++;
          end
        end else if (take_hold[e]) begin
          fail($sformatf("end %0d holds frames for a switch that keeps the limit", e));
        end
      end
      queued_before[e] = tx_queued[e];
    end
  end

  // Commit answers
  int outstanding[ENDS];
  int done_count[ENDS];
  int refused_count[ENDS];
  int auto_switch_count[ENDS];
  bit hold_seen[ENDS];
  int link_drops[ENDS];
  int requests_sent[ENDS];
  int answers_sent[ENDS];
  int first_request_cycle[ENDS];
  logic [7:0] last_request_tag[ENDS];
  logic [7:0] last_answer_tag[ENDS];
  logic [7:0] last_answer_interval[ENDS];
  logic [7:0] last_request_interval[ENDS];
  int awaits_checked[ENDS];
  logic link_up_before[ENDS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENDS; e++) begin
        if (commit_done[e] || commit_refused[e]) begin
          if (outstanding[e] == 0) fail($sformatf("end %0d answered a commit it did not get", e));
          outstanding[e]--;
        end
        if (commit_done[e]) done_count[e]++;
        if (commit_refused[e]) refused_count[e]++;
        if (auto_switched[e]) auto_switch_count[e]++;
        if (replay_hold[e]) hold_seen[e] = 1;
        if (link_up_before[e] && !link_up[e]) link_drops[e]++;
        link_up_before[e] = link_up[e];

        // Count LSET words as they leave
        // From the first copy of a request, and of an accept of a manual
        // request, the set is awaited from the far end with its interval.
        if (lset_ready[e]) begin
          automatic word_t header = lset_words[e][0];
          automatic word_t interval_word = lset_words[e][3];
          automatic bit first_copy;
          if (interval_word[7:0] != CODE_LSET_INTERVAL || interval_word[23:16] != 8'h00 ||
              !crc8_ok(interval_word)) begin
            fail($sformatf("end %0d LSET interval word %08x", e, interval_word));
          end
          if (header[9:8] == LSET_REQUEST) begin
            first_copy = requests_sent[e] == 0 || header[23:16] != last_request_tag[e];
          end else begin
            first_copy = answers_sent[e] == 0 || header[23:16] != last_answer_tag[e];
            last_answer_tag[e] = header[23:16];
            last_answer_interval[e] = interval_word[15:8];
          end
          if (first_copy && (header[9:8] == LSET_REQUEST ||
                             (header[9:8] == LSET_ACCEPT && !header[10]))) begin
            if (!rx_new_valid[e]) fail($sformatf("end %0d awaits no set as %08x leaves", e, header));
            if (!header[10] && (rx_tag_new[e] != header[19:16] ||
                                rx_interval_new[e] != interval_word[15:8])) begin
              fail($sformatf("end %0d awaits tag %0d interval %0d as %08x %08x leaves", e,
                             rx_tag_new[e], rx_interval_new[e], header, interval_word));
            end
            awaits_checked[e]++;
          end
        end
        if (lset_ready[e] && lset_words[e][0][9:8] == LSET_REQUEST) begin
          last_request_interval[e] = lset_words[e][3][15:8];
          if (requests_sent[e] == 0) first_request_cycle[e] = cycle;
          requests_sent[e]++;
          last_request_tag[e] = lset_words[e][0][23:16];
        end
        if (lset_ready[e] && lset_words[e][0][9:8] != LSET_REQUEST) answers_sent[e]++;
      end
    end
  end

  // Request repeats
  // An unanswered request goes out again 64 cycles after its last copy left.
  // An answer on the LSET row at that time goes first, and REPEAT_SLACK covers
  // the handover from the row that left to the next one.
  localparam int REPEAT_CYCLES = 64;
  localparam int REPEAT_SLACK = 4;
  int repeat_from[ENDS];
  logic [7:0] repeat_tag[ENDS];
  int answer_left[ENDS];
  logic lset_valid_before[ENDS];
  int repeats_checked[ENDS];
  int repeats_after_answer[ENDS];

  always @(posedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (!rst_n || !end_rst_n[e] || far_reset[e]) begin
        repeat_from[e] = -1;
        answer_left[e] = -1;
        lset_valid_before[e] = 1'b0;
        continue;
      end

      // Check the offer of each new copy of the last request that left
      if (lset_valid[e] && !lset_valid_before[e] && lset_words[e][0][9:8] == LSET_REQUEST &&
          repeat_from[e] >= 0 && lset_words[e][0][23:16] == repeat_tag[e]) begin
        automatic int due = repeat_from[e] + REPEAT_CYCLES;
        if (answer_left[e] > due) due = answer_left[e];
        if (cycle - repeat_from[e] < REPEAT_CYCLES || cycle > due + REPEAT_SLACK) begin
          fail($sformatf(
               "end %0d repeats request tag %0d %0d cycles after its last copy%s",
               e,
               repeat_tag[e],
               cycle - repeat_from[e],
               answer_left[e] > repeat_from[e] ? $sformatf(
                   " and %0d after an answer", cycle - answer_left[e]
               ) : ""
               ));
        end
        repeats_checked[e]++;
        if (answer_left[e] > repeat_from[e]) repeats_after_answer[e]++;
      end

      // Note when rows leave
      if (lset_ready[e]) begin
        if (lset_words[e][0][9:8] == LSET_REQUEST) begin
          repeat_from[e] = cycle;
          repeat_tag[e]  = lset_words[e][0][23:16];
        end else begin
          answer_left[e] = cycle;
        end
      end
      lset_valid_before[e] = lset_valid[e];
    end
  end

  // Frame limit in rows for the smaller of the map in use and the committed map
  function automatic int expected_limit(map_t in_use, map_t committed);
    return map_limit(in_use) < map_limit(committed) ? map_limit(in_use) : map_limit(committed);
  endfunction

  int limit_due[ENDS];
  bit limit_known[ENDS];

  // The transmit interval moves with the switching ALIGN rows, or with the
  // reset table at a reset of either end
  logic [7:0] tx_interval_before[ENDS];
  bit interval_reset_before[ENDS];

  always @(negedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (rst_n && !interval_reset_before[e] && tx_interval[e] != tx_interval_before[e] &&
          !switch_now[e]) begin
        fail($sformatf("end %0d transmit interval moved from %0d to %0d without a switch", e,
                       tx_interval_before[e], tx_interval[e]));
      end
      tx_interval_before[e] = tx_interval[e];
      interval_reset_before[e] = !rst_n || !end_rst_n[e] || far_reset[e];
    end
  end

  // Invariants every cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      limit_known = '{0, 0};
    end else begin
      for (int e = 0; e < ENDS; e++) begin
        if (!end_rst_n[e]) begin
          limit_known[e] = 0;
          continue;
        end
        if (limit_known[e] && int'(frame_limit_rows[e]) != limit_due[e]) begin
          fail($sformatf("end %0d frame limit %0d rows, expected %0d", e, frame_limit_rows[e],
                         limit_due[e]));
        end
        limit_due[e] = expected_limit(
            tx_map[e], role_map(table_role[e], ROLE_ACTIVE) & dir_map(table_dir[e], 1)
        );
        limit_known[e] = 1;
      end
    end
    if (rst_n) begin
      for (int e = 0; e < ENDS; e++) begin
        automatic int far = 1 - e;

        // Check that the receiver is on the set its far end's rows named
        // A switching pair sent at once can overtake the automatic request
        // that set it up, and that request is then awaited until the next pair.
        if (interval_due[e] == cycle && end_rst_n[e] && !far_reset[e]) begin
          if (rx_interval[e] != interval_expected[e]) begin
            fail($sformatf("end %0d receive interval %0d after rows at interval %0d", e,
                           rx_interval[e], interval_expected[e]));
          end
          if (rx_new_valid[e] && rx_tag_new[e] == interval_tag[e] &&
              lset_taken_at[e] < cycle - 2) begin
            fail($sformatf("end %0d still awaits tag %0d after its rows", e, interval_tag[e]));
          end
        end
        if ((tx_map[e] & ~powered(lane_role[e])) != '0) begin
          fail($sformatf("end %0d sends on a lane it powered down, map %b", e, tx_map[e]));
        end
        // An end out of its own reset sends on every lane until the far end
        // has taken its flag, and no lane is up meanwhile
        if (!far_window[e] && !far_reset[far] && (tx_map[e] & ~powered(lane_role[far])) != '0) begin
          fail($sformatf("end %0d sends on map %b, far roles %p", e, tx_map[e], lane_role[far]));
        end
        if ((rx_map[e] & ~rx_set[e]) != '0) begin
          fail($sformatf(
               "end %0d takes data from map %b outside its receive set %b", e, rx_map[e], rx_set[e]
               ));
        end
        if ((rx_set[e] & ~powered(lane_role[e])) != '0) begin
          fail($sformatf("end %0d receives on a powered-down lane", e));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_dir[e][lane] != DIR_BOTH && lane_role[e][lane] != ROLE_ACTIVE) begin
            fail($sformatf("end %0d lane %0d one-way but not active", e, lane));
          end
          if (tx_map[e][lane] && lane_dir[e][lane] == DIR_IN) begin
            fail($sformatf("end %0d sends on lane %0d whose transmitter is quiet", e, lane));
          end
          if (rx_set[e][lane] && lane_dir[e][lane] == DIR_OUT) begin
            fail($sformatf("end %0d receives on lane %0d whose receiver is off", e, lane));
          end
        end
      end
    end
  end

  // Test steps
  task automatic reset_all();
    case_start = cycle;
    rst_n <= 1'b0;
    for (int e = 0; e < ENDS; e++) begin
      cfg_role[e] <= fill_roles(ROLE_ACTIVE);
      cfg_dir[e]  <= '0;
      cfg_interval[e] <= ALIGN_INTERVAL_RESET;
      commit[e]   <= 1'b0;
      master[e]   <= (e == 0) && !equal_masters;
      interval_due[e] = 0;
      broken[e] = '0;
      deskew_fault[e] = '0;
      lose_request_word[e] = -1;
      lose_answer_word[e] = -1;
      outstanding[e] = 0;
      refuse_sent[e] = 0;
      wake_count[e] = 0;
      done_count[e] = 0;
      refused_count[e] = 0;
      auto_switch_count[e] = 0;
      hold_seen[e] = 0;
      link_drops[e] = 0;
      requests_sent[e] = 0;
      answers_sent[e] = 0;
      link_up_before[e] = 1'b0;
      end_rst_n[e] <= 1'b1;
      far_reset[e] <= 1'b0;
      far_window[e] = 0;
      far_resets[e] = 0;
      far_flags_late[e] = 0;
      for (int lane = 0; lane < LANES; lane++) flag_due[e][lane] = 0;
    end
    for (int lane = 0; lane < LANES; lane++) init_need[lane] = INIT_CYCLES;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic commit_at(int e, field_t roles, field_t dirs);
    cfg_role[e] <= roles;
    cfg_dir[e]  <= dirs;
    commit[e]   <= 1'b1;
    outstanding[e]++;
    @(posedge clk);
    commit[e] <= 1'b0;
  endtask

  // A commit that overtakes one still in progress, as after a user-domain
  // reset: only the newest commit is answered
  task automatic commit_over(int e, field_t roles, field_t dirs);
    cfg_role[e] <= roles;
    cfg_dir[e]  <= dirs;
    commit[e]   <= 1'b1;
    outstanding[e] = 1;
    @(posedge clk);
    commit[e] <= 1'b0;
  endtask

  task automatic commit_both(field_t roles0, field_t dirs0, field_t roles1, field_t dirs1);
    cfg_role[0] <= roles0;
    cfg_dir[0]  <= dirs0;
    cfg_role[1] <= roles1;
    cfg_dir[1]  <= dirs1;
    commit[0]   <= 1'b1;
    commit[1]   <= 1'b1;
    outstanding[0]++;
    outstanding[1]++;
    @(posedge clk);
    commit[0] <= 1'b0;
    commit[1] <= 1'b0;
  endtask

  function automatic bit busy();
    for (int e = 0; e < ENDS; e++) begin
      if (lset_valid[e] || replay_hold[e] || outstanding[e] != 0) return 1'b1;
      foreach (channel[e][index]) if (!channel[e][index].is_align) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Wait until nothing is pending, then check that both tables agree
  task automatic settle(string step, int limit = 20000);
    int quiet;
    int start = cycle;
    quiet = 0;
    while (quiet < SETTLE_CYCLES) begin
      @(posedge clk);
      quiet = busy() ? 0 : quiet + 1;
      if (cycle - start > limit) fail($sformatf("%s: handshake did not settle", step));
    end
    if (lane_role[0] !== lane_role[1]) begin
      fail($sformatf("%s: roles differ, %p and %p", step, lane_role[0], lane_role[1]));
    end
    for (int e = 0; e < ENDS; e++) begin
      if (table_role[e] !== lane_role[e] || table_dir[e] !== lane_dir[e]) begin
        fail($sformatf("%s: end %0d table in force %p %p, lanes driven as %p %p", step, e,
                       table_role[e], table_dir[e], lane_role[e], lane_dir[e]));
      end
    end
    for (int e = 0; e < ENDS; e++) begin
      if (tx_map_next[e] !== (rx_set[1-e] & role_map(lane_role[1-e], ROLE_ACTIVE))) begin
        fail($sformatf(
             "%s: end %0d sends on %b, far end receives active lanes %b",
             step,
             e,
             tx_map_next[e],
             rx_set[1-e] & role_map(
                 lane_role[1-e], ROLE_ACTIVE
             )
             ));
      end
      if (tx_map[e] !== tx_map_next[e]) fail($sformatf("%s: end %0d has not switched", step, e));
      if (rx_map[1-e] !== tx_map[e])
        fail($sformatf("%s: end %0d map not seen by far end", step, e));
      if (table_interval[e] !== table_interval[1-e] || tx_interval[e] !== table_interval[e] ||
          rx_interval[1-e] !== table_interval[e] || rx_new_valid[1-e]) begin
        fail($sformatf("%s: end %0d interval %0d, sends at %0d, far end receives at %0d%s", step,
                       e, table_interval[e], tx_interval[e], rx_interval[1-e],
                       rx_new_valid[1-e] ? " and still awaits a set" : ""));
      end
    end
    $display("lane_set_tb: %s settled at cycle %0d, roles %p", step, cycle, lane_role[0]);
  endtask

  task automatic expect_table(string step, field_t roles, field_t dirs0);
    for (int e = 0; e < ENDS; e++) begin
      if (lane_role[e] !== roles) begin
        fail($sformatf("%s: end %0d roles %p, expected %p", step, e, lane_role[e], roles));
      end
    end
    if (tx_map_next[0] !== (role_map(roles, ROLE_ACTIVE) & dir_map(dirs0, 1))) begin
      fail($sformatf("%s: end 0 transmit map %b", step, tx_map_next[0]));
    end
    if (tx_map_next[1] !== (role_map(roles, ROLE_ACTIVE) & dir_map(dirs0, 0))) begin
      fail($sformatf("%s: end 1 transmit map %b", step, tx_map_next[1]));
    end
  endtask

  function automatic field_t mirror_dirs(field_t dirs);
    field_t mirrored;
    for (int lane = 0; lane < LANES; lane++) begin
      mirrored[lane] = (dirs[lane] == DIR_OUT) ? DIR_IN : (dirs[lane] == DIR_IN) ? DIR_OUT : dirs[lane];
    end
    return mirrored;
  endfunction

  task automatic expect_dirs(string step, field_t roles, field_t dirs0);
    field_t live0;
    for (int lane = 0; lane < LANES; lane++) begin
      live0[lane] = (roles[lane] == ROLE_ACTIVE) ? dirs0[lane] : DIR_BOTH;
    end
    if (lane_dir[0] !== live0 || lane_dir[1] !== mirror_dirs(live0)) begin
      fail($sformatf("%s: lane directions %p and %p, expected %p at end 0", step, lane_dir[0],
                     lane_dir[1], live0));
    end
  endtask

  task automatic expect_answers(string step, int end_index, int done, int refused);
    if (done_count[end_index] != done || refused_count[end_index] != refused) begin
      fail($sformatf(
           "%s: end %0d commits done %0d refused %0d, expected %0d and %0d",
           step,
           end_index,
           done_count[end_index],
           refused_count[end_index],
           done,
           refused
           ));
    end
  endtask

  task automatic wait_lanes_up(string step, map_t lanes);
    int start = cycle;
    while (((lane_active[0] & lane_active[1] & lanes) != lanes) ||
           ((deskewed[0] & deskewed[1] & lanes & rx_set[0] & rx_set[1]) !=
            (lanes & rx_set[0] & rx_set[1]))) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf(
             "%s: lanes %b did not come up, active %b %b, deskewed %b %b, receive sets %b %b, roles %p %p",
             step, lanes, lane_active[0], lane_active[1], deskewed[0], deskewed[1], rx_set[0],
             rx_set[1], lane_role[0], lane_role[1]));
      end
    end
  endtask

  // Table with lane 0 to LANES-2 active and the last lane a hot spare
  function automatic field_t spare_table();
    field_t roles = fill_roles(ROLE_ACTIVE);
    roles[LANES-1] = ROLE_HOT;
    return roles;
  endfunction

  // Swap the hot spare with lane hot
  function automatic field_t swap_table(int hot);
    field_t roles = spare_table();
    roles[hot] = ROLE_HOT;
    roles[LANES-1] = ROLE_ACTIVE;
    return roles;
  endfunction

  task automatic setup_spare(string step);
    commit_at(0, spare_table(), '0);
    settle(step);
    expect_table(step, spare_table(), '0);
    expect_answers(step, 0, 1, 0);
  endtask

  // A legal ALIGN interval, the ends of the range often
  function automatic logic [7:0] random_interval();
    case ($urandom_range(3))
      0: return 8'd40;
      1: return 8'd255;
      2: return ALIGN_INTERVAL_RESET;
      default: return 8'($urandom_range(255, 40));
    endcase
  endfunction

  task automatic expect_interval(string step, logic [7:0] interval);
    for (int e = 0; e < ENDS; e++) begin
      if (table_interval[e] != interval || tx_interval[e] != interval ||
          rx_interval[e] != interval) begin
        fail($sformatf("%s: end %0d interval %0d, sends at %0d, receives at %0d, expected %0d",
                       step, e, table_interval[e], tx_interval[e], rx_interval[e], interval));
      end
    end
  endtask

  // Cases
  task automatic case_unchanged();
    reset_all();
    commit_at(1, fill_roles(ROLE_ACTIVE), '0);
    @(posedge clk);
    #1;
    if (done_count[1] != 1) fail("unchanged table: commit not done in the next cycle");
    if (lset_valid[0] || lset_valid[1]) fail("unchanged table: LSET sent");
    settle("unchanged table");
  endtask

  task automatic case_swap();
    field_t roles = spare_table();
    reset_all();
    setup_spare("swap setup");
    roles[LANES-2] = ROLE_HOT;
    roles[LANES-1] = ROLE_ACTIVE;
    commit_at(1, roles, '0);
    settle("manual swap");
    expect_table("manual swap", roles, '0);
    expect_answers("manual swap", 1, 1, 0);
    if (!hold_seen[0] || !hold_seen[1]) fail("manual swap: no replay hold");

    // Retire the spare to cold, powered down after the switch
    roles[LANES-2] = ROLE_COLD;
    commit_at(0, roles, '0);
    settle("cold spare");
    expect_table("cold spare", roles, '0);
    if (lane_active[0][LANES-2] || lane_active[1][LANES-2]) fail("cold spare: lane still up");

    // Promote it again through a hot spare
    roles[LANES-2] = ROLE_HOT;
    commit_at(1, roles, '0);
    settle("cold to hot");
    wait_lanes_up("cold to hot", map_t'(1) << (LANES - 2));
    roles[LANES-2] = ROLE_ACTIVE;
    commit_at(0, roles, '0);
    settle("hot to active");
    expect_table("hot to active", roles, '0);
    expect_answers("hot to active", 0, 3, 0);

    // One-way lanes, written from the committing end
    begin
      field_t dirs1 = '0;
      field_t dirs0 = '0;
      dirs1[0] = DIR_OUT;
      dirs1[1] = DIR_IN;
      dirs0[0] = DIR_IN;
      dirs0[1] = DIR_OUT;
      commit_at(1, roles, dirs1);
      settle("one-way lanes");
      expect_table("one-way lanes", roles, dirs0);
      expect_answers("one-way lanes", 1, 3, 0);
    end
  endtask

  // One commit promotes a cold spare: hot lane first, then the switch
  task automatic case_cold_promote();
    field_t roles = spare_table();
    map_t lane = map_t'(1) << (LANES - 2);
    int start;
    bit seen_hot;
    reset_all();
    setup_spare("promote setup");
    roles[LANES-2] = ROLE_COLD;
    commit_at(1, roles, '0);
    settle("promote, cold spare");
    expect_table("promote, cold spare", roles, '0);
    if ((lane_active[0] | lane_active[1]) & lane) fail("promote: cold lane still up");

    roles[LANES-2] = ROLE_ACTIVE;
    start = cycle;
    seen_hot = 0;
    commit_at(0, roles, '0);
    while (outstanding[0] != 0) begin
      @(posedge clk);
      #1;
      if (lane_role[0][LANES-2] == ROLE_HOT && lane_role[1][LANES-2] == ROLE_HOT) seen_hot = 1;
      if ((tx_map[0] | tx_map[1]) & lane & ~(lane_active[0] & lane_active[1])) begin
        fail("promote: traffic on the warming lane before it is up");
      end
      if (cycle - start > 6000) fail("promote: commit not answered");
    end
    settle("promote, one commit");
    expect_table("promote, one commit", roles, '0);
    expect_answers("promote, one commit", 0, 2, 0);
    if (!seen_hot) fail("promote: the lane was not a hot spare first");
    $display("lane_set_tb: cold spare promoted by one commit in %0d cycles", cycle - start);
  endtask

  // One commit turns a lane one way, one turns it back, and it restarts once
  task automatic case_one_way();
    field_t roles = spare_table();
    field_t dirs0 = '0;
    field_t dirs1 = '0;
    reset_all();
    setup_spare("one-way setup");
    dirs1[0] = DIR_IN;
    dirs0[0] = DIR_OUT;
    commit_at(1, roles, dirs1);
    settle("one-way, narrow");
    expect_table("one-way, narrow", roles, dirs0);
    expect_dirs("one-way, narrow", roles, dirs0);
    expect_answers("one-way, narrow", 1, 1, 0);
    if (wake_count[0] + wake_count[1] != 0) fail("one-way: narrowing restarted the lane");

    // Back to both directions wakes the lane through a warm-up
    commit_at(0, roles, '0);
    settle("one-way, widen");
    expect_table("one-way, widen", roles, '0);
    expect_dirs("one-way, widen", roles, '0);
    expect_answers("one-way, widen", 0, 2, 0);
    if (wake_count[0] == 0 || wake_count[1] == 0) fail("one-way: widening did not wake the lane");

    // The other direction in one commit
    dirs0[0] = DIR_IN;
    commit_at(0, roles, dirs0);
    settle("one-way, inbound");
    expect_dirs("one-way, inbound", roles, dirs0);
    dirs0[0] = DIR_OUT;
    commit_at(0, roles, dirs0);
    settle("one-way, flip");
    expect_table("one-way, flip", roles, dirs0);
    expect_dirs("one-way, flip", roles, dirs0);
    expect_answers("one-way, flip", 0, 4, 0);
  endtask

  // Widening a one-way lane of a full set: the warm-up table leaves the far
  // end below its committed size, and it must not rejoin the warming lane
  task automatic case_widen_full();
    field_t dirs0 = '0;
    int auto_before;
    reset_all();
    dirs0[LANES-1] = DIR_OUT;
    commit_at(0, fill_roles(ROLE_ACTIVE), dirs0);
    settle("full set, narrow");
    expect_dirs("full set, narrow", fill_roles(ROLE_ACTIVE), dirs0);
    auto_before = auto_switch_count[0] + auto_switch_count[1];
    commit_at(0, fill_roles(ROLE_ACTIVE), '0);
    settle("full set, widen");
    expect_table("full set, widen", fill_roles(ROLE_ACTIVE), '0);
    expect_answers("full set, widen", 0, 2, 0);
    if (auto_switch_count[0] + auto_switch_count[1] != auto_before) begin
      fail("full set, widen: an automatic request rejoined the warm-up lane");
    end
  endtask

  // A cold spare that never comes up: refused within the bound, back to cold
  task automatic case_warm_timeout();
    field_t roles = spare_table();
    field_t wanted;
    int start;
    reset_all();
    roles[LANES-1] = ROLE_COLD;
    commit_at(0, roles, '0);
    settle("warm-up timeout setup");
    broken[1][LANES-1] = 1'b1;
    wanted = roles;
    wanted[LANES-1] = ROLE_ACTIVE;
    start = cycle;
    commit_at(1, wanted, '0);
    while (outstanding[1] != 0) begin
      @(posedge clk);
      if (cycle - start > 4000) fail("warm-up timeout: commit not answered");
    end
    expect_answers("warm-up timeout", 1, 0, 1);
    if (cycle - start < 2343) fail("warm-up timeout: refused before the bound");
    settle("warm-up timeout");
    expect_table("warm-up timeout", roles, '0);
    if ((lane_active[0] | lane_active[1]) & (map_t'(1) << (LANES - 1))) begin
      fail("warm-up timeout: lane not powered down again");
    end
    broken[1] = '0;
    $display("lane_set_tb: warm-up refused after %0d cycles", cycle - start);
  endtask

  // The far end refuses the final table: refused, and the lane goes back
  task automatic case_final_refused();
    field_t roles = spare_table();
    field_t wanted;
    reset_all();
    roles[LANES-1] = ROLE_COLD;
    commit_at(0, roles, '0);
    settle("final refused setup");
    deskew_fault[1][LANES-1] = 1'b1;
    wanted = roles;
    wanted[LANES-1] = ROLE_ACTIVE;
    commit_at(0, wanted, '0);
    settle("final refused");
    expect_answers("final refused", 0, 1, 1);
    expect_table("final refused", roles, '0);
    if (refuse_sent[1] == 0) fail("final refused: far end sent no refusal");
    deskew_fault[1] = '0;
  endtask

  // A commit that overtakes a pending one is carried out after it
  task automatic case_overtake();
    field_t first = spare_table();
    field_t second = spare_table();
    reset_all();
    setup_spare("overtake setup");
    first[LANES-2] = ROLE_HOT;
    first[LANES-1] = ROLE_ACTIVE;
    second[LANES-2] = ROLE_COLD;
    commit_at(0, first, '0);
    repeat (5) @(posedge clk);
    if (!replay_hold[0]) fail("overtake: first commit not pending");
    commit_over(0, second, '0);
    settle("overtake");
    expect_table("overtake", second, '0);
    expect_answers("overtake", 0, 2, 0);

    // Several commits behind one in progress: the newest is carried out
    commit_at(0, spare_table(), '0);
    repeat (3) @(posedge clk);
    commit_over(0, first, '0);
    commit_over(0, spare_table(), '0);
    settle("overtake, newest");
    expect_table("overtake, newest", spare_table(), '0);
    expect_answers("overtake, newest", 0, 3, 0);
  endtask

  task automatic case_refused();
    field_t roles = spare_table();
    field_t wanted;
    reset_all();
    setup_spare("refuse setup");
    wanted = fill_roles(ROLE_ACTIVE);

    // Spare down at both ends: refused at the committing end
    broken[0][LANES-1] = 1'b1;
    repeat (100) @(posedge clk);
    commit_at(0, wanted, '0);
    settle("refused, lane down");
    expect_table("refused, lane down", roles, '0);
    expect_answers("refused, lane down", 0, 1, 1);

    // Spare not deskewed at the far end: refused by the far end
    broken[0][LANES-1] = 1'b0;
    wait_lanes_up("refused, repair", map_t'(1) << (LANES - 1));
    deskew_fault[1][LANES-1] = 1'b1;
    repeat (10) @(posedge clk);
    commit_at(0, wanted, '0);
    settle("refused by far end");
    expect_table("refused by far end", roles, '0);
    expect_answers("refused by far end", 0, 1, 2);
    deskew_fault[1] = '0;
  endtask

  task automatic case_lost_words();
    field_t roles = spare_table();
    reset_all();
    setup_spare("loss setup");
    for (int kind = 0; kind < 2 * LSET_WORDS; kind++) begin
      int start;
      int from = kind % 2;
      roles[LANES-1] = (roles[LANES-1] == ROLE_HOT) ? ROLE_ACTIVE : ROLE_HOT;
      roles[LANES-2] = (roles[LANES-2] == ROLE_HOT) ? ROLE_ACTIVE : ROLE_HOT;
      if (kind < LSET_WORDS) lose_request_word[from] = kind;
      else lose_answer_word[1-from] = kind - LSET_WORDS;
      start = cycle;
      commit_at(from, roles, '0);
      settle($sformatf("lost word %0d", kind));
      expect_table($sformatf("lost word %0d", kind), roles, '0);
      if (lose_request_word[from] != -1 || lose_answer_word[1-from] != -1) begin
        fail($sformatf("lost word %0d: no word was damaged", kind));
      end
    end
    expect_answers("lost words", 0, 5, 0);
    expect_answers("lost words", 1, 4, 0);
    if (lost_count != 2 * LSET_WORDS) fail("lost words: not every kind damaged once");
  endtask

  task automatic case_collide_manual();
    field_t roles0 = swap_table(0);
    field_t roles1 = swap_table(LANES - 2);
    reset_all();
    setup_spare("collision setup");
    commit_both(roles0, '0, roles1, '0);
    settle("manual collision");
    expect_table("manual collision", roles0, '0);
    expect_answers("manual collision", 0, 2, 0);
    expect_answers("manual collision", 1, 0, 1);
  endtask

  // The winning end answers the far end's request and then repeats its own
  // request, whose first accept is lost. Short line delays put the answer well
  // inside the repeat time.
  task automatic case_repeat_after_answer();
    field_t roles0 = swap_table(0);
    field_t roles1 = swap_table(LANES - 2);
    int repeats;
    reset_all();
    setup_spare("repeat setup");
    repeats = repeats_after_answer[0];
    min_delay = 8;
    max_delay = 12;
    lose_answer_word[1] = 0;
    commit_both(roles0, '0, roles1, '0);
    settle("repeat after an answer");
    min_delay = 40;
    max_delay = 60;
    expect_table("repeat after an answer", roles0, '0);
    expect_answers("repeat after an answer", 0, 2, 0);
    expect_answers("repeat after an answer", 1, 0, 1);
    if (lose_answer_word[1] != -1) fail("repeat after an answer: the accept was not lost");
    if (repeats_after_answer[0] == repeats) begin
      fail("repeat after an answer: no repeat of end 0 followed an answer");
    end
  endtask

  // A lane fails as seen first by end auto_end, while the other end commits
  task automatic case_collide_auto(int auto_end);
    field_t roles = spare_table();
    field_t manual = swap_table(LANES - 2);
    field_t expected = swap_table(0);
    int manual_end = 1 - auto_end;
    int done_before;
    reset_all();
    setup_spare("auto collision setup");
    done_before = done_count[manual_end];

    // Lane 0 breaks towards auto_end, which sees it at once
    broken[manual_end][0] = 1'b1;
    @(posedge clk);
    commit_at(manual_end, manual, '0);
    settle($sformatf("automatic from end %0d beats manual", auto_end));
    expect_table("automatic beats manual", expected, '0);
    expect_answers("automatic beats manual", manual_end, done_before, 1);
    if (auto_switch_count[0] == 0 || auto_switch_count[1] == 0) fail("no automatic switch");
    // The manual end replaces its request by a failure request of its own once
    // its lane goes quiet, so either automatic request may lose to the other
    if (refuse_sent[auto_end] == 0) fail("automatic beats manual: manual request not refused");
    broken[manual_end][0] = 1'b0;
  endtask

  // Both master bits at their reset value, and lane 0 fails in both
  // directions, so both ends send the same automatic request with one tag
  task automatic case_equal_masters_same();
    field_t expected = swap_table(0);
    equal_masters = 1;
    reset_all();
    setup_spare("equal masters setup");
    broken[0][0] = 1'b1;
    broken[1][0] = 1'b1;
    settle("equal masters, one table", 5000);
    expect_table("equal masters, one table", expected, '0);
    if (refuse_sent[0] != 0 || refuse_sent[1] != 0) fail("equal masters, one table: refused");
    if (auto_switch_count[0] != 1 || auto_switch_count[1] != 1) begin
      fail("equal masters, one table: auto switch count");
    end
    broken[0][0] = 1'b0;
    broken[1][0] = 1'b0;
    equal_masters = 0;
  endtask

  // Both master bits at their reset value, and each end loses a different
  // lane, so the two automatic requests differ and the lower table wins
  task automatic case_equal_masters_differ();
    equal_masters = 1;
    reset_all();
    setup_spare("equal masters setup");
    broken[0][0] = 1'b1;
    broken[1][1] = 1'b1;
    settle("equal masters, two tables", 8000);
    if ((role_map(lane_role[0], ROLE_ACTIVE) & ~lane_active[0]) != '0 ||
        (role_map(lane_role[1], ROLE_ACTIVE) & ~lane_active[1]) != '0) begin
      fail("equal masters, two tables: a failed lane is still active");
    end
    if (refuse_sent[0] + refuse_sent[1] == 0) fail("equal masters, two tables: no collision");
    if (refuse_sent[0] != 0 && refuse_sent[1] != 0) begin
      fail("equal masters, two tables: both ends refused");
    end

    // The end that saw lane 0 sends the lower roles word, so it wins
    if (refuse_sent[1] == 0) fail("equal masters, two tables: the lower table lost");
    broken[0] = '0;
    broken[1] = '0;
    wait_lanes_up("equal masters repair", map_t'(3));
    settle("equal masters, lanes back");
    if ($countones(role_map(lane_role[0], ROLE_ACTIVE)) != LANES - 1) begin
      fail($sformatf("equal masters, lanes back: roles %p, not at the committed size",
                     lane_role[0]));
    end
    equal_masters = 0;
  endtask

  task automatic case_spare_takeover();
    field_t expected = swap_table(1);
    reset_all();
    setup_spare("takeover setup");
    broken[0][1] = 1'b1;
    broken[1][1] = 1'b1;
    settle("hot spare takeover");
    expect_table("hot spare takeover", expected, '0);
    if (auto_switch_count[0] != 1 || auto_switch_count[1] != 1) fail("takeover: auto switch count");

    // Lane comes back as a hot spare, the set is at its size
    broken[0][1] = 1'b0;
    broken[1][1] = 1'b0;
    wait_lanes_up("takeover repair", map_t'(2));
    settle("lane back as spare");
    expect_table("lane back as spare", expected, '0);
  endtask

  // The far end must accept an automatic request whatever its lanes
  // The master end loses its lane to the far end's receiver, so the far end
  // asks first and the master's own request for the same failure wins. The
  // master commits as soon as the far end's request arrives, a whole LSET
  // round trip before the far end's accept of the master's request could.
  task automatic case_master_early();
    field_t expected = swap_table(1);
    int arrival;
    int switched;
    int started;
    reset_all();
    setup_spare("master early setup");
    broken[0][1] = 1'b1;
    arrival = -1;
    switched = -1;
    started = cycle;
    while ((arrival < 0 || switched < 0) && cycle - started < 4000) begin
      @(posedge clk);
      if (arrival < 0 && lset_in_valid[0] && lset_in_words[0][0][9:8] == LSET_REQUEST &&
          lset_in_words[0][0][10]) begin
        arrival = cycle;
      end
      if (switched < 0 && switch_now[0]) switched = cycle;
    end
    if (arrival < 0 || switched < 0) fail("master early: no request from the far end or no switch");
    $display("lane_set_tb: master switched %0d cycles after the far end's request arrived",
             switched - arrival);
    if (switched < arrival || switched - arrival > 4) begin
      fail($sformatf("master early: switch %0d cycles after the far end's request, limit 4",
                     switched - arrival));
    end
    settle("master early commit");
    if (refuse_sent[0] == 0) fail("master early: the far end's request was not refused");
    expect_table("master early commit", expected, '0);
    if (auto_switch_count[0] == 0 || auto_switch_count[1] == 0) fail("master early: no switch");
    broken[0][1] = 1'b0;
    wait_lanes_up("master early repair", map_t'(2));
    settle("master early, lane back as spare");
  endtask

  task automatic case_auto_forced();
    field_t expected = swap_table(1);
    reset_all();
    setup_spare("forced setup");
    deskew_fault[1][LANES-1] = 1'b1;
    broken[1][1] = 1'b1;
    settle("automatic accepted without deskew");
    expect_table("automatic accepted without deskew", expected, '0);
    if (refuse_sent[1] != 0) fail("automatic accepted without deskew: refused");
    deskew_fault[1] = '0;
  endtask

  task automatic case_drop_rejoin();
    field_t expected = fill_roles(ROLE_ACTIVE);
    reset_all();
    expected[1]  = ROLE_HOT;
    broken[1][1] = 1'b1;
    settle("dropped lane");
    expect_table("dropped lane", expected, '0);

    // Set below its size, so the lane rejoins
    broken[1][1] = 1'b0;
    wait_lanes_up("drop repair", map_t'(2));
    settle("lane rejoins");
    expect_table("lane rejoins", fill_roles(ROLE_ACTIVE), '0);
    if (auto_switch_count[0] != 2 || auto_switch_count[1] != 2) fail("rejoin: auto switch count");
  endtask

  // Drop lane 1, then repair it with end 1 unable to deskew it, so end 0
  // asks to rejoin a lane that end 1 can't receive yet
  task automatic rejoin_unready(string step);
    field_t expected = fill_roles(ROLE_ACTIVE);
    int start;
    reset_all();
    expected[1]  = ROLE_HOT;
    broken[1][1] = 1'b1;
    settle({step, " setup"});
    expect_table({step, " setup"}, expected, '0);
    deskew_fault[1][1] = 1'b1;
    requests_sent[0] = 0;
    broken[1][1] = 1'b0;
    start = cycle;
    while (!(lane_active[0][1] && lane_active[1][1] && deskewed[0][1])) begin
      @(posedge clk);
      if (cycle - start > 5000) fail({step, ": lane 1 not up at end 0"});
    end
  endtask

  // The accepting end holds an automatic request that adds a lane until the
  // lane is deskewed there, so its link stays up
  task automatic case_rejoin_held();
    int requests;
    int answers;
    int drops;
    int start;
    int took;
    logic [7:0] tag_first;
    rejoin_unready("held rejoin");
    requests = requests_sent[0];
    answers = answers_sent[1];
    drops = link_drops[1];
    repeat (200) @(posedge clk);
    tag_first = last_request_tag[0];

    // Replays go on at the requesting end while its rejoin is held
    repeat (800) begin
      @(posedge clk);
      if (replay_hold[0]) fail("held rejoin: replays wait for a request that only adds a lane");
    end
    if (requests_sent[0] - requests < 10) begin
      fail($sformatf("held rejoin: %0d copies of the request in 1000 cycles",
                     requests_sent[0] - requests));
    end
    if (last_request_tag[0] != tag_first) fail("held rejoin: the request changed its tag");
    if (answers_sent[1] != answers) fail("held rejoin: end 1 answered before lane 1 deskewed");
    if (table_role[1][1] != ROLE_HOT || table_role[0][1] != ROLE_HOT) begin
      fail("held rejoin: lane 1 joined before it deskewed at end 1");
    end

    // Once the lane deskews the next copy is accepted
    deskew_fault[1] = '0;
    start = cycle;
    while (!deskewed[1][1]) @(posedge clk);
    while (table_role[1][1] != ROLE_ACTIVE) begin
      @(posedge clk);
      if (cycle - start > 300) fail("held rejoin: not accepted once lane 1 deskewed");
    end
    took = cycle - start;
    settle("held rejoin");
    expect_table("held rejoin", fill_roles(ROLE_ACTIVE), '0);
    if (link_drops[1] != drops) fail("held rejoin: link of end 1 went down");
    if (refuse_sent[1] != 0) fail("held rejoin: automatic request refused");
    $display("lane_set_tb: held rejoin: %0d copies held, accepted %0d cycles after deskew",
             requests_sent[0] - requests, took);
  endtask

  // A lane that does not deskew holds the request for at most 2,343 cycles
  task automatic case_rejoin_bound();
    int took;
    rejoin_unready("rejoin bound");
    while (table_role[1][1] != ROLE_ACTIVE) begin
      @(posedge clk);
      if (cycle - first_request_cycle[0] > 4000) fail("rejoin bound: never accepted");
    end
    took = cycle - first_request_cycle[0];
    if (took < 2343 || took > 2343 + 64 + 2 * max_delay + 20) begin
      fail($sformatf("rejoin bound: accepted %0d cycles after the first copy", took));
    end
    if (refuse_sent[1] != 0) fail("rejoin bound: automatic request refused");
    deskew_fault[1] = '0;
    settle("rejoin bound");
    expect_table("rejoin bound", fill_roles(ROLE_ACTIVE), '0);
    $display("lane_set_tb: rejoin bound: accepted %0d cycles after the first copy", took);
  endtask

  // A lane that never comes up after a link reset of one end counts as failed
  // 2,343 cycles after the first lane of an end is up, and not before
  task automatic case_reset_dead_lane(int reset_end);
    int dead = LANES - 1;
    int first_up[ENDS];
    bit lanes_left[ENDS];
    int request_cycle;
    int request_end;
    int start;
    field_t expected = fill_roles(ROLE_ACTIVE);
    string step = $sformatf("dead lane after a link reset of end %0d", reset_end);
    reset_all();

    // Fail the lane for good, which drops it from the set
    broken[0][dead] = 1'b1;
    broken[1][dead] = 1'b1;
    expected[dead] = ROLE_HOT;
    settle({step, ", lane dropped"});
    expect_table({step, ", lane dropped"}, expected, '0);

    // Time the first lane up at each end and the first automatic request
    link_reset(reset_end, 50);
    first_up = '{-1, -1};
    lanes_left = '{1'b0, 1'b0};
    request_cycle = -1;
    request_end = -1;
    start = cycle;
    while (request_cycle < 0) begin
      @(posedge clk);
      for (int e = 0; e < ENDS; e++) begin
        if (lane_active[e] == '0) lanes_left[e] = 1'b1;
        else if (first_up[e] < 0 && lanes_left[e]) first_up[e] = cycle;
        // The far end may still drop a lane of the old set before it takes the flag
        if (request_cycle < 0 && first_up[e] >= 0 && lset_ready[e] &&
            lset_words[e][0][9:8] == LSET_REQUEST) begin
          if (!lset_words[e][0][10]) fail({step, ": manual request sent"});
          request_cycle = cycle;
          request_end = e;
        end
      end
      if (cycle - start > 2343 + 2000) fail({step, ": no automatic request"});
    end
    if (first_up[1-request_end] < 0) fail({step, ": a request before the far end's lanes were up"});
    if (request_cycle - first_up[request_end] < 2343 ||
        request_cycle - (first_up[0] < first_up[1] ? first_up[0] : first_up[1]) > 2343 + 20) begin
      fail($sformatf("%s: request of end %0d at cycle %0d, lanes first up at %0d and %0d", step,
                     request_end, request_cycle, first_up[0], first_up[1]));
    end
    settle({step, ", lane dropped again"}, 40000);
    expect_table({step, ", lane dropped again"}, expected, '0);
    $display("lane_set_tb: %s: end %0d requested %0d cycles after its first lane was up", step,
             request_end, request_cycle - first_up[request_end]);
    broken[0] = '0;
    broken[1] = '0;
    wait_lanes_up({step, ", repair"}, '1);
    settle({step, ", lane back"});
    expect_table({step, ", lane back"}, fill_roles(ROLE_ACTIVE), '0);
  endtask

  // A failure at the holding end ends the hold at once
  task automatic case_rejoin_fail();
    int start;
    int took;
    rejoin_unready("rejoin and failure");
    repeat (300) @(posedge clk);
    broken[0][0] = 1'b1;
    broken[1][0] = 1'b1;
    start = cycle;
    while (tx_map[0][0] || tx_map[1][0]) begin
      @(posedge clk);
      if (cycle - start > 600) fail("rejoin and failure: failed lane still in use");
    end
    took = cycle - start;
    deskew_fault[1] = '0;
    settle("rejoin and failure");
    if ((role_map(lane_role[0], ROLE_ACTIVE) & ~lane_active[0]) != '0) begin
      fail("rejoin and failure: a failed lane is still active");
    end
    $display("lane_set_tb: rejoin and failure: lane 0 left the maps after %0d cycles",
             took);
  endtask

  // Two joint rejoins are both accepted at once, even where the lane has lost
  // its deskew since the request was made, because the far end has accepted
  // this end's request already. Joint requests need equal master bits.
  task automatic case_rejoin_joint();
    field_t expected = fill_roles(ROLE_ACTIVE);
    int start;
    equal_masters = 1;
    reset_all();
    expected[1]  = ROLE_HOT;
    deskew_fault[0][1] = 1'b1;
    deskew_fault[1][1] = 1'b1;
    broken[0][1] = 1'b1;
    broken[1][1] = 1'b1;
    settle("joint rejoin setup");
    expect_table("joint rejoin setup", expected, '0);
    refuse_sent = '{0, 0};
    broken[0][1] = 1'b0;
    broken[1][1] = 1'b0;
    start = cycle;
    while (!(lane_active[0][1] && lane_active[1][1])) begin
      @(posedge clk);
      if (cycle - start > 5000) fail("joint rejoin: lane 1 not up");
    end

    // Both ends deskew at their next ALIGN pair from the far end and ask at once
    requests_sent = '{0, 0};
    deskew_fault[0] = '0;
    deskew_fault[1] = '0;
    start = cycle;
    while (requests_sent[0] == 0 || requests_sent[1] == 0) begin
      @(posedge clk);
      if (cycle - start > 500) fail("joint rejoin: both ends did not ask");
    end
    deskew_fault[1][1] = 1'b1;
    if (last_request_tag[0] != last_request_tag[1] ||
        first_request_cycle[0] - first_request_cycle[1] > min_delay ||
        first_request_cycle[1] - first_request_cycle[0] > min_delay) begin
      fail($sformatf("joint rejoin: requests %h at %0d and %h at %0d are not joint",
                     last_request_tag[0], first_request_cycle[0], last_request_tag[1],
                     first_request_cycle[1]));
    end
    repeat (600) @(posedge clk);
    if (table_role[0] != fill_roles(ROLE_ACTIVE) || table_role[1] != fill_roles(ROLE_ACTIVE)) begin
      fail($sformatf("joint rejoin: tables %p and %p, both must have taken lane 1", table_role[0],
                     table_role[1]));
    end
    deskew_fault[1] = '0;
    settle("joint rejoin");
    expect_table("joint rejoin", fill_roles(ROLE_ACTIVE), '0);
    if (refuse_sent[0] != 0 || refuse_sent[1] != 0) fail("joint rejoin: refused");
    equal_masters = 0;
  endtask

  task automatic case_fail_during_change();
    field_t roles = spare_table();
    reset_all();
    setup_spare("failure during change setup");
    roles[LANES-2] = ROLE_HOT;
    roles[LANES-1] = ROLE_ACTIVE;
    commit_at(1, roles, '0);
    repeat (20 + $urandom_range(60)) @(posedge clk);
    broken[0][0] = 1'b1;
    broken[1][0] = 1'b1;
    settle("failure during change");
    if ((role_map(lane_role[0], ROLE_ACTIVE) & ~lane_active[0]) != '0) begin
      fail("failure during change: a failed lane is still active");
    end
    if (done_count[1] + refused_count[1] != 1) fail("failure during change: commit answer");
  endtask

  // A lane from end 0 to end 1 fails while end 1 waits for the answer to its
  // own commit. End 1 sees the failure at once and its failure request takes
  // the place of the commit's request, so end 0 switches one crossing later
  // whether or not it has already accepted the commit.
  task automatic case_fail_in_commit(int delay);
    field_t manual = spare_table();
    field_t expected = spare_table();
    string step;
    int sent;
    int failed;
    int switched;
    int answers;
    step = $sformatf("failure %0d cycles after a commit's request", delay);
    reset_all();
    setup_spare({step, ", setup"});
    manual[LANES-2] = ROLE_HOT;
    manual[LANES-1] = ROLE_ACTIVE;
    answers = done_count[1] + refused_count[1];

    // Wait for the request to leave, then break lane 0 towards end 1
    commit_at(1, manual, '0);
    sent = cycle;
    while (!(lset_ready[1] && lset_words[1][0][9:8] == LSET_REQUEST && !lset_words[1][0][10])) begin
      @(posedge clk);
      if (cycle - sent > 2000) fail({step, ": the commit sent no request"});
    end
    repeat (delay) @(posedge clk);
    broken[0][0] = 1'b1;
    failed = cycle;

    // End 0 stops sending on lane 0 within one crossing of the request
    switched = -1;
    while (switched < 0 && cycle - failed < 2000) begin
      @(posedge clk);
      if (!tx_map[0][0]) switched = cycle - failed;
    end
    $display("lane_set_tb: %s: end 0 left lane 0 after %0d cycles", step, switched);
    if (switched < 0 || switched > max_delay + 30) begin
      fail($sformatf("%s: end 0 left lane 0 after %0d cycles, limit %0d", step, switched,
                     max_delay + 30));
    end
    settle(step);
    if (lane_role[0][0] == ROLE_ACTIVE) fail({step, ": the failed lane is still active"});
    if (done_count[1] + refused_count[1] != answers + 1) fail({step, ": commit not answered once"});
    $display("lane_set_tb: %s: commit %s", step, done_count[1] > 0 ? "done" : "refused");
    broken[0][0] = 1'b0;
    wait_lanes_up({step, ", repair"}, map_t'(1));
    settle({step, ", lane back"});
  endtask

  task automatic case_two_lanes();
    field_t roles = fill_roles(ROLE_ACTIVE);
    field_t expected = fill_roles(ROLE_HOT);
    reset_all();
    roles[1] = ROLE_HOT;
    commit_at(0, roles, '0);
    settle("two lanes setup");
    expected[1]  = ROLE_ACTIVE;
    broken[0][0] = 1'b1;
    broken[1][0] = 1'b1;
    settle("request over the hot lane");
    expect_table("request over the hot lane", expected, '0);
  endtask

  task automatic case_one_lane();
    field_t dirs = '0;
    reset_all();

    // A one-way table leaves the far end nothing to answer on
    dirs[0] = DIR_OUT;
    commit_at(0, fill_roles(ROLE_ACTIVE), dirs);
    repeat (2) @(posedge clk);
    #1;
    if (refused_count[0] != 1) fail("one-way lane: commit not refused at once");
    if (busy()) fail("one-way lane: LSET sent");
    commit_at(1, fill_roles(ROLE_HOT), '0);
    settle("no active lane");
    expect_answers("no active lane", 1, 0, 1);
    expect_table("no active lane", fill_roles(ROLE_ACTIVE), '0);

    // The only lane fails: no request that would empty the set
    broken[0][0] = 1'b1;
    repeat (500) @(posedge clk);
    if (busy()) fail("only lane down: LSET sent");
    broken[0][0] = 1'b0;
    wait_lanes_up("only lane back", '1);
    settle("only lane back");
    expect_table("only lane back", fill_roles(ROLE_ACTIVE), '0);
  endtask

  // A commit down to one transmitting lane and back changes the frame limit,
  // so each of the four switches waits for the transmit queue
  task automatic case_limit_hold();
    field_t roles = fill_roles(ROLE_HOT);
    int holds;
    reset_all();
    holds = limit_holds[0] + limit_holds[1];
    roles[0] = ROLE_ACTIVE;
    commit_at(0, roles, '0);
    settle("one active lane");
    expect_table("one active lane", roles, '0);
    expect_answers("one active lane", 0, 1, 0);
    commit_at(1, fill_roles(ROLE_ACTIVE), '0);
    settle("every lane active again");
    expect_table("every lane active again", fill_roles(ROLE_ACTIVE), '0);
    expect_answers("every lane active again", 1, 1, 0);
    if (limit_holds[0] + limit_holds[1] - holds != 4) begin
      fail($sformatf("%0d of 4 switches waited for the transmit queue",
                     limit_holds[0] + limit_holds[1] - holds));
    end
  endtask

  // The ALIGN interval committed at one end is agreed with the far end
  task automatic case_interval_commit();
    int checks = awaits_checked[0] + awaits_checked[1];
    reset_all();
    expect_interval("interval after reset", ALIGN_INTERVAL_RESET);

    // The interval alone, at one end
    cfg_interval[0] <= 8'd100;
    commit_at(0, fill_roles(ROLE_ACTIVE), '0);
    settle("interval alone");
    expect_table("interval alone", fill_roles(ROLE_ACTIVE), '0);
    expect_interval("interval alone", 8'd100);
    expect_answers("interval alone", 0, 1, 0);
    if (last_request_interval[0] != 8'd100 || last_answer_interval[1] != 8'd100) begin
      fail($sformatf("interval alone: request carried %0d and accept %0d",
                     last_request_interval[0], last_answer_interval[1]));
    end

    // The same table at the far end is done at once
    cfg_interval[1] <= 8'd100;
    commit_at(1, fill_roles(ROLE_ACTIVE), '0);
    @(posedge clk);
    #1;
    if (done_count[1] != 1) fail("interval in force: commit not done in the next cycle");
    if (lset_valid[0] || lset_valid[1]) fail("interval in force: LSET sent");

    // A commit of the far end with its older interval asks for that again
    cfg_interval[1] <= 8'd255;
    commit_at(1, fill_roles(ROLE_ACTIVE), '0);
    settle("interval of the far end");
    expect_interval("interval of the far end", 8'd255);
    expect_answers("interval of the far end", 1, 2, 0);

    // A warm-up keeps the interval in force until the committed table
    if (LANES >= 3) begin
      field_t roles = spare_table();
      field_t wanted;
      int start;
      bit seen_warm;
      roles[LANES-1] = ROLE_COLD;
      cfg_interval[0] <= 8'd255;
      commit_at(0, roles, '0);
      settle("interval warm-up setup");
      expect_interval("interval warm-up setup", 8'd255);
      wanted = roles;
      wanted[LANES-1] = ROLE_ACTIVE;
      cfg_interval[0] <= 8'd40;
      start = cycle;
      seen_warm = 0;
      commit_at(0, wanted, '0);
      while (outstanding[0] != 0) begin
        @(posedge clk);
        #1;
        if (lane_role[0][LANES-1] == ROLE_HOT && lane_role[1][LANES-1] == ROLE_HOT) begin
          seen_warm = 1;
          if (table_interval[0] != 8'd255 || table_interval[1] != 8'd255) begin
            fail($sformatf("interval warm-up: intervals %0d and %0d in the warm-up table",
                           table_interval[0], table_interval[1]));
          end
        end
        if (cycle - start > 6000) fail("interval warm-up: commit not answered");
      end
      settle("interval warm-up");
      expect_table("interval warm-up", wanted, '0);
      expect_interval("interval warm-up", 8'd40);
      if (!seen_warm) fail("interval warm-up: no warm-up table");
    end
    if (awaits_checked[0] + awaits_checked[1] == checks) fail("interval: no awaited set checked");
  endtask

  // Two manual commits that differ only in the interval: the lower wins, and
  // the roles decide over the interval
  task automatic case_interval_collision();
    equal_masters = 1;
    reset_all();
    cfg_interval[0] <= 8'd100;
    cfg_interval[1] <= 8'd80;
    commit_both(fill_roles(ROLE_ACTIVE), '0, fill_roles(ROLE_ACTIVE), '0);
    settle("interval collision");
    expect_interval("interval collision", 8'd80);
    expect_answers("interval collision", 0, 0, 1);
    expect_answers("interval collision", 1, 1, 0);
    if (LANES >= 2) begin
      field_t roles0 = fill_roles(ROLE_ACTIVE);
      field_t roles1 = fill_roles(ROLE_ACTIVE);
      roles0[LANES-1] = ROLE_HOT;
      roles1[0] = ROLE_HOT;
      cfg_interval[0] <= 8'd40;
      cfg_interval[1] <= 8'd250;
      commit_both(roles0, '0, roles1, '0);
      settle("roles over interval");
      expect_table("roles over interval", roles1, '0);
      expect_interval("roles over interval", 8'd250);
      expect_answers("roles over interval", 0, 0, 2);
      expect_answers("roles over interval", 1, 2, 0);
    end
    equal_masters = 0;
  endtask

  // A reset of either end's link domain returns both to the reset interval
  task automatic case_interval_reset(int reset_end);
    string step;
    step = $sformatf("link reset of end %0d at interval 200", reset_end);
    reset_all();
    cfg_interval[1-reset_end] <= 8'd200;
    commit_at(1 - reset_end, fill_roles(ROLE_ACTIVE), '0);
    settle({step, ", setup"});
    expect_interval({step, ", setup"}, 8'd200);
    link_reset(reset_end, 20 + $urandom_range(100));
    settle(step, 40000);
    expect_interval(step, ALIGN_INTERVAL_RESET);
    if (far_resets[1-reset_end] == 0) fail({step, ": the far end's reset was never seen"});
  endtask

  // Random failures, repairs, losses and commits, then calm
  task automatic case_random(int rounds, bit resets = 0);
    reset_all();
    setup_spare("random setup");
    for (int round = 0; round < rounds; round++) begin
      repeat (50 + $urandom_range(400)) @(posedge clk);
      case ($urandom_range(
          resets ? 6 : 5
      ))
        0: broken[$urandom_range(1)][$urandom_range(LANES-1)] = 1'b1;
        1: begin
          broken[0] = '0;
          broken[1] = '0;
        end
        2: lose_request_word[$urandom_range(1)] = $urandom_range(LSET_WORDS - 1);
        3: lose_answer_word[$urandom_range(1)] = $urandom_range(LSET_WORDS - 1);
        default: begin
          automatic int e = $urandom_range(1);
          automatic field_t roles;
          for (int lane = 0; lane < LANES; lane++) roles[lane] = $urandom_range(2);
          roles[$urandom_range(LANES-1)] = ROLE_ACTIVE;
          if ($urandom_range(2) == 0) cfg_interval[e] <= random_interval();
          if (outstanding[e] == 0) commit_at(e, roles, '0);
        end
        6: link_reset($urandom_range(1), 10 + $urandom_range(150));
      endcase
    end
    broken[0] = '0;
    broken[1] = '0;
    lose_request_word = '{-1, -1};
    lose_answer_word = '{-1, -1};
    // Powered lanes may still change while the last request settles
    settle("random requests", 60000);
    wait_lanes_up("random calm", powered(lane_role[0]) & powered(lane_role[1]));
    settle("random calm", 60000);
    if ((role_map(lane_role[0], ROLE_ACTIVE) & ~lane_active[0]) != '0) begin
      fail("random: an active lane is down after calm");
    end
  endtask

  // Reset the link domain of one end alone
  // Its lanes come up again after different times, so a lane of the far end
  // can be up before another one has seen the flag, which is then ignored.
  task automatic link_reset(int e, int cycles);
    $display("lane_set_tb: link reset of end %0d at cycle %0d for %0d cycles", e, cycle, cycles);
    end_rst_n[e] <= 1'b0;
    far_window[e] = 1;
    for (int lane = 0; lane < LANES; lane++) begin
      flag_due[e][lane] = 1;
      init_need[lane] = INIT_CYCLES + int'($urandom_range(80));
      flag_at[lane] = 10 + int'($urandom_range(init_need[lane] - 20));
    end

    // An answer made in the cycle before the reset takes hold still counts.
    // The commits that the reset drops are never answered.
    @(posedge clk);
    @(negedge clk);
    outstanding[e] = 0;
    repeat (cycles) @(posedge clk);
    end_rst_n[e] <= 1'b1;
    @(posedge clk);
  endtask

  // Wait until an end hands a request of its own to the link
  task automatic wait_request_out(string step, int e, bit is_automatic);
    int start = cycle;
    while (!(lset_ready[e] && lset_words[e][0][9:8] == LSET_REQUEST &&
             lset_words[e][0][10] == is_automatic)) begin
      @(posedge clk);
      if (cycle - start > 3000) fail({step, ": no request sent"});
    end
  endtask

  // Lane 0 to LANES-2 active and the last lane a hot spare, committed at one end
  task automatic setup_spare_at(string step, int e);
    int done = done_count[e];
    commit_at(e, spare_table(), '0);
    settle(step);
    expect_table(step, spare_table(), '0);
    if (done_count[e] != done + 1) fail({step, ": commit not done"});
  endtask

  // After a reset of one end's link domain: both ends on the reset table,
  // every commit of the other end answered, a new request of the reset end
  // carried out at both ends, and a failed lane replaced by the hot spare
  task automatic far_reset_check(string step, int reset_end, int answers);
    int other = 1 - reset_end;
    int done;
    field_t roles = spare_table();
    field_t expected = swap_table(0);
    settle(step, 40000);
    expect_table(step, fill_roles(ROLE_ACTIVE), '0);
    expect_dirs(step, fill_roles(ROLE_ACTIVE), '0);
    expect_interval(step, ALIGN_INTERVAL_RESET);
    if (far_resets[other] == 0) fail({step, ": the far end's reset was never seen"});
    if (done_count[other] + refused_count[other] != answers) begin
      fail($sformatf("%s: end %0d answered %0d commits, expected %0d", step, other,
                     done_count[other] + refused_count[other], answers));
    end

    // The reset end's tags start again, and its first request is new
    done = done_count[reset_end];
    commit_at(reset_end, roles, '0);
    settle({step, ", first request after the reset"});
    expect_table({step, ", first request after the reset"}, roles, '0);
    if (done_count[reset_end] != done + 1) fail({step, ": first request after the reset"});

    // A failed active lane is replaced by the hot spare
    broken[0][0] = 1'b1;
    broken[1][0] = 1'b1;
    settle({step, ", takeover after the reset"});
    expect_table({step, ", takeover after the reset"}, expected, '0);
    broken[0] = '0;
    broken[1] = '0;
    wait_lanes_up({step, ", repair"}, map_t'(1));
    settle({step, ", lane back"});
    $display("lane_set_tb: %s: %0d far-end resets taken, %0d flags seen with a lane up", step,
             far_resets[other], far_flags_late[other]);
  endtask

  // One end resets its link domain a number of cycles after a request left.
  // Kinds: 0 and 1 are a manual and an automatic request of the end that
  // resets, 2 and 3 of the other end. Swept over the delay this meets the
  // request in flight, held for an answer, the accept in flight and the switch
  // waiting for the far end's ALIGN rows.
  task automatic case_far_reset_request(int kind, int reset_end, int delay);
    int other = 1 - reset_end;
    int requester = (kind < 2) ? reset_end : other;
    bit is_automatic = (kind % 2) == 1;
    int answers;
    field_t swap = spare_table();
    string step;
    step = $sformatf("far reset of end %0d %0d cycles after %s request of end %0d", reset_end,
                     delay, is_automatic ? "an automatic" : "a manual", requester);
    reset_all();
    setup_spare_at({step, ", setup"}, other);
    swap[LANES-2] = ROLE_HOT;
    swap[LANES-1] = ROLE_ACTIVE;
    answers = done_count[other] + refused_count[other] + ((requester == other) && !is_automatic);
    if (is_automatic) broken[1-requester][0] = 1'b1;
    else commit_at(requester, swap, '0);
    wait_request_out(step, requester, is_automatic);
    repeat (delay) @(posedge clk);
    link_reset(reset_end, 20 + $urandom_range(100));
    broken[0] = '0;
    broken[1] = '0;
    far_reset_check(step, reset_end, answers);
  endtask

  // One end resets while a commit of either end warms up a cold spare
  task automatic case_far_reset_warm(int commit_end, int reset_end, int delay);
    int other = 1 - reset_end;
    int answers;
    int start;
    field_t roles = spare_table();
    string step;
    step = $sformatf("far reset of end %0d %0d cycles into a warm-up of end %0d", reset_end, delay,
                     commit_end);
    reset_all();
    roles[LANES-2] = ROLE_COLD;
    commit_at(other, roles, '0);
    settle({step, ", setup"});
    expect_table({step, ", setup"}, roles, '0);
    roles[LANES-2] = ROLE_ACTIVE;
    commit_at(commit_end, roles, '0);
    answers = done_count[other] + refused_count[other] + (commit_end == other);
    start = cycle;
    while (lane_role[0][LANES-2] != ROLE_HOT || lane_role[1][LANES-2] != ROLE_HOT) begin
      @(posedge clk);
      if (cycle - start > 3000) fail({step, ": warm-up not accepted"});
    end
    repeat (delay) @(posedge clk);
    link_reset(reset_end, 20 + $urandom_range(100));
    far_reset_check(step, reset_end, answers);
  endtask

  // One end resets while end 1 holds end 0's request to rejoin lane 1
  task automatic case_far_reset_held(int reset_end);
    string step;
    step = $sformatf("far reset of end %0d with a rejoin held", reset_end);
    rejoin_unready(step);
    repeat (300 + $urandom_range(300)) @(posedge clk);
    if (table_role[1][1] != ROLE_HOT) fail({step, ": the rejoin was not held"});
    link_reset(reset_end, 20 + $urandom_range(100));
    deskew_fault[1] = '0;
    far_reset_check(step, reset_end, 0);
  endtask

  // The far end resets during this end's own link reset, both ways round
  task automatic case_far_reset_overlap(int first_end, int gap);
    int answers;
    string step;
    step = $sformatf("link resets of both ends, end %0d first by %0d cycles", first_end, gap);
    reset_all();
    setup_spare_at({step, ", setup"}, 1 - first_end);
    answers = done_count[1-first_end] + refused_count[1-first_end];
    fork
      link_reset(first_end, 150);
      begin
        repeat (gap) @(posedge clk);
        link_reset(1 - first_end, 60);
      end
    join
    far_reset_check(step, first_end, answers);
  endtask

  // Input b: the far end's tags start again after its reset, and a request
  // that repeats a tag it used before the reset is new
  task automatic case_far_reset_tags();
    int done;
    string step = "far reset with a tag used again";
    reset_all();
    setup_spare_at({step, ", request of end 1"}, 1);
    done = done_count[0];
    commit_at(0, fill_roles(ROLE_ACTIVE), '0);
    settle({step, ", commit of end 0"});
    expect_table({step, ", commit of end 0"}, fill_roles(ROLE_ACTIVE), '0);
    if (done_count[0] != done + 1) fail({step, ": commit of end 0 not done"});
    link_reset(1, 40);
    far_reset_check(step, 1, done + 1);
  endtask

  initial begin
    int seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("lane_set_tb: LANES=%0d seed=%0d", LANES, seed);
    lost_count = 0;
    equal_masters = 0;

    case_unchanged();
    case_interval_commit();
    case_interval_collision();
    case_interval_reset(0);
    case_interval_reset(1);
    if (LANES == 1) begin
      case_one_lane();
    end else if (LANES == 2) begin
      case_two_lanes();
      case_limit_hold();
      case_collide_manual();
      case_repeat_after_answer();
      case_drop_rejoin();
      case_far_reset_tags();
      for (int kind = 0; kind < 4; kind++) begin
        for (int delay = 0; delay <= 160; delay += 40) case_far_reset_request(kind, kind / 2, delay);
      end
      case_reset_dead_lane(0);
      case_reset_dead_lane(1);
      case_far_reset_overlap(0, 70);
    end else begin
      case_swap();
      case_limit_hold();
      case_cold_promote();
      case_one_way();
      case_widen_full();
      case_warm_timeout();
      case_final_refused();
      case_overtake();
      case_refused();
      case_lost_words();
      case_collide_manual();
      case_repeat_after_answer();
      case_collide_auto(0);
      case_collide_auto(1);
      case_spare_takeover();
      case_master_early();
      case_auto_forced();
      case_drop_rejoin();
      case_rejoin_held();
      case_rejoin_bound();
      case_rejoin_fail();
      case_rejoin_joint();
      case_fail_during_change();
      for (int delay = 0; delay <= 150; delay += 30) case_fail_in_commit(delay);
      case_equal_masters_same();
      case_equal_masters_differ();
      case_random(40);
      equal_masters = 1;
      case_random(20);
      equal_masters = 0;
      case_far_reset_tags();
      for (int kind = 0; kind < 4; kind++) begin
        for (int delay = 0; delay <= 160; delay += 20) begin
          case_far_reset_request(kind, 1, delay);
          case_far_reset_request(kind, 0, delay + 10);
        end
      end
      for (int delay = 0; delay <= 600; delay += 150) begin
        case_far_reset_warm(0, 1, delay);
        case_far_reset_warm(1, 1, delay + 70);
      end
      case_far_reset_held(0);
      case_far_reset_held(1);
      case_reset_dead_lane(0);
      case_reset_dead_lane(1);
      for (int gap = 10; gap <= 130; gap += 60) begin
        case_far_reset_overlap(0, gap);
        case_far_reset_overlap(1, gap);
      end
      case_random(40, 1);
    end
    $display("lane_set_tb: %0d and %0d pairs checked against the interval they were sent at",
             interval_checks[0], interval_checks[1]);
    $display("lane_set_tb: %0d and %0d awaited sets checked as requests and accepts left",
             awaits_checked[0], awaits_checked[1]);
    $display("lane_set_tb: %0d and %0d request repeats checked, %0d and %0d after an answer",
             repeats_checked[0], repeats_checked[1], repeats_after_answer[0],
             repeats_after_answer[1]);
    $display("lane_set_tb: %0d and %0d switches waited for the transmit queue", limit_holds[0],
             limit_holds[1]);
    $display("lane_set_tb: %0d and %0d switches changed the limit with the link down",
             limit_down_switches[0], limit_down_switches[1]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
