// Lane set table in force and own request

module ldg_lane_set_table
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int TAG_BITS = 8,
    parameter int ALIGN_TAG_BITS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,

    // Received request or answer
    input logic i_answer_in,
    input logic i_answer_accept,
    input logic i_request_lost,
    input logic i_request_won,
    input logic i_far_switch,
    input logic [LANES-1:0][1:0] i_rx_roles,
    input logic [LANES-1:0][1:0] i_rx_dirs,
    input logic [TAG_BITS-1:0] i_rx_tag,
    input logic [7:0] i_rx_interval,
    input logic i_rx_automatic,
    input logic i_rx_warm,

    // Request copies
    input logic i_request_loaded,
    input logic i_request_repeat,

    // New requests
    input logic i_job_request,
    input logic i_job_request_warm,
    input logic [LANES-1:0][1:0] i_job_request_role,
    input logic [LANES-1:0][1:0] i_job_request_dir,
    input logic [7:0] i_job_request_interval,
    input logic i_auto_request,
    input logic [LANES-1:0][1:0] i_auto_role,
    input logic [LANES-1:0][1:0] i_auto_dir,

    // Far end and own transmitter
    input logic [LANES-1:0] i_lane_active,
    input logic [LANES-1:0] i_rx_map,
    input logic i_rx_align_seen,
    input logic [ALIGN_TAG_BITS-1:0] i_rx_align_tag,
    input logic i_own_switch_done,

    // Table in force
    output logic [LANES-1:0][1:0] o_role,
    output logic [LANES-1:0][1:0] o_dir,
    output logic [7:0] o_interval,
    output logic [$clog2(LANES+1)-1:0] o_size,
    output logic [ALIGN_TAG_BITS-1:0] o_set_align_tag,
    output logic o_synced,
    output logic o_set_warm,
    output logic [LANES-1:0][1:0] o_lane_role,
    output logic [LANES-1:0][1:0] o_lane_dir,
    output logic [LANES-1:0] o_hot_map,
    output logic [LANES-1:0] o_rx_set,

    // ALIGN interval of the far end's rows
    output logic [7:0] o_rx_interval,
    output logic o_rx_new_valid,
    output logic [ALIGN_TAG_BITS-1:0] o_rx_tag_new,
    output logic [7:0] o_rx_interval_new,

    // Own request
    output logic o_pending,
    output logic o_request_automatic,
    output logic o_request_warm,
    output logic [LANES-1:0][1:0] o_request_role,
    output logic [LANES-1:0][1:0] o_request_dir,
    output logic [7:0] o_request_interval,
    output logic [TAG_BITS-1:0] o_request_tag,
    output logic o_request_due,
    output logic o_request_hold,

    // Switch to a new table
    output logic o_switch_event,
    output logic o_switch_automatic,
    output logic [LANES-1:0][1:0] o_switch_role,
    output logic [LANES-1:0][1:0] o_switch_live
);

  localparam int COUNT_BITS = $clog2(LANES + 1);

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [7:0] interval_t;
  typedef logic [ALIGN_TAG_BITS-1:0] align_tag_t;

  // Table of the reset LANE_CFG
  localparam field_t RESET_ROLE = {LANES{2'(ROLE_ACTIVE)}};
  localparam field_t RESET_DIR = {LANES{2'(DIR_BOTH)}};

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

  function automatic map_t receiving(field_t dirs);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = (dirs[lane] == DIR_BOTH) || (dirs[lane] == DIR_IN);
    end
    return map;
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

  // Committed table and lane set in force
  field_t role_r;
  field_t dir_r;
  interval_t interval_r;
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
  interval_t request_interval_r;
  tag_t tag_r;
  logic request_due_r;
  logic confirm_r;

  // Sets whose far-end ALIGN rows are awaited, oldest first
  interval_t rx_interval_r;
  logic [1:0] await_valid_r;
  align_tag_t [1:0] await_tag_r;
  interval_t [1:0] await_interval_r;

  // Next state
  field_t role_nxt;
  field_t dir_nxt;
  interval_t interval_nxt;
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
  interval_t request_interval_nxt;
  tag_t tag_nxt;
  logic request_due_nxt;
  logic confirm_nxt;
  interval_t rx_interval_nxt;
  logic [1:0] await_valid_nxt;
  align_tag_t [1:0] await_tag_nxt;
  interval_t [1:0] await_interval_nxt;
  logic own_dropped;
  logic set_record;
  align_tag_t record_tag;
  interval_t record_interval;

  // Switch
  logic switch_event;
  field_t switch_role;
  field_t switch_dir;
  interval_t switch_interval;
  tag_t switch_tag;
  logic switch_automatic;
  logic switch_resize;
  logic switch_warm;
  field_t switch_live;
  tag_t tag_step;
  tag_t new_tag;
  map_t far_tx_expected;
  logic far_switched;
  logic request_joins;

  // Let replays go on while the own request only adds lanes
  // Such a request can stay pending while the far end holds it, and every lane
  // in use still works, so the retry layer need not wait for its switch.
  assign request_joins = request_automatic_r && ((role_is(
      role_r, ROLE_ACTIVE
  ) & ~role_is(
      request_role_r, ROLE_ACTIVE
  )) == '0);

  // Choose a new tag that differs in its ALIGN bits from the tag in force
  assign tag_step = tag_r + tag_t'(1);
  assign new_tag = (tag_step[ALIGN_TAG_BITS-1:0] == set_tag_r[ALIGN_TAG_BITS-1:0]) ?
      tag_step + tag_t'(1) : tag_step;

  // Far end transmits on the lanes this end receives on, and has seen this
  // end's own switching ALIGN rows only after they are out
  assign far_tx_expected = role_is(role_r, ROLE_ACTIVE) & receiving(dir_r);
  assign far_switched = i_own_switch_done &&
      (i_rx_align_tag == set_tag_r[ALIGN_TAG_BITS-1:0]) && (i_rx_map == far_tx_expected);

  // Handshake
  always_comb begin
    role_nxt = role_r;
    dir_nxt = dir_r;
    interval_nxt = interval_r;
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
    request_interval_nxt = request_interval_r;
    tag_nxt = tag_r;
    request_due_nxt = request_due_r;
    confirm_nxt = confirm_r;
    switch_event = 1'b0;
    switch_role = role_r;
    switch_dir = dir_r;
    switch_interval = interval_r;
    switch_tag = set_tag_r;
    switch_automatic = 1'b0;
    switch_resize = 1'b0;
    switch_warm = 1'b0;
    own_dropped = 1'b0;
    set_record = 1'b0;
    record_tag = new_tag[ALIGN_TAG_BITS-1:0];
    record_interval = request_interval_r;

    // Mark the request sent, or due again when unanswered
    if (i_request_loaded) begin
      request_due_nxt = 1'b0;
    end
    if (i_request_repeat) begin
      request_due_nxt = 1'b1;
    end

    // Take the answer to the own request
    // A request committed at once ends with its accept. A refusal of it was
    // decided against an older request of the far end, which answers every
    // copy of that tag alike, so it goes again under a new tag and is
    // committed again at that accept.
    if (i_answer_in && confirm_r && !i_answer_accept) begin
      confirm_nxt = 1'b0;
      tag_nxt = new_tag;
      request_due_nxt = 1'b1;
      own_dropped = 1'b1;
      set_record = 1'b1;
    end else if (i_answer_in) begin
      pending_nxt = 1'b0;
      request_due_nxt = 1'b0;
      confirm_nxt = 1'b0;
      own_dropped = !i_answer_accept;
      if (i_answer_accept && !confirm_r) begin
        switch_event = 1'b1;
        switch_role = request_role_r;
        switch_dir = request_dir_r;
        switch_interval = request_interval_r;
        switch_tag = tag_r;
        switch_automatic = request_automatic_r;
        switch_resize = !request_automatic_r && !request_warm_r;
        switch_warm = request_warm_r;
      end
    end

    // Give up the own request to a winning far request
    if (i_request_lost) begin
      pending_nxt = 1'b0;
      request_due_nxt = 1'b0;
      confirm_nxt = 1'b0;
      own_dropped = 1'b1;
    end

    // Commit at once on a win over the far end's request for the same failure
    // The far end accepts this request when it arrives, because it wins there
    // too and takes an active lane out, so waiting for that accept would only
    // cost a round trip. The request stays pending and repeated until then.
    if (i_request_won && !request_joins && !confirm_r) begin
      confirm_nxt = 1'b1;
      switch_event = 1'b1;
      switch_role = request_role_r;
      switch_dir = request_dir_r;
      switch_interval = request_interval_r;
      switch_tag = tag_r;
      switch_automatic = 1'b1;
    end

    // Take the accepted far request
    if (i_far_switch) begin
      switch_event = 1'b1;
      switch_role = i_rx_roles;
      switch_dir = i_rx_dirs;
      switch_interval = i_rx_interval;
      switch_tag = i_rx_tag;
      set_record = 1'b1;
      record_tag = i_rx_tag[ALIGN_TAG_BITS-1:0];
      record_interval = i_rx_interval;
      switch_automatic = i_rx_automatic;
      switch_resize = !i_rx_automatic && !i_rx_warm;
      switch_warm = i_rx_warm;
    end

    // Start a request of the commit
    if (i_job_request) begin
      pending_nxt = 1'b1;
      request_automatic_nxt = 1'b0;
      request_warm_nxt = i_job_request_warm;
      request_role_nxt = i_job_request_role;
      request_dir_nxt = i_job_request_dir;
      request_interval_nxt = i_job_request_interval;
      tag_nxt = new_tag;
      request_due_nxt = 1'b1;
      set_record = 1'b1;
      record_interval = i_job_request_interval;
    end

    // Start an automatic request
    if (i_auto_request) begin
      pending_nxt = 1'b1;
      request_automatic_nxt = 1'b1;
      request_warm_nxt = 1'b0;
      request_role_nxt = i_auto_role;
      request_dir_nxt = i_auto_dir;
      request_interval_nxt = interval_r;
      tag_nxt = new_tag;
      request_due_nxt = 1'b1;
      set_record = 1'b1;
      record_interval = interval_r;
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
      interval_nxt = switch_interval;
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
        if ((is_powered(
                switch_role[lane]
            ) || !is_powered(
                role_out_r[lane]
            )) && !((role_out_r[lane] == ROLE_ACTIVE) && (dir_out_r[lane] != DIR_BOTH) &&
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

    // Return to the reset table at a reset of the far end's link domain
    // The far end starts again from that table under tag 0 and has forgotten
    // every request, so the own request and any switch waiting for the far
    // end's ALIGN rows are dropped with it. No lane is active in this cycle.
    if (i_far_reset) begin
      switch_event = 1'b0;
      role_nxt = RESET_ROLE;
      dir_nxt = RESET_DIR;
      interval_nxt = ALIGN_INTERVAL_RESET;
      size_nxt = count_t'(LANES);
      set_tag_nxt = '0;
      synced_nxt = 1'b1;
      set_warm_nxt = 1'b0;
      role_out_nxt = RESET_ROLE;
      dir_out_nxt = RESET_DIR;
      rx_keep_nxt = '0;
      pending_nxt = 1'b0;
      request_automatic_nxt = 1'b0;
      request_warm_nxt = 1'b0;
      request_role_nxt = RESET_ROLE;
      request_dir_nxt = RESET_DIR;
      request_interval_nxt = ALIGN_INTERVAL_RESET;
      tag_nxt = '0;
      request_due_nxt = 1'b0;
      confirm_nxt = 1'b0;
    end
  end

  // Follow the ALIGN interval of the far end's rows
  // A set is awaited from this end's request or its accept of a far request
  // until the far end's ALIGN rows name it. Two can be awaited when a failure
  // request replaces a manual request that the far end may have accepted
  // already, and the far end then sends rows of both, oldest first.
  always_comb begin
    rx_interval_nxt = rx_interval_r;
    await_valid_nxt = await_valid_r;
    await_tag_nxt = await_tag_r;
    await_interval_nxt = await_interval_r;

    // Take the interval of a set once the far end's rows name it
    // Only a fresh release counts, because the tag it leaves behind is not
    // cleared when the far end resets.
    if (i_rx_align_seen && await_valid_r[1] && (i_rx_align_tag == await_tag_r[1])) begin
      rx_interval_nxt = await_interval_r[1];
      await_valid_nxt = '0;
    end else if (i_rx_align_seen && await_valid_r[0] && (i_rx_align_tag == await_tag_r[0])) begin
      rx_interval_nxt = await_interval_r[0];
      await_valid_nxt = {1'b0, await_valid_r[1]};
      await_tag_nxt[0] = await_tag_r[1];
      await_interval_nxt[0] = await_interval_r[1];
    end

    // Forget the own request once it is refused or lost
    if (own_dropped) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (await_tag_nxt[slot] == tag_r[ALIGN_TAG_BITS-1:0]) begin
          await_valid_nxt[slot] = 1'b0;
        end
      end
      if (!await_valid_nxt[0]) begin
        await_valid_nxt = {1'b0, await_valid_nxt[1]};
        await_tag_nxt[0] = await_tag_nxt[1];
        await_interval_nxt[0] = await_interval_nxt[1];
      end
    end

    // Await the set just requested or accepted
    if (set_record) begin
      if (await_valid_nxt[0]) begin
        await_valid_nxt[1] = 1'b1;
        await_tag_nxt[1] = record_tag;
        await_interval_nxt[1] = record_interval;
      end else begin
        await_valid_nxt[0] = 1'b1;
        await_tag_nxt[0] = record_tag;
        await_interval_nxt[0] = record_interval;
      end
    end

    // Start again from the reset table with the far end
    if (i_far_reset) begin
      rx_interval_nxt = ALIGN_INTERVAL_RESET;
      await_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_interval_r <= ALIGN_INTERVAL_RESET;
      await_valid_r <= '0;
    end else begin
      rx_interval_r <= rx_interval_nxt;
      await_valid_r <= await_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    await_tag_r      <= await_tag_nxt;
    await_interval_r <= await_interval_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      role_r              <= RESET_ROLE;
      dir_r               <= RESET_DIR;
      interval_r          <= ALIGN_INTERVAL_RESET;
      request_interval_r  <= ALIGN_INTERVAL_RESET;
      role_out_r          <= RESET_ROLE;
      dir_out_r           <= RESET_DIR;
      request_role_r      <= RESET_ROLE;
      request_dir_r       <= RESET_DIR;
      size_r              <= count_t'(LANES);
      set_tag_r           <= '0;
      set_warm_r          <= 1'b0;
      synced_r            <= 1'b1;
      rx_keep_r           <= '0;
      pending_r           <= 1'b0;
      request_automatic_r <= 1'b0;
      request_warm_r      <= 1'b0;
      tag_r               <= '0;
      request_due_r       <= 1'b0;
      confirm_r           <= 1'b0;
    end else begin
      role_r              <= role_nxt;
      dir_r               <= dir_nxt;
      interval_r          <= interval_nxt;
      request_interval_r  <= request_interval_nxt;
      role_out_r          <= role_out_nxt;
      dir_out_r           <= dir_out_nxt;
      request_role_r      <= request_role_nxt;
      request_dir_r       <= request_dir_nxt;
      size_r              <= size_nxt;
      set_tag_r           <= set_tag_nxt;
      set_warm_r          <= set_warm_nxt;
      synced_r            <= synced_nxt;
      rx_keep_r           <= rx_keep_nxt;
      pending_r           <= pending_nxt;
      request_automatic_r <= request_automatic_nxt;
      request_warm_r      <= request_warm_nxt;
      tag_r               <= tag_nxt;
      request_due_r       <= request_due_nxt;
      confirm_r           <= confirm_nxt;
    end
  end

  assign o_role = role_r;
  assign o_dir = dir_r;
  assign o_interval = interval_r;
  assign o_size = size_r;
  assign o_set_align_tag = set_tag_r[ALIGN_TAG_BITS-1:0];
  assign o_synced = synced_r;
  assign o_set_warm = set_warm_r;
  assign o_lane_role = role_out_r;
  assign o_lane_dir = live_dirs(role_out_r, dir_out_r);
  assign o_hot_map = role_is(role_out_r, ROLE_HOT) & i_lane_active;
  assign o_rx_set = ((powered(role_r) & receiving(dir_r)) | rx_keep_r) & receiving(o_lane_dir);
  assign o_pending = pending_r;
  assign o_request_automatic = request_automatic_r;
  assign o_request_warm = request_warm_r;
  assign o_request_role = request_role_r;
  assign o_request_dir = request_dir_r;
  assign o_request_interval = request_interval_r;
  assign o_request_tag = tag_r;
  assign o_request_due = request_due_r;
  assign o_request_hold = pending_r && !request_joins && !confirm_r;
  assign o_switch_event = switch_event;
  assign o_rx_interval = rx_interval_r;
  assign o_rx_new_valid = await_valid_r[0];
  assign o_rx_tag_new = await_tag_r[0];
  assign o_rx_interval_new = await_interval_r[0];
  assign o_switch_automatic = switch_automatic;
  assign o_switch_role = switch_role;
  assign o_switch_live = switch_live;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !synced_nxt |=> (($past(
      one_way_out
  ) & ~one_way_out) == '0))
  else $error("lane direction woke before the far end switched");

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

  a_confirm_automatic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      confirm_r |-> pending_r && request_automatic_r)
  else $error("early commit kept for a request that is not an automatic failure request");

  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_far_switch && (i_job_request || i_auto_request)) && !(i_job_request && i_auto_request));

  a_await_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) await_valid_r[1] |-> await_valid_r[0]);

  a_new_tag_differs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pending_r
  ) |-> tag_r[ALIGN_TAG_BITS-1:0] != set_tag_r[ALIGN_TAG_BITS-1:0]);
`endif

endmodule
