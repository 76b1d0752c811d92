// Lane set control

module ldg_lane_set
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,

    // Configuration
    input logic [LANES-1:0][1:0] i_cfg_role,
    input logic [LANES-1:0][1:0] i_cfg_dir,
    input logic [7:0] i_cfg_interval,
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
    output logic [7:0] o_table_interval,
    input logic [LANES-1:0] i_tx_map,
    output logic [LANES-1:0] o_tx_map_next,
    output logic o_switch_now,
    input logic i_tx_queued,
    output logic o_take_hold,
    output logic [LANES-1:0] o_hot_map,
    output logic [LANES-1:0] o_rx_set,
    output logic [3:0] o_tag,

    // ALIGN intervals of both directions
    output logic [7:0] o_tx_interval,
    output logic [7:0] o_rx_interval,
    output logic o_rx_new_valid,
    output logic [3:0] o_rx_tag_new,
    output logic [7:0] o_rx_interval_new,

    // Link state
    output logic o_link_up,
    output logic o_replay_hold,
    output logic o_auto_switched,
    output logic [5:0] o_frame_limit_rows,

    // LSET words
    output logic o_lset_valid,
    input logic i_lset_ready,
    output logic [LSET_WORDS-1:0][WORD_BITS-1:0] o_lset_words,
    input logic i_lset_valid,
    input logic [LSET_WORDS-1:0][WORD_BITS-1:0] i_lset_words
);

  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int TAG_BITS = 8;
  localparam int ALIGN_TAG_BITS = 4;
  localparam int WARM_BITS = 12;

  // Cycles a warm-up may take, the single-lane reinitialization bound
  localparam logic [WARM_BITS-1:0] WARM_LIMIT = WARM_BITS'(2343);

  // Cycles an automatic request that adds a lane may be held for that lane,
  // the same bound
  localparam logic [WARM_BITS-1:0] JOIN_LIMIT = WARM_LIMIT;

  // Cycles from the first lane up after a link reset until a lane of the
  // active set that is not up counts as failed, the same bound
  localparam logic [WARM_BITS-1:0] START_LIMIT = WARM_LIMIT;

  // ALIGN pairs sent after the warm-up lanes are ready, so that the far end
  // has deskewed them before the final request arrives
  localparam int WARM_PAIRS = 2;

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [7:0] interval_t;

  // Table in force
  field_t role_r;
  field_t dir_r;
  interval_t interval_r;
  count_t size_r;
  logic [ALIGN_TAG_BITS-1:0] set_align_tag;
  logic synced_r;
  logic set_warm_r;

  // Own request
  logic pending_r;
  logic request_automatic_r;
  logic request_warm_r;
  field_t request_role_r;
  field_t request_dir_r;
  interval_t request_interval_r;
  tag_t tag_r;
  logic request_due_r;
  logic request_hold;
  logic request_loaded;
  logic request_repeat;

  // Last request from the far end
  logic answer_due_r;
  logic far_accepted_r;
  logic far_automatic_r;
  logic far_warm_r;
  tag_t far_tag_r;
  logic answer_loaded;

  // Received request or answer
  logic answer_in;
  logic answer_accept;
  logic request_lost;
  logic request_won;
  logic far_switch;
  field_t rx_roles;
  field_t rx_dirs;
  interval_t rx_interval;
  tag_t rx_tag;
  logic rx_automatic;
  logic rx_warm;
  logic join_busy;

  // Failure handling and restore
  map_t up;
  map_t down;
  logic idle;
  logic auto_wanted;
  logic auto_request;
  logic request_replaced;
  field_t auto_role;
  field_t auto_dir;
  logic restore_clear;

  // Commit
  logic job_r;
  map_t warm_map_r;
  field_t saved_role_r;
  field_t saved_dir_r;
  logic restore_due_r;
  logic job_request;
  logic job_request_warm;
  field_t job_request_role;
  field_t job_request_dir;
  interval_t job_request_interval;

  // Switch
  logic switch_event;
  logic switch_automatic;
  field_t switch_role;
  field_t switch_live;
  logic own_switch_done;
  logic switch_busy;

  // Table in force and own request
  ldg_lane_set_table #(
      .LANES(LANES),
      .TAG_BITS(TAG_BITS),
      .ALIGN_TAG_BITS(ALIGN_TAG_BITS)
  ) u_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_far_reset(i_far_reset),
      .i_answer_in(answer_in),
      .i_answer_accept(answer_accept),
      .i_request_lost(request_lost),
      .i_request_won(request_won),
      .i_far_switch(far_switch),
      .i_rx_roles(rx_roles),
      .i_rx_dirs(rx_dirs),
      .i_rx_tag(rx_tag),
      .i_rx_interval(rx_interval),
      .i_rx_automatic(rx_automatic),
      .i_rx_warm(rx_warm),
      .i_request_loaded(request_loaded),
      .i_request_repeat(request_repeat),
      .i_job_request(job_request),
      .i_job_request_warm(job_request_warm),
      .i_job_request_role(job_request_role),
      .i_job_request_dir(job_request_dir),
      .i_job_request_interval(job_request_interval),
      .i_auto_request(auto_request),
      .i_auto_role(auto_role),
      .i_auto_dir(auto_dir),
      .i_lane_active(i_lane_active),
      .i_rx_map(i_rx_map),
      .i_rx_align_seen(i_rx_align_seen),
      .i_rx_align_tag(i_rx_align_tag),
      .i_own_switch_done(own_switch_done),
      .o_role(role_r),
      .o_dir(dir_r),
      .o_interval(interval_r),
      .o_size(size_r),
      .o_set_align_tag(set_align_tag),
      .o_synced(synced_r),
      .o_set_warm(set_warm_r),
      .o_lane_role(o_lane_role),
      .o_lane_dir(o_lane_dir),
      .o_hot_map(o_hot_map),
      .o_rx_set(o_rx_set),
      .o_rx_interval(o_rx_interval),
      .o_rx_new_valid(o_rx_new_valid),
      .o_rx_tag_new(o_rx_tag_new),
      .o_rx_interval_new(o_rx_interval_new),
      .o_pending(pending_r),
      .o_request_automatic(request_automatic_r),
      .o_request_warm(request_warm_r),
      .o_request_role(request_role_r),
      .o_request_dir(request_dir_r),
      .o_request_interval(request_interval_r),
      .o_request_tag(tag_r),
      .o_request_due(request_due_r),
      .o_request_hold(request_hold),
      .o_switch_event(switch_event),
      .o_switch_automatic(switch_automatic),
      .o_switch_role(switch_role),
      .o_switch_live(switch_live)
  );

  // LSET receiver
  ldg_lane_set_lset_rx #(
      .LANES(LANES),
      .TAG_BITS(TAG_BITS),
      .WARM_BITS(WARM_BITS),
      .JOIN_LIMIT(JOIN_LIMIT)
  ) u_lset_rx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_far_reset(i_far_reset),
      .i_lset_valid(i_lset_valid),
      .i_lset_words(i_lset_words),
      .i_cfg_master(i_cfg_master),
      .i_role(role_r),
      .i_dir(dir_r),
      .i_pending(pending_r),
      .i_request_automatic(request_automatic_r),
      .i_request_role(request_role_r),
      .i_request_dir(request_dir_r),
      .i_request_interval(request_interval_r),
      .i_request_tag(tag_r),
      .i_switch_event(switch_event),
      .i_up(up),
      .i_down(down),
      .o_answer_in(answer_in),
      .o_answer_accept(answer_accept),
      .o_request_lost(request_lost),
      .o_request_won(request_won),
      .o_far_switch(far_switch),
      .o_rx_roles(rx_roles),
      .o_rx_dirs(rx_dirs),
      .o_rx_interval(rx_interval),
      .o_rx_tag(rx_tag),
      .o_rx_automatic(rx_automatic),
      .o_rx_warm(rx_warm),
      .o_join_busy(join_busy),
      .i_answer_loaded(answer_loaded),
      .o_answer_due(answer_due_r),
      .o_far_accepted(far_accepted_r),
      .o_far_automatic(far_automatic_r),
      .o_far_warm(far_warm_r),
      .o_far_tag(far_tag_r)
  );

  // LSET sender
  ldg_lane_set_lset_tx #(
      .LANES(LANES),
      .TAG_BITS(TAG_BITS)
  ) u_lset_tx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_far_reset(i_far_reset),
      .i_cfg_master(i_cfg_master),
      .i_role(role_r),
      .i_dir(dir_r),
      .i_interval(interval_r),
      .i_answer_due(answer_due_r),
      .i_far_accepted(far_accepted_r),
      .i_far_automatic(far_automatic_r),
      .i_far_warm(far_warm_r),
      .i_far_tag(far_tag_r),
      .o_answer_loaded(answer_loaded),
      .i_pending(pending_r),
      .i_request_due(request_due_r),
      .i_request_automatic(request_automatic_r),
      .i_request_warm(request_warm_r),
      .i_request_role(request_role_r),
      .i_request_dir(request_dir_r),
      .i_request_interval(request_interval_r),
      .i_request_tag(tag_r),
      .o_request_loaded(request_loaded),
      .o_request_repeat(request_repeat),
      .o_lset_valid(o_lset_valid),
      .i_lset_ready(i_lset_ready),
      .o_lset_words(o_lset_words)
  );

  // Failure and rejoin policy
  ldg_lane_set_policy #(
      .LANES(LANES),
      .START_BITS(WARM_BITS),
      .START_LIMIT(START_LIMIT)
  ) u_policy (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_far_reset(i_far_reset),
      .i_lane_active(i_lane_active),
      .i_deskewed(i_deskewed),
      .i_lset_valid(i_lset_valid),
      .o_up(up),
      .o_down(down),
      .i_role(role_r),
      .i_dir(dir_r),
      .i_size(size_r),
      .i_set_warm(set_warm_r),
      .i_synced(synced_r),
      .i_pending(pending_r),
      .i_request_automatic(request_automatic_r),
      .i_job(job_r),
      .i_warm_map(warm_map_r),
      .i_saved_role(saved_role_r),
      .i_saved_dir(saved_dir_r),
      .i_restore_due(restore_due_r),
      .o_restore_clear(restore_clear),
      .o_idle(idle),
      .o_auto_wanted(auto_wanted),
      .o_auto_request(auto_request),
      .o_auto_role(auto_role),
      .o_auto_dir(auto_dir)
  );

  // Commit and warm-up
  ldg_lane_set_commit #(
      .LANES(LANES),
      .WARM_BITS(WARM_BITS),
      .WARM_LIMIT(WARM_LIMIT),
      .WARM_PAIRS(WARM_PAIRS)
  ) u_commit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_far_reset(i_far_reset),
      .i_cfg_role(i_cfg_role),
      .i_cfg_dir(i_cfg_dir),
      .i_cfg_interval(i_cfg_interval),
      .i_commit(i_commit),
      .o_commit_done(o_commit_done),
      .o_commit_refused(o_commit_refused),
      .i_role(role_r),
      .i_dir(dir_r),
      .i_interval(interval_r),
      .i_synced(synced_r),
      .i_up(up),
      .i_align_sent(i_align_sent),
      .i_idle(idle),
      .i_auto_wanted(auto_wanted),
      .i_lset_valid(i_lset_valid),
      .i_join_busy(join_busy),
      .i_pending(pending_r),
      .i_request_automatic(request_automatic_r),
      .i_request_warm(request_warm_r),
      .i_answer_in(answer_in),
      .i_answer_accept(answer_accept),
      .i_request_lost(request_lost),
      .i_request_replaced(request_replaced),
      .i_switch_event(switch_event),
      .o_job_request(job_request),
      .o_job_request_warm(job_request_warm),
      .o_job_request_role(job_request_role),
      .o_job_request_dir(job_request_dir),
      .o_job_request_interval(job_request_interval),
      .i_restore_clear(restore_clear),
      .o_job(job_r),
      .o_warm_map(warm_map_r),
      .o_saved_role(saved_role_r),
      .o_saved_dir(saved_dir_r),
      .o_restore_due(restore_due_r)
  );

  // Switch follower and frame limit
  ldg_lane_set_switch #(
      .LANES(LANES),
      .ALIGN_TAG_BITS(ALIGN_TAG_BITS)
  ) u_switch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_far_reset(i_far_reset),
      .i_switch_event(switch_event),
      .i_switch_automatic(switch_automatic),
      .i_switch_role(switch_role),
      .i_switch_live(switch_live),
      .i_role(role_r),
      .i_dir(dir_r),
      .i_set_align_tag(set_align_tag),
      .i_interval(interval_r),
      .o_own_switch_done(own_switch_done),
      .o_switch_busy(switch_busy),
      .i_lane_active(i_lane_active),
      .i_deskewed(i_deskewed),
      .i_tx_map(i_tx_map),
      .i_tx_queued(i_tx_queued),
      .i_align_sent(i_align_sent),
      .o_tx_map_next(o_tx_map_next),
      .o_switch_now(o_switch_now),
      .o_take_hold(o_take_hold),
      .o_tag(o_tag),
      .o_tx_interval(o_tx_interval),
      .o_link_up(o_link_up),
      .o_auto_switched(o_auto_switched),
      .o_frame_limit_rows(o_frame_limit_rows)
  );

  // A failure request takes the place of a pending manual request
  assign request_replaced = auto_request && pending_r && !request_automatic_r;

  assign o_table_role = role_r;
  assign o_table_dir = dir_r;
  assign o_table_interval = interval_r;
  assign o_replay_hold = request_hold || switch_busy;

`ifndef SYNTHESIS
  // Assertions
  function automatic map_t powered(field_t roles);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = (roles[lane] == ROLE_ACTIVE) || (roles[lane] == ROLE_HOT);
    end
    return map;
  endfunction

  a_transmit_powered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tx_map_next & ~powered(
      o_lane_role
  )) == '0);

  a_hold_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_hold |-> o_replay_hold);

  a_job_request_manual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && !request_automatic_r |-> job_r);

  a_far_reset_forgets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_far_reset |=> !pending_r && !answer_due_r && !job_r && synced_r && (set_align_tag == '0) &&
      (interval_r == ALIGN_INTERVAL_RESET) && (o_rx_interval == ALIGN_INTERVAL_RESET) &&
      !o_rx_new_valid &&
      (role_r == {LANES{2'(ROLE_ACTIVE)}}) && (dir_r == {LANES{2'(DIR_BOTH)}}));
`endif

endmodule
