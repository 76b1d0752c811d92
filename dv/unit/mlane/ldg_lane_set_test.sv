// Lane set static table test

module ldg_lane_set_test
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int SEED  = 1,
    parameter int STEPS = 5000
);

  localparam realtime PERIOD = 12.8ns;
  localparam int CYCLE_LIMIT = 4 * STEPS + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  logic [LANES-1:0][1:0] cfg_role;
  logic [LANES-1:0][1:0] cfg_dir;
  logic commit;
  logic commit_done;
  logic commit_refused;
  logic [LANES-1:0] lane_active;
  logic [LANES-1:0] deskewed;
  logic [LANES-1:0][1:0] lane_role;
  logic [LANES-1:0][1:0] lane_dir;
  logic [LANES-1:0] tx_map;
  logic [LANES-1:0] tx_map_next;
  logic switch_now;
  logic [LANES-1:0] hot_map;
  logic [LANES-1:0] rx_set;
  logic [3:0] tag;
  logic link_up;
  logic replay_hold;
  logic auto_switched;
  logic [5:0] frame_limit_rows;
  logic lset_valid;
  logic [LSET_WORDS-1:0][WORD_BITS-1:0] lset_words;

  ldg_lane_set #(
      .LANES(LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_far_reset(1'b0),
      .i_cfg_role(cfg_role),
      .i_cfg_dir(cfg_dir),
      .i_cfg_interval(ALIGN_INTERVAL_RESET),
      .i_cfg_master(1'b0),
      .i_commit(commit),
      .o_commit_done(commit_done),
      .o_commit_refused(commit_refused),
      .i_lane_active(lane_active),
      .i_deskewed(deskewed),
      .i_rx_map('1),
      .i_rx_align_seen(1'b0),
      .i_rx_align_tag(4'd0),
      .i_align_sent(1'b0),
      .o_lane_role(lane_role),
      .o_lane_dir(lane_dir),
      .o_table_role(),
      .o_table_dir(),
      .o_table_interval(),
      .i_tx_map(tx_map),
      .o_tx_map_next(tx_map_next),
      .o_switch_now(switch_now),
      .i_tx_queued(1'b0),
      .o_take_hold(),
      .o_hot_map(hot_map),
      .o_rx_set(rx_set),
      .o_tag(tag),
      .o_tx_interval(),
      .o_rx_interval(),
      .o_rx_new_valid(),
      .o_rx_tag_new(),
      .o_rx_interval_new(),
      .o_link_up(link_up),
      .o_replay_hold(replay_hold),
      .o_auto_switched(auto_switched),
      .o_frame_limit_rows(frame_limit_rows),
      .o_lset_valid(lset_valid),
      .i_lset_ready(1'b0),
      .o_lset_words(lset_words),
      .i_lset_valid(1'b0),
      .i_lset_words('0)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Cycle watchdog
  int cycles;
  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

  // Frame limit of the specification, in rows
  function automatic int limit_rows(logic [LANES-1:0] map);
    int count = $countones(map);
    int words = 32 * count;
    int frame = (32 * LANES < 64) ? 32 * LANES : 64;
    frame -= frame % LANES;
    if (words > frame) words = frame;
    words -= words % LANES;
    return words / LANES;
  endfunction

  initial begin
    int seed = SEED;
    int done_count;
    int refused_count;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("lane_set: LANES=%0d seed=%0d", LANES, seed);
    cfg_role = '0;
    cfg_dir = '0;
    commit = 1'b0;
    lane_active = '1;
    deskewed = '0;
    tx_map = '1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Default table: every lane active in both directions
    // Every lane stays up, because an active lane that is down starts an
    // automatic LSET request, and every commit keeps the table.
    for (int step = 0; step < STEPS; step++) begin
      automatic logic [LANES-1:0] active_next = '1;
      automatic
      logic [LANES-1:0]
      deskewed_next = LANES'($urandom) | (($urandom_range(
          1
      ) == 0) ? '1 : '0);
      automatic logic [LANES-1:0] map_next = ($urandom_range(3) == 0) ? LANES'($urandom) : '1;
      automatic bit same = 1'b1;
      logic [LANES-1:0][1:0] role_next;
      logic [LANES-1:0][1:0] dir_next;
      for (int lane = 0; lane < LANES; lane++) begin
        role_next[lane] = same ? ROLE_ACTIVE : 2'($urandom);
        dir_next[lane]  = same ? DIR_BOTH : 2'($urandom_range(2));
      end
      lane_active <= active_next;
      deskewed <= deskewed_next;
      tx_map <= map_next;
      cfg_role <= role_next;
      cfg_dir <= dir_next;
      commit <= ($urandom_range(3) == 0);

      @(posedge clk);
      #1;

      // End the commit pulse, which also masks an answer in its cycle
      commit <= 1'b0;
      #1;

      // Static outputs
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_role[lane] !== ROLE_ACTIVE) fail("committed role is not active");
        if (lane_dir[lane] !== DIR_BOTH) fail("committed direction is not both");
      end
      if (tx_map_next !== '1) fail("transmit map is not every active lane");
      if (hot_map !== '0) fail("hot map with no hot lane");
      if (rx_set !== '1) fail("receive set is not every active lane");
      if (switch_now || tag !== '0 || replay_hold || auto_switched || lset_valid) begin
        fail("handshake output moved in the static table");
      end

      // Registered link state, one cycle behind its inputs
      if (link_up !== ((map_next != '0) && ((map_next & ~active_next) == '0) &&
                       (deskewed_next == '1))) begin
        fail($sformatf(
             "link up %b for map %b active %b deskewed %b",
             link_up,
             map_next,
             active_next,
             deskewed_next
             ));
      end
      if (int'(frame_limit_rows) != limit_rows(map_next)) begin
        fail($sformatf(
             "frame limit %0d rows for map %b, expected %0d",
             frame_limit_rows,
             map_next,
             limit_rows(
                 map_next
             )
             ));
      end

      // Commit answer: done for the same table, refused for a change
      if (commit_done) done_count++;
      if (commit_refused) refused_count++;
      if (commit_done && commit_refused) fail("commit both done and refused");
      if (commit_done || commit_refused) begin
        automatic bit unchanged = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          unchanged &= (role_next[lane] == ROLE_ACTIVE) && (dir_next[lane] == DIR_BOTH);
        end
        if (commit_done && !unchanged) fail("commit of a changed table reported done");
        if (commit_refused && unchanged) fail("commit of the same table refused");
      end
      if (step % 1000 == 999) begin
        $display("lane_set: %0d steps, %0d commits done, %0d refused", step + 1, done_count,
                 refused_count);
      end
    end
    if (done_count == 0) fail("no commit answered");
    if (refused_count != 0) fail("commit of the same table refused");

    // A changed table goes out as an LSET request and waits for the far end
    deskewed <= '1;
    for (int lane = 0; lane < LANES; lane++) begin
      cfg_role[lane] <= ROLE_ACTIVE;
      cfg_dir[lane]  <= (lane == 0) ? DIR_OUT : DIR_BOTH;
    end
    if (LANES > 1) begin
      commit <= 1'b1;
      @(posedge clk);
      commit <= 1'b0;
      repeat (4) @(posedge clk);
      #1;
      if (!lset_valid || lset_words[0][7:0] != CODE_LSET || lset_words[0][9:8] != LSET_REQUEST) begin
        fail("changed table sent no LSET request");
      end
      if (!crc8_ok(
              lset_words[0]
          ) || !crc8_ok(
              lset_words[1]
          ) || !crc8_ok(
              lset_words[2]
          ) || !crc8_ok(
              lset_words[3]
          )) begin
        fail("LSET request with a bad CRC-8");
      end
      if (lset_words[3][23:0] != {8'h00, ALIGN_INTERVAL_RESET, CODE_LSET_INTERVAL}) begin
        fail($sformatf("LSET interval word %08x, expected the interval in force", lset_words[3]));
      end
      if (lset_words[2][9:8] != DIR_OUT) fail("LSET directions not written from the sender");
      repeat (200) @(posedge clk);
      if (commit_done || commit_refused || !replay_hold) fail("unanswered request completed");
      $display("lane_set: changed table sent as an LSET request");
    end else begin
      commit <= 1'b1;
      @(posedge clk);
      commit <= 1'b0;
      for (int wait_cycle = 0; wait_cycle < 3; wait_cycle++) begin
        @(posedge clk);
        #1;
        if (commit_refused) refused_count++;
      end
      if (lset_valid) fail("one-way table at one lane sent an LSET request");
      if (refused_count != 1) fail("one-way table at one lane not refused");
      $display("lane_set: one-way table at one lane refused");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
