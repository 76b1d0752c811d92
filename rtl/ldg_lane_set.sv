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
    output logic [LANES-1:0][1:0] o_lane_dir,
    output logic [LANES-1:0][1:0] o_table_role,
    output logic [LANES-1:0][1:0] o_table_dir,
    input logic [LANES-1:0] i_tx_map,
    output logic [LANES-1:0] o_tx_map_next,
    output logic o_switch_now,
    input logic i_tx_queued,
    output logic o_take_hold,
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
  localparam int WARM_BITS = 12;

  // Cycles the transmit queue must stay empty before a held switch, enough
  // for the group register and the gearbox of the multi-lane transmitter to
  // drain, one ALIGN pair included
  localparam int GEARBOX_WORDS = 1 << $clog2(2 * (LANES + 2));
  localparam int DRAIN_CYCLES = GEARBOX_WORDS + LANES + 4;
  localparam int DRAIN_BITS = $clog2(DRAIN_CYCLES + 1);

  // Cycles a warm-up may take, the single-lane reinitialization bound
  localparam logic [WARM_BITS-1:0] WARM_LIMIT = WARM_BITS'(2343);

  // Cycles an automatic request that adds a lane may be held for that lane,
  // the same bound
  localparam logic [WARM_BITS-1:0] JOIN_LIMIT = WARM_LIMIT;

  // ALIGN pairs sent after the warm-up lanes are ready, so that the far end
  // has deskewed them before the final request arrives
  localparam int WARM_PAIRS = 2;

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef enum logic [1:0] {
    SWITCH_IDLE,
    SWITCH_SETTLE,
    SWITCH_WAIT
  } switch_state_e;

  // Steps of a commit
  typedef enum logic [1:0] {
    JOB_REQUEST,
    JOB_WARMING,
    JOB_FINAL_DUE,
    JOB_FINAL
  } job_step_e;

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

  // Direction a lane runs in, both for any lane that is not active
  function automatic field_t live_dirs(field_t roles, field_t dirs);
    field_t live;
    for (int lane = 0; lane < LANES; lane++) begin
      live[lane] = (roles[lane] == ROLE_ACTIVE) ? dirs[lane] : DIR_BOTH;
    end
    return live;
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

  function automatic word_t header_word(lset_op_e op, logic is_automatic, logic warm, logic master,
                                       tag_t tag);
    return seal_control(CODE_LSET, {3'b000, warm, master, is_automatic, op}, tag);
  endfunction

  // Committed table and lane set in force
  field_t role_r;
  field_t dir_r;
  count_t size_r;
  tag_t set_tag_r;
  logic synced_r;
  logic set_warm_r;
  field_t role_out_r;
  field_t dir_out_r;
  map_t rx_keep_r;

  // Own request
  logic pending_r;
  logic request_automatic_r;
  logic request_warm_r;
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
  logic far_warm_r;
  logic answer_due_r;

  // Automatic request from the far end held for a joining lane
  logic join_hold_r;
  tag_t join_tag_r;
  logic [WARM_BITS-1:0] join_timer_r;

  // Commit waiting for the handshake
  logic held_r;
  field_t held_role_r;
  field_t held_dir_r;

  // Commit being carried out
  logic job_r;
  job_step_e job_step_r;
  logic job_report_r;
  field_t job_role_r;
  field_t job_dir_r;
  map_t warm_map_r;
  field_t saved_role_r;
  field_t saved_dir_r;
  logic [WARM_BITS-1:0] warm_timer_r;
  logic [1:0] warm_pairs_r;
  logic restore_due_r;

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

  // Switch held for a change of the frame limit
  logic hold_r;
  logic take_hold_r;
  logic [DRAIN_BITS-1:0] drain_count_r;
  logic [ALIGN_TAG_BITS-1:0] hold_tag_r;
  count_t switch_tx_count;
  logic limit_changes;
  logic hold_start;
  logic hold_release;

  // Next state
  field_t role_nxt;
  field_t dir_nxt;
  count_t size_nxt;
  tag_t set_tag_nxt;
  logic synced_nxt;
  logic set_warm_nxt;
  field_t role_out_nxt;
  field_t dir_out_nxt;
  map_t rx_keep_nxt;
  logic pending_nxt;
  logic request_automatic_nxt;
  logic request_warm_nxt;
  field_t request_role_nxt;
  field_t request_dir_nxt;
  tag_t tag_nxt;
  logic request_due_nxt;
  logic [REPEAT_BITS-1:0] repeat_count_nxt;
  logic seen_nxt;
  tag_t far_tag_nxt;
  logic far_accepted_nxt;
  logic far_automatic_nxt;
  logic far_warm_nxt;
  logic answer_due_nxt;
  logic held_nxt;
  field_t held_role_nxt;
  field_t held_dir_nxt;
  logic job_nxt;
  job_step_e job_step_nxt;
  logic job_report_nxt;
  field_t job_role_nxt;
  field_t job_dir_nxt;
  map_t warm_map_nxt;
  field_t saved_role_nxt;
  field_t saved_dir_nxt;
  logic [WARM_BITS-1:0] warm_timer_nxt;
  logic [1:0] warm_pairs_nxt;
  logic restore_due_nxt;
  logic send_busy_nxt;
  logic send_request_nxt;
  word_t [2:0] send_words_nxt;
  switch_state_e switch_state_nxt;
  logic switch_automatic_nxt;
  logic auto_switched_nxt;
  logic job_done;
  logic job_refused;
  logic fast_done;
  logic answer_report;
  logic commit_done_nxt;
  logic commit_refused_nxt;

  // Received words
  word_t rx_header;
  lset_op_e rx_op;
  logic rx_automatic;
  logic rx_master;
  logic rx_warm;
  tag_t rx_tag;
  field_t rx_roles;
  field_t rx_dirs;
  logic rx_words_ok;
  logic request_in;
  logic answer_in;
  logic far_wins;
  logic [2*FIELD_BITS-1:0] rx_key;
  logic [2*FIELD_BITS-1:0] own_key;
  logic same_kind;
  logic far_lower;
  logic joint;
  logic far_ready;
  map_t rx_joining;
  logic rx_removes;
  logic join_expired;
  logic join_wait;
  logic join_busy;
  logic join_hold;
  logic request_joins;

  // Failure handling and restore
  map_t was_up_r;
  map_t up;
  map_t down;
  map_t spares;
  map_t failed_pick;
  map_t spare_pick;
  logic [1:0] failed_dir;
  count_t active_count;
  field_t fail_role;
  field_t fail_dir;
  field_t restore_role;
  field_t restore_dir;
  field_t auto_role;
  field_t auto_dir;
  logic fail_wanted;
  logic restore_wanted;
  logic rejoin_wanted;
  logic auto_wanted;
  logic idle;

  // Commit steps
  map_t warm_need;
  field_t warm_role;
  field_t warm_dir;
  logic warm_ready;
  logic job_start;
  logic held_same;
  logic held_ready;
  logic final_ready;

  // Switch and commit
  logic switch_event;
  field_t switch_role;
  field_t switch_dir;
  tag_t switch_tag;
  logic switch_automatic;
  logic switch_resize;
  logic switch_warm;
  field_t switch_live;
  field_t held_live;
  logic cfg_same;
  tag_t tag_step;
  tag_t new_tag;
  logic load_answer;
  logic load_request;
  map_t far_tx_expected;
  logic far_switched;
  logic own_switch_done;
  count_t tx_count;
  count_t tx_count_now;
  count_t tx_count_next;

  // Decode received LSET words
  assign rx_header = i_lset_words[0];
  assign rx_op = lset_op_e'(rx_header[9:8]);
  assign rx_automatic = rx_header[10];
  assign rx_master = rx_header[11];
  assign rx_warm = rx_header[12];
  assign rx_tag = rx_header[23:16];
  assign rx_roles = i_lset_words[1][8+:FIELD_BITS];
  assign rx_dirs = mirror(live_dirs(rx_roles, i_lset_words[2][8+:FIELD_BITS]));
  assign rx_words_ok = i_lset_valid && (rx_header[7:0] == CODE_LSET) &&
      (i_lset_words[1][7:0] == CODE_LSET_ROLES) && (i_lset_words[2][7:0] == CODE_LSET_DIRS);
  assign request_in = rx_words_ok && (rx_op == LSET_REQUEST);
  assign answer_in = rx_words_ok && pending_r && (rx_tag == tag_r) &&
      ((rx_op == LSET_ACCEPT) || (rx_op == LSET_REFUSE));

  // Settle a collision, automatic first, then the master
  // With equal master bits the lower table wins, then the lower tag, both
  // compared as sent, so both ends pick the same winner. Two automatic
  // requests that also tie on the tag and name the same table are both
  // accepted, which commits one table and one tag at both ends.
  assign rx_key = {rx_roles, live_dirs(rx_roles, i_lset_words[2][8+:FIELD_BITS])};
  assign own_key = {request_role_r, live_dirs(request_role_r, request_dir_r)};
  assign same_kind = rx_automatic == request_automatic_r;
  assign far_lower = (rx_key < own_key) || ((rx_key == own_key) && (rx_tag < tag_r));
  assign joint = rx_automatic && request_automatic_r && (rx_key == own_key) &&
      (rx_tag == tag_r) && (rx_roles == request_role_r) &&
      (rx_dirs == live_dirs(request_role_r, request_dir_r));
  assign far_wins = (rx_automatic && !request_automatic_r) ||
      (same_kind && (rx_master != i_cfg_master) && rx_master) ||
      (same_kind && (rx_master == i_cfg_master) && (far_lower || joint));

  // Lanes this end must receive on are up and deskewed
  function automatic logic lanes_ready(field_t roles, field_t dirs, map_t ready);
    return (role_is(roles, ROLE_ACTIVE) & receiving(dirs) & ~ready) == '0;
  endfunction

  // A table leaves each end at least one active lane to send on
  function automatic logic usable(field_t roles, field_t dirs);
    return ((role_is(roles, ROLE_ACTIVE) & sending(dirs)) != '0) &&
        ((role_is(roles, ROLE_ACTIVE) & receiving(dirs)) != '0);
  endfunction

  assign up = i_lane_active & i_deskewed;
  assign far_ready = lanes_ready(rx_roles, rx_dirs, up);

  // Hold an automatic request that adds a lane not yet deskewed here
  // A request that removes an active lane is a failure and is answered at once,
  // so a hot-spare takeover never waits here. A held request is taken anyway
  // once this end has a failure of its own or the bound has passed, so failure
  // handling never waits behind a lane that does not deskew. Two joint
  // requests are accepted at once, because the far end accepts this end's.
  assign rx_joining = role_is(rx_roles, ROLE_ACTIVE) & receiving(rx_dirs) &
      ~(role_is(role_r, ROLE_ACTIVE) & receiving(dir_r));
  assign rx_removes = (role_is(role_r, ROLE_ACTIVE) & ~role_is(rx_roles, ROLE_ACTIVE)) != '0;
  assign join_expired = join_hold_r && (rx_tag == join_tag_r) && (join_timer_r == JOIN_LIMIT);
  assign join_wait = rx_automatic && !rx_removes && ((rx_joining & ~up) != '0) &&
      (down == '0) && !join_expired && !(pending_r && joint);
  assign join_busy = join_hold_r && (join_timer_r != JOIN_LIMIT);

  // Let replays go on while the own request only adds lanes
  // Such a request can stay pending while the far end holds it, and every lane
  // in use still works, so the retry layer need not wait for its switch.
  assign request_joins = request_automatic_r &&
      ((role_is(role_r, ROLE_ACTIVE) & ~role_is(request_role_r, ROLE_ACTIVE)) == '0);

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
  assign spares = role_is(role_r, ROLE_HOT) & up;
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

  // Build the failure table
  // A failed lane becomes a hot spare, so it rejoins once it is up again. A drop
  // that would leave an end with no lane to send on is not requested, because the
  // answer could not come back. The lane layer restarts the failed lane instead.
  always_comb begin
    fail_role = role_r;
    fail_dir  = dir_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (failed_pick[lane]) begin
        fail_role[lane] = ROLE_HOT;
        fail_dir[lane]  = DIR_BOTH;
      end
      if (spare_pick[lane]) begin
        fail_role[lane] = ROLE_ACTIVE;
        fail_dir[lane]  = (down != '0) ? failed_dir : DIR_BOTH;
      end
    end
  end

  // Build the restore table, the lanes of a failed warm-up as they were
  always_comb begin
    restore_role = role_r;
    restore_dir  = dir_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (warm_map_r[lane]) begin
        restore_role[lane] = saved_role_r[lane];
        restore_dir[lane]  = saved_dir_r[lane];
      end
    end
  end

  // Choose the automatic request, failures first
  // A lane is not rejoined while a commit warms up lanes, so that a warming
  // lane is not taken into the set before the final table. The far end knows
  // this only from the warm-up table in force, which leaves its active set
  // below the committed size.
  assign idle = !pending_r && synced_r;
  assign fail_wanted = (down != '0) && usable(fail_role, fail_dir);
  assign restore_wanted = restore_due_r && usable(restore_role, restore_dir) &&
      ((restore_role != role_r) || (restore_dir != dir_r));
  assign rejoin_wanted = !job_r && !set_warm_r && (down == '0) && (active_count < size_r) &&
      (spares != '0) && usable(fail_role, fail_dir);
  assign auto_wanted = idle && (fail_wanted || restore_wanted || rejoin_wanted);
  assign auto_role = (fail_wanted || !restore_wanted) ? fail_role : restore_role;
  assign auto_dir = (fail_wanted || !restore_wanted) ? fail_dir : restore_dir;

  // Lanes a commit must warm up first
  // Cold and off lanes that the table powers, and active one-way lanes whose
  // quiet direction the table needs again.
  assign held_live = live_dirs(held_role_r, held_dir_r);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      warm_need[lane] = (!is_powered(role_r[lane]) && is_powered(held_role_r[lane])) ||
          ((role_r[lane] == ROLE_ACTIVE) && (dir_r[lane] != DIR_BOTH) &&
           is_powered(held_role_r[lane]) && (held_live[lane] != dir_r[lane]));
    end
    warm_role = role_r;
    warm_dir  = dir_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (warm_need[lane]) begin
        warm_role[lane] = ROLE_HOT;
        warm_dir[lane]  = DIR_BOTH;
      end
    end
  end

  assign held_same = (held_role_r == role_r) && (held_live == dir_r);
  assign held_ready = lanes_ready(
      held_role_r, held_dir_r, up | warm_need
  ) && usable(
      held_role_r, held_dir_r
  );
  assign final_ready = lanes_ready(job_role_r, job_dir_r, up) && usable(job_role_r, job_dir_r);
  assign warm_ready = (warm_map_r & ~up) == '0;
  assign job_start = held_r && !job_r && idle && !auto_wanted && !i_lset_valid && !join_busy;

  // Choose a new tag that differs in its ALIGN bits from the tag in force
  assign tag_step = tag_r + tag_t'(1);
  assign new_tag = (tag_step[ALIGN_TAG_BITS-1:0] == set_tag_r[ALIGN_TAG_BITS-1:0]) ?
      tag_step + tag_t'(1) : tag_step;

  assign cfg_same = (i_cfg_role == role_r) && (live_dirs(i_cfg_role, i_cfg_dir) == dir_r);

  // Far end transmits on the lanes this end receives on, and has seen this
  // end's own switching ALIGN rows only after they are out
  assign far_tx_expected = role_is(role_r, ROLE_ACTIVE) & receiving(dir_r);
  assign own_switch_done = !hold_r && !switch_now_r && (switch_state_r == SWITCH_IDLE);
  assign far_switched = own_switch_done &&
      (i_rx_align_tag == set_tag_r[ALIGN_TAG_BITS-1:0]) && (i_rx_map == far_tx_expected);

  // Handshake
  always_comb begin
    role_nxt = role_r;
    dir_nxt = dir_r;
    size_nxt = size_r;
    set_tag_nxt = set_tag_r;
    synced_nxt = synced_r;
    set_warm_nxt = set_warm_r;
    role_out_nxt = role_out_r;
    dir_out_nxt = dir_out_r;
    rx_keep_nxt = rx_keep_r;
    pending_nxt = pending_r;
    request_automatic_nxt = request_automatic_r;
    request_warm_nxt = request_warm_r;
    request_role_nxt = request_role_r;
    request_dir_nxt = request_dir_r;
    tag_nxt = tag_r;
    request_due_nxt = request_due_r;
    repeat_count_nxt = repeat_count_r;
    seen_nxt = seen_r;
    far_tag_nxt = far_tag_r;
    far_accepted_nxt = far_accepted_r;
    far_automatic_nxt = far_automatic_r;
    far_warm_nxt = far_warm_r;
    answer_due_nxt = answer_due_r;
    held_nxt = held_r;
    held_role_nxt = held_role_r;
    held_dir_nxt = held_dir_r;
    job_nxt = job_r;
    job_step_nxt = job_step_r;
    job_report_nxt = job_report_r;
    job_role_nxt = job_role_r;
    job_dir_nxt = job_dir_r;
    warm_map_nxt = warm_map_r;
    saved_role_nxt = saved_role_r;
    saved_dir_nxt = saved_dir_r;
    warm_timer_nxt = warm_timer_r;
    warm_pairs_nxt = warm_pairs_r;
    restore_due_nxt = restore_due_r;
    send_busy_nxt = send_busy_r;
    send_request_nxt = send_request_r;
    send_words_nxt = send_words_r;
    job_done = 1'b0;
    job_refused = 1'b0;
    switch_event = 1'b0;
    switch_role = role_r;
    switch_dir = dir_r;
    switch_tag = set_tag_r;
    switch_automatic = 1'b0;
    switch_resize = 1'b0;
    switch_warm = 1'b0;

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
                                      far_warm_r, i_cfg_master, far_tag_r);
      send_words_nxt[1] = table_word(CODE_LSET_ROLES, role_r, ROLE_OFF);
      send_words_nxt[2] = table_word(CODE_LSET_DIRS, dir_r, DIR_BOTH);
    end
    if (load_request) begin
      request_due_nxt = 1'b0;
      send_busy_nxt = 1'b1;
      send_request_nxt = 1'b1;
      send_words_nxt[0] = header_word(LSET_REQUEST, request_automatic_r, request_warm_r,
                                      i_cfg_master, tag_r);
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
        switch_resize = !request_automatic_r && !request_warm_r;
        switch_warm = request_warm_r;
      end
    end

    // Answer a request from the far end
    // A held request gets no answer, and its next copy is judged afresh.
    join_hold = 1'b0;
    if (request_in) begin
      if (seen_r && (rx_tag == far_tag_r)) begin
        answer_due_nxt = 1'b1;
      end else if (pending_r && !far_wins) begin
        answer_due_nxt = 1'b1;
        seen_nxt = 1'b1;
        far_tag_nxt = rx_tag;
        far_automatic_nxt = rx_automatic;
        far_warm_nxt = rx_warm;
        far_accepted_nxt = 1'b0;
      end else begin
        if (pending_r) begin
          pending_nxt = 1'b0;
          request_due_nxt = 1'b0;
        end
        if (join_wait) begin
          join_hold = 1'b1;
        end else begin
          answer_due_nxt = 1'b1;
          seen_nxt = 1'b1;
          far_tag_nxt = rx_tag;
          far_automatic_nxt = rx_automatic;
          far_warm_nxt = rx_warm;
          far_accepted_nxt = rx_automatic || far_ready;
          if (rx_automatic || far_ready) begin
            switch_event = 1'b1;
            switch_role = rx_roles;
            switch_dir = rx_dirs;
            switch_tag = rx_tag;
            switch_automatic = rx_automatic;
            switch_resize = !rx_automatic && !rx_warm;
            switch_warm = rx_warm;
          end
        end
      end
    end

    // Step the commit on the fate of its own request
    // A lost collision counts as a refusal like an answer does.
    if (job_r && pending_r && !pending_nxt && !request_automatic_r) begin
      if (job_step_r == JOB_REQUEST) begin
        if (answer_in && (rx_op == LSET_ACCEPT) && request_warm_r) begin
          job_step_nxt = JOB_WARMING;
          warm_timer_nxt = '0;
          warm_pairs_nxt = '0;
        end else begin
          job_nxt = 1'b0;
          job_done = answer_in && (rx_op == LSET_ACCEPT);
          job_refused = !job_done;
        end
      end else begin
        job_nxt = 1'b0;
        job_done = answer_in && (rx_op == LSET_ACCEPT);
        job_refused = !job_done;
        restore_due_nxt = !job_done;
      end
    end

    // Wait for the warm-up lanes, then two ALIGN pairs
    if (job_r && (job_step_r == JOB_WARMING)) begin
      if (warm_timer_r != WARM_LIMIT) begin
        warm_timer_nxt = warm_timer_r + 1'b1;
      end
      if (warm_ready && synced_r) begin
        if (i_align_sent) begin
          warm_pairs_nxt = warm_pairs_r + 1'b1;
        end
      end else begin
        warm_pairs_nxt = '0;
      end
      if (warm_pairs_r == 2'(WARM_PAIRS)) begin
        job_step_nxt = JOB_FINAL_DUE;
      end else if (warm_timer_r == WARM_LIMIT) begin
        job_nxt = 1'b0;
        job_refused = 1'b1;
        restore_due_nxt = 1'b1;
      end
    end

    // Send the final table once the handshake is free
    if (job_r && (job_step_r == JOB_FINAL_DUE) && idle && !auto_wanted && !i_lset_valid) begin
      if (final_ready) begin
        job_step_nxt = JOB_FINAL;
        pending_nxt = 1'b1;
        request_automatic_nxt = 1'b0;
        request_warm_nxt = 1'b0;
        request_role_nxt = job_role_r;
        request_dir_nxt = job_dir_r;
        tag_nxt = new_tag;
        request_due_nxt = 1'b1;
      end else begin
        job_nxt = 1'b0;
        job_refused = 1'b1;
        restore_due_nxt = 1'b1;
      end
    end

    // Start the waiting commit
    if (job_start) begin
      held_nxt = 1'b0;
      job_role_nxt = held_role_r;
      job_dir_nxt = held_live;
      warm_map_nxt = warm_need;
      saved_role_nxt = role_r;
      saved_dir_nxt = dir_r;
      if (held_same) begin
        job_done = 1'b1;
      end else if (!held_ready || ((warm_need != '0) && !usable(warm_role, warm_dir))) begin
        job_refused = 1'b1;
      end else begin
        job_nxt = 1'b1;
        job_step_nxt = JOB_REQUEST;
        pending_nxt = 1'b1;
        request_automatic_nxt = 1'b0;
        request_warm_nxt = warm_need != '0;
        request_role_nxt = (warm_need != '0) ? warm_role : held_role_r;
        request_dir_nxt = (warm_need != '0) ? warm_dir : held_live;
        tag_nxt = new_tag;
        request_due_nxt = 1'b1;
      end
    end

    // Take a commit
    // An unchanged table is done at once when nothing is in progress. Any other
    // commit waits, and replaces an older one that has not started.
    fast_done = 1'b0;
    if (i_commit) begin
      job_report_nxt = 1'b0;
      if (!job_r && !held_r && !pending_r && cfg_same && !switch_event) begin
        fast_done = 1'b1;
      end else begin
        held_nxt = 1'b1;
        held_role_nxt = i_cfg_role;
        held_dir_nxt = i_cfg_dir;
      end
    end else if (job_start) begin
      job_report_nxt = 1'b1;
    end

    // Answer only the newest commit
    // A commit that arrives now makes every earlier answer stale.
    answer_report = job_r ? job_report_r : 1'b1;
    commit_done_nxt = fast_done || (job_done && answer_report && !i_commit);
    commit_refused_nxt = job_refused && answer_report && !i_commit;

    // Start an automatic request
    if (auto_wanted && !i_lset_valid) begin
      pending_nxt = 1'b1;
      request_automatic_nxt = 1'b1;
      request_warm_nxt = 1'b0;
      request_role_nxt = auto_role;
      request_dir_nxt = auto_dir;
      tag_nxt = new_tag;
      request_due_nxt = 1'b1;
      if (!fail_wanted && restore_wanted) begin
        restore_due_nxt = 1'b0;
      end
    end
    if (restore_due_r && !restore_wanted && !fail_wanted && idle) begin
      restore_due_nxt = 1'b0;
    end

    // Switch to the new table
    // Lanes that leave the set stay powered and received, and keep their
    // directions, until the far end's ALIGN rows show that it has switched too.
    // A quiet direction of an active lane wakes only then, because waking
    // restarts the lane while the far end may still send on it.
    switch_live = live_dirs(switch_role, switch_dir);
    if (switch_event) begin
      role_nxt = switch_role;
      dir_nxt = switch_live;
      set_tag_nxt = switch_tag;
      set_warm_nxt = switch_warm;
      if (switch_resize) begin
        size_nxt = count_of(role_is(switch_role, ROLE_ACTIVE));
      end
      synced_nxt  = 1'b0;
      rx_keep_nxt = (synced_r ? '0 : rx_keep_r) | o_rx_set;
      for (int lane = 0; lane < LANES; lane++) begin
        // Keep a one-way active lane active until the far end has switched
        // A hot spare runs both ways, so taking the new role now would wake the
        // quiet direction and restart the lane while the far end still uses it.
        if ((is_powered(switch_role[lane]) || !is_powered(role_out_r[lane])) &&
            !((role_out_r[lane] == ROLE_ACTIVE) && (dir_out_r[lane] != DIR_BOTH) &&
              (switch_role[lane] == ROLE_HOT))) begin
          role_out_nxt[lane] = switch_role[lane];
        end
        if ((switch_live[lane] == dir_out_r[lane]) ||
            ((switch_live[lane] == DIR_BOTH) && (role_r[lane] != ROLE_ACTIVE))) begin
          dir_out_nxt[lane] = switch_live[lane];
        end
      end
    end else if (!synced_r && far_switched) begin
      synced_nxt   = 1'b1;
      rx_keep_nxt  = '0;
      role_out_nxt = role_r;
      dir_out_nxt  = dir_r;
    end
  end

  // Hold a switch that changes the frame limit
  // Frames taken with the old limit must leave on the old map, so from the
  // accept until the switching ALIGN pair is out no new frame is taken, and
  // the pair waits until the transmit queue has been empty long enough to
  // clear the multi-lane transmitter. With the link down nothing drains, so
  // such a switch goes at once.
  assign switch_tx_count = count_of(role_is(switch_role, ROLE_ACTIVE) & sending(switch_live));
  assign limit_changes = LIMIT_ROWS[switch_tx_count] != LIMIT_ROWS[count_of(i_tx_map)];
  assign hold_start = switch_event && link_up_r && limit_changes;
  assign hold_release = hold_r && (!link_up_r || (drain_count_r == DRAIN_BITS'(DRAIN_CYCLES)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_hold_r <= 1'b0;
    end else if (hold_start) begin
      take_hold_r <= 1'b1;
    end else if (own_switch_done) begin
      take_hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= 1'b0;
      drain_count_r <= '0;
      hold_tag_r    <= '0;
    end else if (hold_start) begin
      hold_r        <= 1'b1;
      drain_count_r <= '0;
      hold_tag_r    <= set_tag_r[ALIGN_TAG_BITS-1:0];
    end else if (hold_release) begin
      hold_r <= 1'b0;
    end else if (hold_r) begin
      drain_count_r <= i_tx_queued ? '0 : drain_count_r + 1'b1;
    end
  end

  // Time a held request from its first copy
  // Any answered request or switch ends the hold. A new tag starts it again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_hold_r  <= 1'b0;
      join_tag_r   <= '0;
      join_timer_r <= '0;
    end else if (join_hold && (!join_hold_r || (rx_tag != join_tag_r))) begin
      join_hold_r  <= 1'b1;
      join_tag_r   <= rx_tag;
      join_timer_r <= '0;
    end else if (switch_event || (request_in && !join_hold)) begin
      join_hold_r <= 1'b0;
    end else if (join_busy) begin
      join_timer_r <= join_timer_r + 1'b1;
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
        dir_out_r[lane]      <= DIR_BOTH;
        job_role_r[lane]     <= ROLE_ACTIVE;
        job_dir_r[lane]      <= DIR_BOTH;
        saved_role_r[lane]   <= ROLE_ACTIVE;
        saved_dir_r[lane]    <= DIR_BOTH;
      end
      request_warm_r      <= 1'b0;
      far_warm_r          <= 1'b0;
      job_r               <= 1'b0;
      job_step_r          <= JOB_REQUEST;
      job_report_r        <= 1'b0;
      warm_map_r          <= '0;
      warm_timer_r        <= '0;
      warm_pairs_r        <= '0;
      restore_due_r       <= 1'b0;
      size_r              <= count_t'(LANES);
      set_tag_r           <= '0;
      set_warm_r          <= 1'b0;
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
      dir_out_r           <= dir_out_nxt;
      job_role_r          <= job_role_nxt;
      job_dir_r           <= job_dir_nxt;
      saved_role_r        <= saved_role_nxt;
      saved_dir_r         <= saved_dir_nxt;
      request_warm_r      <= request_warm_nxt;
      far_warm_r          <= far_warm_nxt;
      job_r               <= job_nxt;
      job_step_r          <= job_step_nxt;
      job_report_r        <= job_report_nxt;
      warm_map_r          <= warm_map_nxt;
      warm_timer_r        <= warm_timer_nxt;
      warm_pairs_r        <= warm_pairs_nxt;
      restore_due_r       <= restore_due_nxt;
      size_r              <= size_nxt;
      set_tag_r           <= set_tag_nxt;
      set_warm_r          <= set_warm_nxt;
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
      switch_now_r        <= (switch_event && !hold_start) || hold_release;
      switch_state_r      <= switch_state_nxt;
      switch_automatic_r  <= switch_automatic_nxt;
      auto_switched_r     <= auto_switched_nxt;
      commit_done_r       <= commit_done_nxt;
      commit_refused_r    <= commit_refused_nxt;
    end
  end

  // Count transmitting lanes
  // A new frame takes the smaller limit of the map in use and the committed
  // map. Frames are not taken while a switch that changes the limit is held
  // or its ALIGN pair is on its way out, so the smaller limit only matters
  // for a switch made while the link is down.
  assign tx_count_now = count_of(i_tx_map);
  assign tx_count_next = count_of(role_is(role_r, ROLE_ACTIVE) & sending(dir_r));
  assign tx_count = (tx_count_next < tx_count_now) ? tx_count_next : tx_count_now;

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
  assign o_lane_dir         = live_dirs(role_out_r, dir_out_r);
  assign o_table_role       = role_r;
  assign o_table_dir        = dir_r;
  assign o_tx_map_next      = hold_r ? i_tx_map : role_is(role_r, ROLE_ACTIVE) & sending(dir_r);
  assign o_hot_map          = role_is(role_out_r, ROLE_HOT) & i_lane_active;
  assign o_rx_set           = ((powered(role_r) & receiving(dir_r)) | rx_keep_r) &
      receiving(o_lane_dir);
  assign o_switch_now       = switch_now_r;
  assign o_tag              = hold_r ? hold_tag_r : set_tag_r[ALIGN_TAG_BITS-1:0];
  assign o_commit_done      = commit_done_r && !i_commit;
  assign o_commit_refused   = commit_refused_r && !i_commit;
  assign o_link_up          = link_up_r;
  assign o_replay_hold      = (pending_r && !request_joins) || hold_r || switch_now_r ||
      (switch_state_r != SWITCH_IDLE);
  assign o_take_hold        = take_hold_r;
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
    rx_header[15:13],
    i_lset_words[1][31:8+FIELD_BITS],
    i_lset_words[2][31:8+FIELD_BITS]
  };

`ifndef SYNTHESIS
  // Assertions
  map_t one_way_out;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      one_way_out[lane] = o_lane_dir[lane] != DIR_BOTH;
    end
  end

  // A quiet direction wakes only once the far end's ALIGN rows name the new set
  a_wake_after_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !synced_nxt |=> (($past(one_way_out) & ~one_way_out) == '0))
  else $error("lane direction woke before the far end switched");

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && !request_joins |-> o_replay_hold);

  function automatic logic narrows(field_t old_dirs, field_t new_dirs);
    logic found;
    found = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      found = found || ((new_dirs[lane] != old_dirs[lane]) && (new_dirs[lane] != DIR_BOTH));
    end
    return found;
  endfunction

  a_narrow_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) narrows(
      dir_out_r, dir_out_nxt
  ) |-> !synced_r && synced_nxt);

  a_warm_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_timer_r <= WARM_LIMIT);

  a_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r && !job_start |=> held_r);

  a_job_request_manual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && !request_automatic_r |-> job_r);

  a_no_switch_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !switch_event);

  a_join_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_timer_r <= JOIN_LIMIT);

  a_join_accepted_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_in && switch_event && rx_automatic && !rx_removes && (down == '0) && !join_expired &&
      !(pending_r && joint) |-> (rx_joining & ~up) == '0);

  a_join_no_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_hold && !answer_due_r |=> !answer_due_r);

  a_new_tag_differs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pending_r
  ) |-> tag_r[ALIGN_TAG_BITS-1:0] != set_tag_r[ALIGN_TAG_BITS-1:0]);
`endif

endmodule
