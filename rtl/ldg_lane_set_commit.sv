// Lane set commit and warm-up sequencer

module ldg_lane_set_commit
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int WARM_BITS = 12,
    parameter logic [WARM_BITS-1:0] WARM_LIMIT = WARM_BITS'(2343),
    parameter int WARM_PAIRS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,

    // Configuration
    input logic [LANES-1:0][1:0] i_cfg_role,
    input logic [LANES-1:0][1:0] i_cfg_dir,
    input logic [7:0] i_cfg_interval,
    input logic i_commit,
    output logic o_commit_done,
    output logic o_commit_refused,

    // Table in force and lane state
    input logic [LANES-1:0][1:0] i_role,
    input logic [LANES-1:0][1:0] i_dir,
    input logic [7:0] i_interval,
    input logic i_synced,
    input logic [LANES-1:0] i_up,
    input logic i_align_sent,

    // Handshake
    input logic i_idle,
    input logic i_auto_wanted,
    input logic i_lset_valid,
    input logic i_join_busy,
    input logic i_pending,
    input logic i_request_automatic,
    input logic i_request_warm,
    input logic i_answer_in,
    input logic i_answer_accept,
    input logic i_request_lost,
    input logic i_request_replaced,
    input logic i_switch_event,

    // Request of the commit
    output logic o_job_request,
    output logic o_job_request_warm,
    output logic [LANES-1:0][1:0] o_job_request_role,
    output logic [LANES-1:0][1:0] o_job_request_dir,
    output logic [7:0] o_job_request_interval,

    // Commit in progress and its restore
    input logic i_restore_clear,
    output logic o_job,
    output logic [LANES-1:0] o_warm_map,
    output logic [LANES-1:0][1:0] o_saved_role,
    output logic [LANES-1:0][1:0] o_saved_dir,
    output logic o_restore_due
);

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [7:0] interval_t;

  // Steps of a commit
  typedef enum logic [1:0] {
    JOB_REQUEST,
    JOB_WARMING,
    JOB_FINAL_DUE,
    JOB_FINAL
  } job_step_e;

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

  // Direction a lane runs in, both for any lane that is not active
  function automatic field_t live_dirs(field_t roles, field_t dirs);
    field_t live;
    for (int lane = 0; lane < LANES; lane++) begin
      live[lane] = (roles[lane] == ROLE_ACTIVE) ? dirs[lane] : DIR_BOTH;
    end
    return live;
  endfunction

  // Lanes this end must receive on are up and deskewed
  function automatic logic lanes_ready(field_t roles, field_t dirs, map_t ready);
    return (role_is(roles, ROLE_ACTIVE) & receiving(dirs) & ~ready) == '0;
  endfunction

  // A table leaves each end at least one active lane to send on
  function automatic logic usable(field_t roles, field_t dirs);
    return ((role_is(roles, ROLE_ACTIVE) & sending(dirs)) != '0) &&
        ((role_is(roles, ROLE_ACTIVE) & receiving(dirs)) != '0);
  endfunction

  // Commit waiting for the handshake
  logic held_r;
  field_t held_role_r;
  field_t held_dir_r;
  interval_t held_interval_r;

  // Commit being carried out
  logic job_r;
  job_step_e job_step_r;
  logic job_report_r;
  field_t job_role_r;
  field_t job_dir_r;
  interval_t job_interval_r;
  map_t warm_map_r;
  field_t saved_role_r;
  field_t saved_dir_r;
  logic [WARM_BITS-1:0] warm_timer_r;
  logic [1:0] warm_pairs_r;
  logic restore_due_r;
  logic commit_done_r;
  logic commit_refused_r;

  // Next state
  logic held_nxt;
  field_t held_role_nxt;
  field_t held_dir_nxt;
  interval_t held_interval_nxt;
  logic job_nxt;
  job_step_e job_step_nxt;
  logic job_report_nxt;
  field_t job_role_nxt;
  field_t job_dir_nxt;
  interval_t job_interval_nxt;
  map_t warm_map_nxt;
  field_t saved_role_nxt;
  field_t saved_dir_nxt;
  logic [WARM_BITS-1:0] warm_timer_nxt;
  logic [1:0] warm_pairs_nxt;
  logic restore_due_nxt;
  logic commit_done_nxt;
  logic commit_refused_nxt;
  logic job_done;
  logic job_refused;
  logic fast_done;
  logic answer_report;

  // Commit steps
  map_t warm_need;
  field_t warm_role;
  field_t warm_dir;
  field_t held_live;
  logic warm_ready;
  logic job_start;
  logic held_same;
  logic held_ready;
  logic final_ready;
  logic cfg_same;
  logic job_request;
  logic job_request_warm;
  field_t job_request_role;
  field_t job_request_dir;
  interval_t job_request_interval;

  // Lanes a commit must warm up first
  // Cold and off lanes that the table powers, and active one-way lanes whose
  // quiet direction the table needs again.
  assign held_live = live_dirs(held_role_r, held_dir_r);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      warm_need[lane] = (!is_powered(i_role[lane]) && is_powered(held_role_r[lane])) ||
          ((i_role[lane] == ROLE_ACTIVE) && (i_dir[lane] != DIR_BOTH) &&
           is_powered(held_role_r[lane]) && (held_live[lane] != i_dir[lane]));
    end
    warm_role = i_role;
    warm_dir  = i_dir;
    for (int lane = 0; lane < LANES; lane++) begin
      if (warm_need[lane]) begin
        warm_role[lane] = ROLE_HOT;
        warm_dir[lane]  = DIR_BOTH;
      end
    end
  end

  assign held_same = (held_role_r == i_role) && (held_live == i_dir) &&
      (held_interval_r == i_interval);
  assign held_ready = lanes_ready(
      held_role_r, held_dir_r, i_up | warm_need
  ) && usable(
      held_role_r, held_dir_r
  );
  assign final_ready = lanes_ready(job_role_r, job_dir_r, i_up) && usable(job_role_r, job_dir_r);
  assign warm_ready = (warm_map_r & ~i_up) == '0;
  assign job_start = held_r && !job_r && i_idle && !i_auto_wanted && !i_lset_valid &&
      !i_join_busy && !i_far_reset;

  assign cfg_same = (i_cfg_role == i_role) && (live_dirs(
      i_cfg_role, i_cfg_dir
  ) == i_dir) && (i_cfg_interval == i_interval);

  always_comb begin
    held_nxt = held_r;
    held_role_nxt = held_role_r;
    held_dir_nxt = held_dir_r;
    held_interval_nxt = held_interval_r;
    job_nxt = job_r;
    job_step_nxt = job_step_r;
    job_report_nxt = job_report_r;
    job_role_nxt = job_role_r;
    job_dir_nxt = job_dir_r;
    job_interval_nxt = job_interval_r;
    warm_map_nxt = warm_map_r;
    saved_role_nxt = saved_role_r;
    saved_dir_nxt = saved_dir_r;
    warm_timer_nxt = warm_timer_r;
    warm_pairs_nxt = warm_pairs_r;
    restore_due_nxt = restore_due_r;
    job_done = 1'b0;
    job_refused = 1'b0;
    job_request = 1'b0;
    job_request_warm = 1'b0;
    job_request_role = held_role_r;
    job_request_dir = held_live;
    job_request_interval = held_interval_r;

    // Step the commit on the fate of its own request
    // A lost collision, or a failure request that took its place, counts as a
    // refusal like an answer does.
    if (job_r && (i_answer_in || i_request_lost || i_request_replaced) && !i_request_automatic) begin
      if (job_step_r == JOB_REQUEST) begin
        if (i_answer_accept && i_request_warm) begin
          job_step_nxt   = JOB_WARMING;
          warm_timer_nxt = '0;
          warm_pairs_nxt = '0;
        end else begin
          job_nxt = 1'b0;
          job_done = i_answer_accept;
          job_refused = !job_done;
        end
      end else begin
        job_nxt = 1'b0;
        job_done = i_answer_accept;
        job_refused = !job_done;
        restore_due_nxt = !job_done;
      end
    end

    // Wait for the warm-up lanes, then two ALIGN pairs
    if (job_r && (job_step_r == JOB_WARMING)) begin
      if (warm_timer_r != WARM_LIMIT) begin
        warm_timer_nxt = warm_timer_r + 1'b1;
      end
      if (warm_ready && i_synced) begin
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
    if (job_r && (job_step_r == JOB_FINAL_DUE) && i_idle && !i_auto_wanted && !i_lset_valid) begin
      if (final_ready) begin
        job_step_nxt = JOB_FINAL;
        job_request = 1'b1;
        job_request_warm = 1'b0;
        job_request_role = job_role_r;
        job_request_dir = job_dir_r;
        job_request_interval = job_interval_r;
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
      job_interval_nxt = held_interval_r;
      warm_map_nxt = warm_need;
      saved_role_nxt = i_role;
      saved_dir_nxt = i_dir;
      if (held_same) begin
        job_done = 1'b1;
      end else if (!held_ready || ((warm_need != '0) && !usable(warm_role, warm_dir))) begin
        job_refused = 1'b1;
      end else begin
        job_nxt = 1'b1;
        job_step_nxt = JOB_REQUEST;
        job_request = 1'b1;
        job_request_warm = warm_need != '0;
        job_request_role = (warm_need != '0) ? warm_role : held_role_r;
        job_request_dir = (warm_need != '0) ? warm_dir : held_live;
        job_request_interval = (warm_need != '0) ? i_interval : held_interval_r;
      end
    end

    // Refuse the commit in progress at a reset of the far end's link domain
    // The far end has forgotten its request, so no answer can come. A commit
    // waiting behind it stays and is carried out against the reset table.
    if (i_far_reset) begin
      job_nxt = 1'b0;
      job_done = 1'b0;
      job_refused = job_r;
      job_request = 1'b0;
      restore_due_nxt = 1'b0;
    end

    // Take a commit
    // An unchanged table is done at once when nothing is in progress. Any other
    // commit waits, and replaces an older one that has not started.
    fast_done = 1'b0;
    if (i_commit) begin
      job_report_nxt = 1'b0;
      if (!job_r && !held_r && !i_pending && cfg_same && !i_switch_event && !i_far_reset) begin
        fast_done = 1'b1;
      end else begin
        held_nxt = 1'b1;
        held_role_nxt = i_cfg_role;
        held_dir_nxt = i_cfg_dir;
        held_interval_nxt = i_cfg_interval;
      end
    end else if (job_start) begin
      job_report_nxt = 1'b1;
    end

    // Answer only the newest commit
    // A commit that arrives now makes every earlier answer stale.
    answer_report = job_r ? job_report_r : 1'b1;
    commit_done_nxt = fast_done || (job_done && answer_report && !i_commit);
    commit_refused_nxt = job_refused && answer_report && !i_commit;

    // Drop a restore that the policy has taken or no longer needs
    if (i_restore_clear) begin
      restore_due_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        held_role_r[lane]  <= ROLE_ACTIVE;
        held_dir_r[lane]   <= DIR_BOTH;
        job_role_r[lane]   <= ROLE_ACTIVE;
        job_dir_r[lane]    <= DIR_BOTH;
        saved_role_r[lane] <= ROLE_ACTIVE;
        saved_dir_r[lane]  <= DIR_BOTH;
      end
      held_interval_r  <= ALIGN_INTERVAL_RESET;
      job_interval_r   <= ALIGN_INTERVAL_RESET;
      held_r           <= 1'b0;
      job_r            <= 1'b0;
      job_step_r       <= JOB_REQUEST;
      job_report_r     <= 1'b0;
      warm_map_r       <= '0;
      warm_timer_r     <= '0;
      warm_pairs_r     <= '0;
      restore_due_r    <= 1'b0;
      commit_done_r    <= 1'b0;
      commit_refused_r <= 1'b0;
    end else begin
      held_role_r      <= held_role_nxt;
      held_dir_r       <= held_dir_nxt;
      job_role_r       <= job_role_nxt;
      job_dir_r        <= job_dir_nxt;
      saved_role_r     <= saved_role_nxt;
      saved_dir_r      <= saved_dir_nxt;
      held_interval_r  <= held_interval_nxt;
      job_interval_r   <= job_interval_nxt;
      held_r           <= held_nxt;
      job_r            <= job_nxt;
      job_step_r       <= job_step_nxt;
      job_report_r     <= job_report_nxt;
      warm_map_r       <= warm_map_nxt;
      warm_timer_r     <= warm_timer_nxt;
      warm_pairs_r     <= warm_pairs_nxt;
      restore_due_r    <= restore_due_nxt;
      commit_done_r    <= commit_done_nxt;
      commit_refused_r <= commit_refused_nxt;
    end
  end

  assign o_commit_done          = commit_done_r && !i_commit;
  assign o_commit_refused       = commit_refused_r && !i_commit;
  assign o_job_request          = job_request;
  assign o_job_request_warm     = job_request_warm;
  assign o_job_request_role     = job_request_role;
  assign o_job_request_dir      = job_request_dir;
  assign o_job_request_interval = job_request_interval;
  assign o_job                  = job_r;
  assign o_warm_map             = warm_map_r;
  assign o_saved_role           = saved_role_r;
  assign o_saved_dir            = saved_dir_r;
  assign o_restore_due          = restore_due_r;

`ifndef SYNTHESIS
  // Assertions
  a_commit_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit_done && o_commit_refused));

  a_warm_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_timer_r <= WARM_LIMIT);

  a_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r && !job_start |=> held_r);
`endif

endmodule
