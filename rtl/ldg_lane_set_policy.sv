// Lane set failure and rejoin policy

module ldg_lane_set_policy
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int START_BITS = 12,
    parameter logic [START_BITS-1:0] START_LIMIT = START_BITS'(2343)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,

    // Lane state
    input logic [LANES-1:0] i_lane_active,
    input logic [LANES-1:0] i_deskewed,
    input logic i_lset_valid,
    output logic [LANES-1:0] o_up,
    output logic [LANES-1:0] o_down,

    // Table in force and own request
    input logic [LANES-1:0][1:0] i_role,
    input logic [LANES-1:0][1:0] i_dir,
    input logic [$clog2(LANES+1)-1:0] i_size,
    input logic i_set_warm,
    input logic i_synced,
    input logic i_pending,
    input logic i_request_automatic,

    // Commit in progress and its restore
    input logic i_job,
    input logic [LANES-1:0] i_warm_map,
    input logic [LANES-1:0][1:0] i_saved_role,
    input logic [LANES-1:0][1:0] i_saved_dir,
    input logic i_restore_due,
    output logic o_restore_clear,

    // Automatic request
    output logic o_idle,
    output logic o_auto_wanted,
    output logic o_auto_request,
    output logic [LANES-1:0][1:0] o_auto_role,
    output logic [LANES-1:0][1:0] o_auto_dir
);

  localparam int COUNT_BITS = $clog2(LANES + 1);

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Table helpers
  function automatic map_t role_is(field_t roles, lane_role_e role);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = roles[lane] == role;
    end
    return map;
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

  // A table leaves each end at least one active lane to send on
  function automatic logic usable(field_t roles, field_t dirs);
    return ((role_is(roles, ROLE_ACTIVE) & sending(dirs)) != '0) &&
        ((role_is(roles, ROLE_ACTIVE) & receiving(dirs)) != '0);
  endfunction

  map_t was_up_r;
  logic [START_BITS-1:0] start_count_r;
  logic start_over;
  map_t counted;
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
  logic fail_wanted;
  logic restore_wanted;
  logic rejoin_wanted;
  logic auto_wanted;
  logic idle;
  logic manual_pending;

  assign up = i_lane_active & i_deskewed;

  // Remember lanes that have come up since a link reset of either end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      was_up_r <= '0;
    end else begin
      was_up_r <= was_up_r | i_lane_active;
    end
  end

  // Time the start from the first lane that comes up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      start_count_r <= '0;
    end else if (((was_up_r | i_lane_active) != '0) && !start_over) begin
      start_count_r <= start_count_r + 1'b1;
    end
  end

  assign start_over = start_count_r == START_LIMIT;

  // Pick a failed active lane and a spare that can take over
  // A lane that has not come up since reset is a failure only once the start
  // bound has passed, so the lanes of a starting link are not dropped one by
  // one and a lane that never comes up does not hold the link down.
  assign counted = was_up_r | {LANES{start_over}};
  assign down = role_is(i_role, ROLE_ACTIVE) & ~i_lane_active & counted;
  assign spares = role_is(i_role, ROLE_HOT) & up;
  assign failed_pick = lowest(down);
  assign spare_pick = lowest(spares);
  assign active_count = count_of(role_is(i_role, ROLE_ACTIVE));

  always_comb begin
    failed_dir = DIR_BOTH;
    for (int lane = 0; lane < LANES; lane++) begin
      if (failed_pick[lane]) begin
        failed_dir = i_dir[lane];
      end
    end
  end

  // Build the failure table
  // A failed lane becomes a hot spare, so it rejoins once it is up again. A drop
  // that would leave an end with no lane to send on is not requested, because the
  // answer could not come back. The lane layer restarts the failed lane instead.
  always_comb begin
    fail_role = i_role;
    fail_dir  = i_dir;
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
    restore_role = i_role;
    restore_dir  = i_dir;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_warm_map[lane]) begin
        restore_role[lane] = i_saved_role[lane];
        restore_dir[lane]  = i_saved_dir[lane];
      end
    end
  end

  // Choose the automatic request, failures first
  // A lane is not rejoined while a commit warms up lanes, so that a warming
  // lane is not taken into the set before the final table. The far end knows
  // this only from the warm-up table in force, which leaves its active set
  // below the committed size.
  assign idle = !i_pending && i_synced;
  assign manual_pending = i_pending && !i_request_automatic && i_synced;
  assign fail_wanted = (down != '0) && usable(fail_role, fail_dir);
  assign restore_wanted = i_restore_due && usable(
      restore_role, restore_dir
  ) && ((restore_role != i_role) || (restore_dir != i_dir));
  assign rejoin_wanted = !i_job && !i_set_warm && (down == '0) && (active_count < i_size) &&
      (spares != '0) && usable(
      fail_role, fail_dir
  );
  // Replace a pending manual request by a failure request
  // The commit waiting for that answer would otherwise hold the takeover for a
  // whole LSET round trip. The commit is then refused.
  assign auto_wanted = (idle && (fail_wanted || restore_wanted || rejoin_wanted)) ||
      (manual_pending && fail_wanted);

  // Drop a restore once it is requested or no longer needed
  assign o_restore_clear = (auto_wanted && !i_lset_valid && !fail_wanted && restore_wanted) ||
      (i_restore_due && !restore_wanted && !fail_wanted && idle);

  assign o_up = up;
  assign o_down = down;
  assign o_idle = idle;
  assign o_auto_wanted = auto_wanted;
  assign o_auto_request = auto_wanted && !i_lset_valid;
  assign o_auto_role = (fail_wanted || !restore_wanted) ? fail_role : restore_role;
  assign o_auto_dir = (fail_wanted || !restore_wanted) ? fail_dir : restore_dir;

`ifndef SYNTHESIS
  // Assertions
  a_start_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_count_r <= START_LIMIT);

  a_start_waits_for_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (was_up_r == '0) |-> (start_count_r == '0));

  a_down_only_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (down & ~was_up_r) != '0 |-> start_over);
`endif

endmodule
