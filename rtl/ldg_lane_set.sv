// Lane set control

module ldg_lane_set
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [LANES-1:0][1:0] i_cfg_role,
    input logic [LANES-1:0][1:0] i_cfg_dir,
    input logic i_cfg_master,
    input logic i_commit,
    output logic o_commit_done,
    output logic o_commit_refused,

    // Lane and multi-lane state
    input logic [LANES-1:0] i_lane_active,
    input logic [LANES-1:0] i_deskewed,
    input logic [LANES-1:0] i_rx_map,
    input logic i_rx_align_seen,
    input logic [3:0] i_rx_align_tag,
    input logic i_align_sent,
    output logic [LANES-1:0][1:0] o_lane_role,
    input logic [LANES-1:0] i_tx_map,
    output logic [LANES-1:0] o_tx_map_next,
    output logic o_switch_now,
    output logic [LANES-1:0] o_hot_map,
    output logic [LANES-1:0] o_rx_set,
    output logic [3:0] o_tag,

    // Link state
    output logic o_link_up,
    output logic o_replay_hold,
    output logic o_auto_switched,
    output logic [5:0] o_frame_limit_rows,

    // LSET words
    output logic o_lset_valid,
    input logic i_lset_ready,
    output logic [2:0][WORD_BITS-1:0] o_lset_words,
    input logic i_lset_valid,
    input logic [2:0][WORD_BITS-1:0] i_lset_words
);

  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int LIMIT_BITS = 6;
  localparam int TAG_BITS = 8;
  localparam int ALIGN_TAG_BITS = 4;
  localparam int REPEAT_BITS = 6;
  localparam int FIELD_BITS = 2 * LANES;
  localparam int WORD_FIELD_BITS = 2 * MAX_LANES;

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef enum logic [1:0] {
    SWITCH_IDLE,
    SWITCH_SETTLE,
    SWITCH_WAIT
  } switch_state_e;

  // Frame limit in rows for each count of transmitting lanes
  typedef logic [LIMIT_BITS-1:0] limit_table_t[LANES+1];

  function automatic limit_table_t limit_table();
    limit_table_t table_rows;
    for (int count = 0; count <= LANES; count++) begin
      int words;
      words = (32 * count < FRAME_WORDS) ? 32 * count : FRAME_WORDS;
      table_rows[count] = LIMIT_BITS'(words / LANES);
    end
    return table_rows;
  endfunction

  localparam limit_table_t LIMIT_ROWS = limit_table();

  // Table helpers
  function automatic map_t role_is(field_t roles, lane_role_e role);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = roles[lane] == role;
    end
    return map;
  endfunction

  function automatic logic is_powered(logic [1:0] role);
    return (role == ROLE_ACTIVE) || (role == ROLE_HOT);
  endfunction

  function automatic map_t powered(field_t roles);
    return role_is(roles, ROLE_ACTIVE) | role_is(roles, ROLE_HOT);
  endfunction

  function automatic map_t sending(field_t dirs);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = (dirs[lane] == DIR_BOTH) || (dirs[lane] == DIR_OUT);
    end
    return map;
  endfunction

  function automatic map_t receiving(field_t dirs);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = (dirs[lane] == DIR_BOTH) || (dirs[lane] == DIR_IN);
    end
    return map;
  endfunction

  // Swap outbound and inbound, for a table written at the far end
  function automatic field_t mirror(field_t dirs);
    field_t mirrored;
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (dirs[lane])
        DIR_OUT: mirrored[lane] = DIR_IN;
        DIR_IN:  mirrored[lane] = DIR_OUT;
        default: mirrored[lane] = dirs[lane];
      endcase
    end
    return mirrored;
  endfunction

  function automatic count_t count_of(map_t map);
    count_t count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + COUNT_BITS'(map[lane]);
    end
    return count;
  endfunction

  function automatic map_t lowest(map_t map);
    return map & (~map + map_t'(1));
  endfunction

  // LSET words
  function automatic word_t table_word(logic [7:0] code, field_t field, logic [1:0] fill);
    logic [WORD_FIELD_BITS-1:0] bits;
    bits = {MAX_LANES{fill}};
    bits[FIELD_BITS-1:0] = field;
    return seal_control(code, bits[7:0], bits[15:8]);
  endfunction

  function automatic word_t header_word(lset_op_e op, logic is_automatic, logic master, tag_t tag);
    return seal_control(CODE_LSET, {4'b0000, master, is_automatic, op}, tag);
  endfunction

  // Committed table and lane set in force
  field_t role_r;
  field_t dir_r;
  count_t size_r;
  tag_t set_tag_r;
  logic synced_r;
  field_t role_out_r;
  map_t rx_keep_r;

  // Own request
  logic pending_r;
  logic request_automatic_r;
  field_t request_role_r;
  field_t request_dir_r;
  tag_t tag_r;
  logic request_due_r;
  logic [REPEAT_BITS-1:0] repeat_count_r;

  // Last request from the far end
  logic seen_r;
  tag_t far_tag_r;
  logic far_accepted_r;
  logic far_automatic_r;
  logic answer_due_r;

  // Commit waiting for the handshake
  logic held_r;
  field_t held_role_r;
  field_t held_dir_r;

  // LSET sender
  logic send_busy_r;
  logic send_request_r;
  word_t [2:0] send_words_r;

  // Switch of the transmitter
  logic switch_now_r;
  switch_state_e switch_state_r;
  logic switch_automatic_r;
  logic auto_switched_r;

  logic commit_done_r;
  logic commit_refused_r;
  logic link_up_r;
  logic [LIMIT_BITS-1:0] limit_rows_r;

  // Next state
  field_t role_nxt;
  field_t dir_nxt;
  count_t size_nxt;
  tag_t set_tag_nxt;
  logic synced_nxt;
  field_t role_out_nxt;
  map_t rx_keep_nxt;
  logic pending_nxt;
  logic request_automatic_nxt;
  field_t request_role_nxt;
  field_t request_dir_nxt;
  tag_t tag_nxt;
  logic request_due_nxt;
  logic [REPEAT_BITS-1:0] repeat_count_nxt;
  logic seen_nxt;
  tag_t far_tag_nxt;
  logic far_accepted_nxt;
  logic far_automatic_nxt;
  logic answer_due_nxt;
  logic held_nxt;
  field_t held_role_nxt;
  field_t held_dir_nxt;
  logic send_busy_nxt;
  logic send_request_nxt;
  word_t [2:0] send_words_nxt;
  switch_state_e switch_state_nxt;
  logic switch_automatic_nxt;
  logic auto_switched_nxt;
  logic commit_done_nxt;
  logic commit_refused_nxt;

  // Received words
  word_t rx_header;
  lset_op_e rx_op;
  logic rx_automatic;
  logic rx_master;
  tag_t rx_tag;
  field_t rx_roles;
  field_t rx_dirs;
  logic rx_words_ok;
  logic request_in;
  logic answer_in;
  logic far_wins;
  logic far_ready;

  // Failure handling
  map_t was_up_r;
  map_t down;
  map_t spares;
  map_t failed_pick;
  map_t spare_pick;
  logic [1:0] failed_dir;
  count_t active_count;
  field_t auto_role;
  field_t auto_dir;
  logic auto_wanted;
  logic idle;

  // Switch and commit
  logic switch_event;
  field_t switch_role;
  field_t switch_dir;
  tag_t switch_tag;
  logic switch_automatic;
  logic commit_taken;
  logic cfg_same;
  logic held_same;
  logic held_ready;
  tag_t tag_step;
  tag_t new_tag;
  logic load_answer;
  logic load_request;
  map_t far_tx_expected;
  logic far_switched;
  count_t tx_count;

  // Decode received LSET words
  assign rx_header = i_lset_words[0];
  assign rx_op = lset_op_e'(rx_header[9:8]);
  assign rx_automatic = rx_header[10];
  assign rx_master = rx_header[11];
  assign rx_tag = rx_header[23:16];
  assign rx_roles = i_lset_words[1][8+:FIELD_BITS];
  assign rx_dirs = mirror(i_lset_words[2][8+:FIELD_BITS]);
  assign rx_words_ok = i_lset_valid && (rx_header[7:0] == CODE_LSET) &&
      (i_lset_words[1][7:0] == CODE_LSET_ROLES) && (i_lset_words[2][7:0] == CODE_LSET_DIRS);
  assign request_in = rx_words_ok && (rx_op == LSET_REQUEST);
  assign answer_in = rx_words_ok && pending_r && (rx_tag == tag_r) &&
      ((rx_op == LSET_ACCEPT) || (rx_op == LSET_REFUSE));

  // Settle a collision, automatic first, then the master
  assign far_wins = (rx_automatic && !request_automatic_r) ||
      ((rx_automatic == request_automatic_r) && rx_master && !i_cfg_master);

  // Lanes this end must receive on are up and deskewed
  function automatic logic lanes_ready(field_t roles, field_t dirs, map_t ready);
    return (role_is(roles, ROLE_ACTIVE) & receiving(dirs) & ~ready) == '0;
  endfunction

  // A table leaves each end at least one active lane to send on
  function automatic logic usable(field_t roles, field_t dirs);
    return ((role_is(roles, ROLE_ACTIVE) & sending(dirs)) != '0) &&
        ((role_is(roles, ROLE_ACTIVE) & receiving(dirs)) != '0);
  endfunction

  assign far_ready = lanes_ready(rx_roles, rx_dirs, i_lane_active & i_deskewed);
  assign held_ready = lanes_ready(
      held_role_r, held_dir_r, i_lane_active & i_deskewed
  ) && usable(
      held_role_r, held_dir_r
  );

  // Remember lanes that have come up since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      was_up_r <= '0;
    end else begin
      was_up_r <= was_up_r | i_lane_active;
    end
  end

  // Pick a failed active lane and a spare that can take over
  // A lane that has not come up since reset is not a failure, so the lanes of a
  // starting link are not dropped one by one.
  assign down = role_is(role_r, ROLE_ACTIVE) & ~i_lane_active & was_up_r;
  assign spares = role_is(role_r, ROLE_HOT) & i_lane_active & (i_deskewed | ~receiving(dir_r));
  assign failed_pick = lowest(down);
  assign spare_pick = lowest(spares);
  assign active_count = count_of(role_is(role_r, ROLE_ACTIVE));

  always_comb begin
    failed_dir = DIR_BOTH;
    for (int lane = 0; lane < LANES; lane++) begin
      if (failed_pick[lane]) begin
        failed_dir = dir_r[lane];
      end
    end
  end

  // Build the automatic table
  // A failed lane becomes a hot spare, so it rejoins once it is up again. A drop
  // that would leave an end with no lane to send on is not requested, because the
  // answer could not come back. The lane layer restarts the failed lane instead.
  always_comb begin
    auto_role = role_r;
    auto_dir  = dir_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (failed_pick[lane]) begin
        auto_role[lane] = ROLE_HOT;
      end
      if (spare_pick[lane]) begin
        auto_role[lane] = ROLE_ACTIVE;
        if (down != '0) begin
          auto_dir[lane] = failed_dir;
        end
      end
    end
  end

  assign idle = !pending_r && synced_r;
  assign auto_wanted = idle && usable(
      auto_role, auto_dir
  ) && ((down != '0) || ((active_count < size_r) && (spares != '0)));

  // Choose a new tag that differs in its ALIGN bits from the tag in force
  assign tag_step = tag_r + tag_t'(1);
  assign new_tag = (tag_step[ALIGN_TAG_BITS-1:0] == set_tag_r[ALIGN_TAG_BITS-1:0]) ?
      tag_step + tag_t'(1) : tag_step;

  assign cfg_same = (i_cfg_role == role_r) && (i_cfg_dir == dir_r);
  assign held_same = (held_role_r == role_r) && (held_dir_r == dir_r);
  assign commit_taken = i_commit && !held_r && !(pending_r && !request_automatic_r);

  // Far end transmits on the lanes this end receives on
  assign far_tx_expected = role_is(role_r, ROLE_ACTIVE) & receiving(dir_r);
  assign far_switched = (i_rx_align_tag == set_tag_r[ALIGN_TAG_BITS-1:0]) &&
      (i_rx_map == far_tx_expected);

  // Handshake
  always_comb begin
    role_nxt = role_r;
    dir_nxt = dir_r;
    size_nxt = size_r;
    set_tag_nxt = set_tag_r;
    synced_nxt = synced_r;
    role_out_nxt = role_out_r;
    rx_keep_nxt = rx_keep_r;
    pending_nxt = pending_r;
    request_automatic_nxt = request_automatic_r;
    request_role_nxt = request_role_r;
    request_dir_nxt = request_dir_r;
    tag_nxt = tag_r;
    request_due_nxt = request_due_r;
    repeat_count_nxt = repeat_count_r;
    seen_nxt = seen_r;
    far_tag_nxt = far_tag_r;
    far_accepted_nxt = far_accepted_r;
    far_automatic_nxt = far_automatic_r;
    answer_due_nxt = answer_due_r;
    held_nxt = held_r;
    held_role_nxt = held_role_r;
    held_dir_nxt = held_dir_r;
    send_busy_nxt = send_busy_r;
    send_request_nxt = send_request_r;
    send_words_nxt = send_words_r;
    commit_done_nxt = 1'b0;
    commit_refused_nxt = 1'b0;
    switch_event = 1'b0;
    switch_role = role_r;
    switch_dir = dir_r;
    switch_tag = set_tag_r;
    switch_automatic = 1'b0;

    // Send answers first, then the request
    load_answer = !send_busy_r && answer_due_r;
    load_request = !send_busy_r && !answer_due_r && pending_r && request_due_r;
    if (send_busy_r && i_lset_ready) begin
      send_busy_nxt = 1'b0;
      if (send_request_r) begin
        repeat_count_nxt = '0;
      end
    end
    if (load_answer) begin
      answer_due_nxt = 1'b0;
      send_busy_nxt = 1'b1;
      send_request_nxt = 1'b0;
      send_words_nxt[0] = header_word(far_accepted_r ? LSET_ACCEPT : LSET_REFUSE, far_automatic_r,
                                      i_cfg_master, far_tag_r);
      send_words_nxt[1] = table_word(CODE_LSET_ROLES, role_r, ROLE_OFF);
      send_words_nxt[2] = table_word(CODE_LSET_DIRS, dir_r, DIR_BOTH);
    end
    if (load_request) begin
      request_due_nxt = 1'b0;
      send_busy_nxt = 1'b1;
      send_request_nxt = 1'b1;
      send_words_nxt[0] = header_word(LSET_REQUEST, request_automatic_r, i_cfg_master, tag_r);
      send_words_nxt[1] = table_word(CODE_LSET_ROLES, request_role_r, ROLE_OFF);
      send_words_nxt[2] = table_word(CODE_LSET_DIRS, request_dir_r, DIR_BOTH);
    end

    // Repeat an unanswered request
    if (pending_r && !request_due_r && !(send_busy_r && send_request_r)) begin
      repeat_count_nxt = repeat_count_r + 1'b1;
      if (repeat_count_r == '1) begin
        request_due_nxt = 1'b1;
      end
    end

    // Take the answer to the own request
    if (answer_in) begin
      pending_nxt = 1'b0;
      request_due_nxt = 1'b0;
      if (rx_op == LSET_ACCEPT) begin
        switch_event = 1'b1;
        switch_role = request_role_r;
        switch_dir = request_dir_r;
        switch_tag = tag_r;
        switch_automatic = request_automatic_r;
        commit_done_nxt = !request_automatic_r;
      end else begin
        commit_refused_nxt = !request_automatic_r;
      end
    end

    // Answer a request from the far end
    if (request_in) begin
      answer_due_nxt = 1'b1;
      if (!seen_r || (rx_tag != far_tag_r)) begin
        seen_nxt = 1'b1;
        far_tag_nxt = rx_tag;
        far_automatic_nxt = rx_automatic;
        if (pending_r && !far_wins) begin
          far_accepted_nxt = 1'b0;
        end else begin
          if (pending_r) begin
            pending_nxt = 1'b0;
            request_due_nxt = 1'b0;
            commit_refused_nxt = !request_automatic_r;
          end
          far_accepted_nxt = rx_automatic || far_ready;
          if (rx_automatic || far_ready) begin
            switch_event = 1'b1;
            switch_role = rx_roles;
            switch_dir = rx_dirs;
            switch_tag = rx_tag;
            switch_automatic = rx_automatic;
          end
        end
      end
    end

    // Take a commit, or hold it until the handshake is free
    if (commit_taken) begin
      if (cfg_same && !switch_event) begin
        commit_done_nxt = 1'b1;
      end else begin
        held_nxt = 1'b1;
        held_role_nxt = i_cfg_role;
        held_dir_nxt = i_cfg_dir;
      end
    end else if (held_r && !i_lset_valid) begin
      if (held_same) begin
        held_nxt = 1'b0;
        commit_done_nxt = 1'b1;
      end else if (idle && !auto_wanted) begin
        held_nxt = 1'b0;
        if (!held_ready) begin
          commit_refused_nxt = 1'b1;
        end else begin
          pending_nxt = 1'b1;
          request_automatic_nxt = 1'b0;
          request_role_nxt = held_role_r;
          request_dir_nxt = held_dir_r;
          tag_nxt = new_tag;
          request_due_nxt = 1'b1;
        end
      end
    end

    // Start an automatic request
    if (auto_wanted && !i_lset_valid) begin
      pending_nxt = 1'b1;
      request_automatic_nxt = 1'b1;
      request_role_nxt = auto_role;
      request_dir_nxt = auto_dir;
      tag_nxt = new_tag;
      request_due_nxt = 1'b1;
    end

    // Switch to the new table
    // Lanes that leave the set stay powered and received until the far end's
    // ALIGN rows show that it has switched too.
    if (switch_event) begin
      role_nxt = switch_role;
      dir_nxt = switch_dir;
      set_tag_nxt = switch_tag;
      if (!switch_automatic) begin
        size_nxt = count_of(role_is(switch_role, ROLE_ACTIVE));
      end
      synced_nxt  = 1'b0;
      rx_keep_nxt = (synced_r ? '0 : rx_keep_r) | o_rx_set;
      for (int lane = 0; lane < LANES; lane++) begin
        if (is_powered(switch_role[lane]) || !is_powered(role_out_r[lane])) begin
          role_out_nxt[lane] = switch_role[lane];
        end
      end
    end else if (!synced_r && far_switched) begin
      synced_nxt   = 1'b1;
      rx_keep_nxt  = '0;
      role_out_nxt = role_r;
    end
  end

  // Follow the switch until its ALIGN pair is out
  // A pair already in progress when o_switch_now rises carries the old map, so
  // the o_align_sent pulse of the cycle after it is not counted.
  always_comb begin
    switch_state_nxt = switch_state_r;
    switch_automatic_nxt = switch_automatic_r;
    auto_switched_nxt = 1'b0;
    if (switch_now_r) begin
      switch_state_nxt = SWITCH_SETTLE;
    end else if (switch_state_r == SWITCH_SETTLE) begin
      switch_state_nxt = SWITCH_WAIT;
    end else if ((switch_state_r == SWITCH_WAIT) && i_align_sent) begin
      switch_state_nxt  = SWITCH_IDLE;
      auto_switched_nxt = switch_automatic_r;
    end
    if (switch_event) begin
      switch_automatic_nxt = switch_automatic ||
          (switch_automatic_r && (switch_now_r || (switch_state_r != SWITCH_IDLE)));
    end
  end

  // Handshake state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        role_r[lane]         <= ROLE_ACTIVE;
        dir_r[lane]          <= DIR_BOTH;
        role_out_r[lane]     <= ROLE_ACTIVE;
        request_role_r[lane] <= ROLE_ACTIVE;
        request_dir_r[lane]  <= DIR_BOTH;
        held_role_r[lane]    <= ROLE_ACTIVE;
        held_dir_r[lane]     <= DIR_BOTH;
      end
      size_r              <= count_t'(LANES);
      set_tag_r           <= '0;
      synced_r            <= 1'b1;
      rx_keep_r           <= '0;
      pending_r           <= 1'b0;
      request_automatic_r <= 1'b0;
      tag_r               <= '0;
      request_due_r       <= 1'b0;
      repeat_count_r      <= '0;
      seen_r              <= 1'b0;
      far_tag_r           <= '0;
      far_accepted_r      <= 1'b0;
      far_automatic_r     <= 1'b0;
      answer_due_r        <= 1'b0;
      held_r              <= 1'b0;
      send_busy_r         <= 1'b0;
      send_request_r      <= 1'b0;
      send_words_r        <= '0;
      switch_now_r        <= 1'b0;
      switch_state_r      <= SWITCH_IDLE;
      switch_automatic_r  <= 1'b0;
      auto_switched_r     <= 1'b0;
      commit_done_r       <= 1'b0;
      commit_refused_r    <= 1'b0;
    end else begin
      role_r              <= role_nxt;
      dir_r               <= dir_nxt;
      role_out_r          <= role_out_nxt;
      request_role_r      <= request_role_nxt;
      request_dir_r       <= request_dir_nxt;
      held_role_r         <= held_role_nxt;
      held_dir_r          <= held_dir_nxt;
      size_r              <= size_nxt;
      set_tag_r           <= set_tag_nxt;
      synced_r            <= synced_nxt;
      rx_keep_r           <= rx_keep_nxt;
      pending_r           <= pending_nxt;
      request_automatic_r <= request_automatic_nxt;
      tag_r               <= tag_nxt;
      request_due_r       <= request_due_nxt;
      repeat_count_r      <= repeat_count_nxt;
      seen_r              <= seen_nxt;
      far_tag_r           <= far_tag_nxt;
      far_accepted_r      <= far_accepted_nxt;
      far_automatic_r     <= far_automatic_nxt;
      answer_due_r        <= answer_due_nxt;
      held_r              <= held_nxt;
      send_busy_r         <= send_busy_nxt;
      send_request_r      <= send_request_nxt;
      send_words_r        <= send_words_nxt;
      switch_now_r        <= switch_event;
      switch_state_r      <= switch_state_nxt;
      switch_automatic_r  <= switch_automatic_nxt;
      auto_switched_r     <= auto_switched_nxt;
      commit_done_r       <= commit_done_nxt;
      commit_refused_r    <= commit_refused_nxt;
    end
  end

  // Count transmitting lanes
  assign tx_count = count_of(i_tx_map);

  // Link up and frame limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r    <= 1'b0;
      limit_rows_r <= '0;
    end else begin
      link_up_r <= (i_tx_map != '0) && ((i_tx_map & ~i_lane_active) == '0) && ((role_is(
          role_r, ROLE_ACTIVE
      ) & receiving(
          dir_r
      ) & ~i_deskewed) == '0);
      limit_rows_r <= LIMIT_ROWS[tx_count];
    end
  end

  assign o_lane_role        = role_out_r;
  assign o_tx_map_next      = role_is(role_r, ROLE_ACTIVE) & sending(dir_r);
  assign o_hot_map          = role_is(role_out_r, ROLE_HOT) & i_lane_active;
  assign o_rx_set           = (powered(role_r) & receiving(dir_r)) | rx_keep_r;
  assign o_switch_now       = switch_now_r;
  assign o_tag              = set_tag_r[ALIGN_TAG_BITS-1:0];
  assign o_commit_done      = commit_done_r;
  assign o_commit_refused   = commit_refused_r;
  assign o_link_up          = link_up_r;
  assign o_replay_hold      = pending_r || switch_now_r || (switch_state_r != SWITCH_IDLE);
  assign o_auto_switched    = auto_switched_r;
  assign o_frame_limit_rows = limit_rows_r;
  assign o_lset_valid       = send_busy_r;
  assign o_lset_words       = send_words_r;

  // The far end's ALIGN registers are read as levels, and bytes outside the
  // decoded fields carry the CRC-8 that the receiver has already checked
  logic unused_inputs;
  assign unused_inputs = ^{
    i_rx_align_seen,
    rx_header[31:24],
    rx_header[15:12],
    i_lset_words[1][31:8+FIELD_BITS],
    i_lset_words[2][31:8+FIELD_BITS]
  };

`ifndef SYNTHESIS
  // Assertions
  a_commit_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit_done && o_commit_refused));

  a_limit_whole_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_frame_limit_rows) * LANES <= FRAME_WORDS);

  a_lset_ready_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lset_ready |-> o_lset_valid);

  a_lset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lset_valid && !i_lset_ready |=> o_lset_valid && $stable(
      o_lset_words
  ));

  a_map_moves_with_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      o_tx_map_next
  ) |-> o_switch_now);

  a_transmit_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tx_map_next & ~powered(
      o_lane_role
  )) == '0);

  a_receive_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rx_set & ~powered(
      o_lane_role
  )) == '0);

  a_power_down_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((powered(
      role_out_r
  ) & ~powered(
      role_out_nxt
  )) != '0) |-> !synced_r && synced_nxt);

  a_hold_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> o_replay_hold);

  a_new_tag_differs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pending_r
  ) |-> tag_r[ALIGN_TAG_BITS-1:0] != set_tag_r[ALIGN_TAG_BITS-1:0]);
`endif

endmodule
