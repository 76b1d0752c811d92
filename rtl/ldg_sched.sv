// Frame scheduler

module ldg_sched
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,

    // The scheduler reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input link_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Channel state
    input logic [VCS-1:0] i_vc_ready,
    input logic [VCS-1:0] i_credit_ok,
    input logic i_bc_ready,

    // Next frame
    output logic o_pick_valid,
    output logic o_pick_bcast,
    output vc_t  o_pick_vc,
    input  logic i_pick_take,

    // Frames sent
    input logic i_sent_valid,
    input logic i_sent_bcast,
    input vc_t i_sent_vc,
    input logic [6:0] i_sent_words,

    // Babbling protection
    output logic [VCS-1:0] o_isolated,
    output logic o_bc_isolated,
    output logic [VCS-1:0] o_babble_event,
    output logic o_bc_babble_event
);

  // Channel VCS is the broadcast channel
  localparam int CHANNELS = VCS + 1;
  localparam int BCAST = VCS;
  localparam int FRAME_WORDS = frame_words(LANES);

  // Buckets in 1/256 words, floored below the deepest isolation level
  localparam int BUCKET_BITS = 25;
  localparam int SUM_BITS = BUCKET_BITS + 2;
  localparam int BUCKET_CAP = 512 * FRAME_WORDS;
  localparam int BUCKET_FLOOR = -(2 ** (BUCKET_BITS - 1));
  localparam int KEY_BITS = 4;
  localparam int VC_INDEX_BITS = (VCS > 1) ? $clog2(VCS) : 1;
  localparam int SLOT_INDEX_BITS = $clog2(SLOTS_PER_SCHEDULE);

  // Frames of one channel between start and end, with margin
  localparam int OPEN_BITS = 3;
  localparam int OPEN_MAX = 2 ** OPEN_BITS - 1;

  typedef logic signed [BUCKET_BITS-1:0] bucket_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic [KEY_BITS-1:0] key_t;
  typedef logic [OPEN_BITS-1:0] open_t;

  // Words charged when a frame of the channel starts
  function automatic int charge_words(int channel);
    return (channel == BCAST) ? BCAST_FRAME_WORDS : FRAME_WORDS;
  endfunction

  bucket_t                       bucket_r        [CHANNELS];
  bucket_t                       bucket_nxt      [CHANNELS];
  open_t                         open_r          [CHANNELS];
  open_t                         open_nxt        [CHANNELS];
  open_t                         open_stay       [CHANNELS];
  logic    [       CHANNELS-1:0] late_r;
  logic    [       CHANNELS-1:0] late_nxt;
  logic    [       CHANNELS-1:0] isolated_r;
  logic    [       CHANNELS-1:0] isolated_nxt;
  logic    [       CHANNELS-1:0] babble_now;
  logic    [       CHANNELS-1:0] babble_event_r;
  logic    [       CHANNELS-1:0] clear_isolation;
  logic    [       CHANNELS-1:0] started;
  logic    [       CHANNELS-1:0] ended;
  logic    [       CHANNELS-1:0] positive_r;
  logic    [       CHANNELS-1:0] cover_stay_r;
  logic    [       CHANNELS-1:0] cover_start_r;
  logic    [       CHANNELS-1:0] babble_ahead;
  logic    [       CHANNELS-1:0] free;
  logic    [       CHANNELS-1:0] allow_stay;
  logic    [       CHANNELS-1:0] allow_start;
  logic    [       CHANNELS-1:0] picked;
  logic    [                7:0] reservation     [CHANNELS];
  logic    [               15:0] threshold       [CHANNELS];
  logic    [       CHANNELS-1:0] drain;

  // Shares in force, to see a commit change them
  logic    [                7:0] reservation_r   [     VCS];
  logic    [                2:0] priority_r      [     VCS];
  logic                          shares_changed;

  logic    [               11:0] period_count_r;
  logic    [SLOT_INDEX_BITS-1:0] slot_index_r;
  logic                          slot_advance;

  logic    [            VCS-1:0] slot_open;
  key_t                          vc_key          [     VCS];
  logic    [       CHANNELS-1:0] eligible_view   [       2];
  logic    [       CHANNELS-1:0] grant_view      [       2];
  vc_t                           choice_view     [       2];
  vc_t                           pointer_view    [       2];
  logic    [       CHANNELS-1:0] eligible;
  logic    [       CHANNELS-1:0] grant;
  vc_t                           choice;
  vc_t                           last_served_r;
  vc_t                           last_served;

  logic                          pick_valid_nxt;
  logic                          pick_bcast_nxt;
  vc_t                           pick_vc_nxt;
  logic                          pick_valid_r;
  logic                          pick_bcast_r;
  vc_t                           pick_vc_r;

  // Gather per-channel settings and events
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      reservation[v] = i_cfg.vc[v].reservation;
      threshold[v] = i_cfg.vc[v].babble_threshold;
      clear_isolation[v] = i_cfg.clear_isolation[v];
      started[v] = i_pick_take && !pick_bcast_r && (pick_vc_r == vc_t'(v));
      ended[v] = i_sent_valid && !i_sent_bcast && (i_sent_vc == vc_t'(v));
      drain[v] = shares_changed;
    end
    reservation[BCAST] = i_cfg.bcast_reservation;
    drain[BCAST] = 1'b0;
    threshold[BCAST] = i_cfg.bcast_threshold;
    clear_isolation[BCAST] = i_cfg.clear_bcast_isolation;
    started[BCAST] = i_pick_take && pick_bcast_r;
    ended[BCAST] = i_sent_valid && i_sent_bcast;
  end

  // Compare the shares with those of the cycle before
  always_comb begin
    shares_changed = 1'b0;
    for (int v = 0; v < VCS; v++) begin
      if (i_cfg.vc[v].reservation != reservation_r[v] ||
          i_cfg.vc[v].priority_level != priority_r[v]) begin
        shares_changed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        reservation_r[v] <= '0;
        priority_r[v]    <= '0;
      end
    end else begin
      for (int v = 0; v < VCS; v++) begin
        reservation_r[v] <= i_cfg.vc[v].reservation;
        priority_r[v]    <= i_cfg.vc[v].priority_level;
      end
    end
  end

  // Buckets, open frames and isolation
  for (genvar c = 0; c < CHANNELS; c++) begin : g_bucket
    localparam sum_t CHARGE = sum_t'(256 * charge_words(c));
    localparam sum_t CAP = sum_t'(512 * charge_words(c));

    sum_t gain;
    sum_t spent;
    sum_t late_charge;
    sum_t dropped;
    sum_t sum;
    sum_t fall;
    sum_t level;
    sum_t ceiling;
    sum_t floor;
    sum_t held_stay;
    sum_t balance_stay;
    logic [2:0] cover_level;

    assign gain = sum_t'(reservation[c]) * sum_t'(LANES);
    assign spent = ended[c] ? sum_t'({i_sent_words, 8'h00}) : '0;

    // Charge frames lost to a link reset in full, so that the reset leaves
    // the balance as it was and gives an isolated channel nothing. A frame
    // started in the reset cycle is charged in the cycle after, which keeps
    // the take out of the bucket arithmetic.
    assign late_charge = late_r[c] ? CHARGE : '0;
    assign dropped = i_link_reset ? sum_t'(open_stay[c]) * CHARGE : '0;
    assign fall = sum_t'(bucket_r[c]) + gain - spent - late_charge;
    assign sum = fall - dropped;
    assign level = -sum_t'({threshold[c], 8'h00});

    // Tokens saved under the old shares are dropped, because they would let
    // a VC that gained priority hold off the others for several frames.
    assign ceiling = drain[c] ? sum_t'(0) : CAP;

    // With detection off the debt is kept as short as the cap, so that a VC
    // that used spare bandwidth is not held back for long once others need it.
    assign floor = (threshold[c] == '0) ? -CAP : sum_t'(BUCKET_FLOOR);

    // Clamp to the cap and the floor
    always_comb begin
      if (sum > ceiling) begin
        bucket_nxt[c] = bucket_t'(ceiling);
      end else if (sum < floor) begin
        bucket_nxt[c] = bucket_t'(floor);
      end else begin
        bucket_nxt[c] = bucket_t'(sum);
      end
    end

    // Count frames started and not yet ended
    assign open_stay[c] = open_r[c] - open_t'(ended[c]);
    assign open_nxt[c] = i_link_reset ? '0 : open_stay[c] + open_t'(started[c]);
    assign late_nxt[c] = i_link_reset && started[c];

    // A new isolation wins over a clear in the same cycle, and a clear of a
    // channel still below its level isolates it again at once
    assign babble_now[c] = (threshold[c] != '0) && (!isolated_r[c] || clear_isolation[c]) &&
        (sum_t'(bucket_nxt[c]) < level);
    assign isolated_nxt[c] = babble_now[c] || (isolated_r[c] && !clear_isolation[c]);

    // Balance for the pick of the next cycle, before this cycle's take
    assign held_stay = i_link_reset ? sum_t'(0) : sum_t'(open_stay[c]) * CHARGE;
    assign balance_stay = sum_t'(bucket_nxt[c]) - held_stay;
    assign cover_level[0] = balance_stay >= CHARGE;
    assign cover_level[1] = balance_stay >= 2 * CHARGE;
    assign cover_level[2] = balance_stay >= 3 * CHARGE;

    // Isolation after this cycle, for the pick formed now
    // The bucket clamps never cross a non-zero level, so the unclamped sum
    // decides. No pick is formed in a link-reset cycle, so its charge is left out.
    assign babble_ahead[c] = (threshold[c] != '0) && (!isolated_r[c] || clear_isolation[c]) &&
        (fall < level);
    assign free[c] = !babble_ahead[c] && !(isolated_r[c] && !clear_isolation[c]);

    // A drain empties the bucket, so the balance cannot cover a frame
    assign allow_stay[c] = free[c] || (cover_stay_r[c] && !drain[c]);
    assign allow_start[c] = free[c] || (cover_start_r[c] && !drain[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bucket_r[c]       <= '0;
        open_r[c]         <= '0;
        late_r[c]         <= 1'b0;
        isolated_r[c]     <= 1'b0;
        babble_event_r[c] <= 1'b0;
        positive_r[c]     <= 1'b0;
        cover_stay_r[c]   <= 1'b0;
        cover_start_r[c]  <= 1'b0;
      end else begin
        bucket_r[c]       <= bucket_nxt[c];
        open_r[c]         <= open_nxt[c];
        late_r[c]         <= late_nxt[c];
        isolated_r[c]     <= isolated_nxt[c];
        babble_event_r[c] <= babble_now[c];
        positive_r[c]     <= bucket_nxt[c] > bucket_t'(0);
        cover_stay_r[c]   <= started[c] ? cover_level[1] : cover_level[0];
        cover_start_r[c]  <= started[c] ? cover_level[2] : cover_level[1];
      end
    end
  end

  // Time slots
  assign slot_advance = (period_count_r + 12'd1 >= i_cfg.slot_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_count_r <= '0;
      slot_index_r   <= '0;
    end else if (slot_advance) begin
      period_count_r <= '0;
      slot_index_r   <= slot_index_r + 1'b1;
    end else begin
      period_count_r <= period_count_r + 12'd1;
    end
  end

  // Keys and the channel under the current pick
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      slot_open[v] = i_cfg.vc[v].slot_mask[slot_index_r];
      vc_key[v] = {positive_r[v], i_cfg.vc[v].priority_level};
      picked[v] = pick_valid_r && !pick_bcast_r && (pick_vc_r == vc_t'(v));
    end
    picked[BCAST] = pick_valid_r && pick_bcast_r;
  end

  // Pick for both outcomes of this cycle's take, so that the take only selects
  // View 1 charges the current pick and moves the round-robin past it.
  // Readiness and credit of a VC taken this cycle do not yet show the frame
  // just started. The transmitter checks both again when it takes the pick.
  assign pointer_view[0] = last_served_r;
  assign pointer_view[1] = pick_bcast_r ? last_served_r : pick_vc_r;

  for (genvar view = 0; view < 2; view++) begin : g_view
    logic [CHANNELS-1:0] allow;
    logic [VCS-1:0] ahead[VCS];

    assign allow = (view == 1) ? ((allow_start & picked) | (allow_stay & ~picked)) : allow_stay;

    always_comb begin
      for (int v = 0; v < VCS; v++) begin
        eligible_view[view][v] = i_vc_ready[v] && i_credit_ok[v] && slot_open[v] && allow[v];
      end
      eligible_view[view][BCAST] = i_bc_ready && allow[BCAST];
    end

    // Order the VCs by key, then round-robin from the VC after the pointer
    // The order depends only on registers and settings, so readiness and
    // credit meet it in one AND-OR level.
    always_comb begin
      logic u_after;
      logic v_after;
      logic u_first;
      for (int v = 0; v < VCS; v++) begin
        for (int u = 0; u < VCS; u++) begin
          u_after = u > int'(pointer_view[view]);
          v_after = v > int'(pointer_view[view]);
          u_first = (u_after != v_after) ? u_after : (u < v);
          ahead[v][u] = (u != v) && ((vc_key[u] > vc_key[v]) ||
              ((vc_key[u] == vc_key[v]) && u_first));
        end
      end
    end

    // Grant the eligible VC with no eligible VC ahead of it, broadcast first
    always_comb begin
      choice_view[view] = '0;
      for (int v = 0; v < VCS; v++) begin
        grant_view[view][v] = !eligible_view[view][BCAST] && eligible_view[view][v] &&
            ((ahead[v] & eligible_view[view][VCS-1:0]) == '0);
        if (grant_view[view][v]) begin
          choice_view[view] = choice_view[view] | vc_t'(v);
        end
      end
      grant_view[view][BCAST] = eligible_view[view][BCAST];
    end
  end

  // Select the view by the take
  // No pick is presented in the cycle after a link reset.
  assign eligible = i_pick_take ? eligible_view[1] : eligible_view[0];
  assign grant = i_pick_take ? grant_view[1] : grant_view[0];
  assign choice = i_pick_take ? choice_view[1] : choice_view[0];
  assign last_served = (i_pick_take && !pick_bcast_r) ? pick_vc_r : last_served_r;

  assign pick_valid_nxt = (|eligible) && !i_link_reset;
  assign pick_bcast_nxt = grant[BCAST];
  assign pick_vc_nxt = grant[BCAST] ? '0 : choice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r  <= 1'b0;
      pick_bcast_r  <= 1'b0;
      pick_vc_r     <= '0;
      last_served_r <= vc_t'(VCS - 1);
    end else begin
      pick_valid_r  <= pick_valid_nxt;
      pick_bcast_r  <= pick_bcast_nxt;
      pick_vc_r     <= pick_vc_nxt;
      last_served_r <= last_served;
    end
  end

  assign o_pick_valid = pick_valid_r;
  assign o_pick_bcast = pick_bcast_r;
  assign o_pick_vc = pick_vc_r;
  assign o_isolated = isolated_r[VCS-1:0];
  assign o_bc_isolated = isolated_r[BCAST];
  assign o_babble_event = babble_event_r[VCS-1:0];
  assign o_bc_babble_event = babble_event_r[BCAST];

`ifndef SYNTHESIS
  logic [VCS-1:0] eligible_vc;
  assign eligible_vc = eligible[VCS-1:0];

  // Take only a valid pick
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_take |-> o_pick_valid)
  else $error("pick taken while not valid");

  // One grant at most, and one whenever a channel is eligible
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant
  ) && ((|grant) == (|eligible)))
  else $error("grant vector inconsistent");

  // Round-robin distance from one VC to the next, a whole turn to itself
  function automatic int ring_distance(vc_t from, vc_t to);
    return (int'(to) > int'(from)) ? int'(to) - int'(from) : VCS + int'(to) - int'(from);
  endfunction

  int pick_distance;
  assign pick_distance = ring_distance(last_served, pick_vc_nxt);

  // Pick whenever a channel that is not isolated was ready when the pick was formed
  logic [CHANNELS-1:0] free_ready;
  logic [CHANNELS-1:0] formed_free_r;

  assign free_ready = {i_bc_ready, i_vc_ready & i_credit_ok & slot_open} & ~isolated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      formed_free_r <= '0;
    end else begin
      formed_free_r <= free_ready;
    end
  end

  a_pick_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (formed_free_r & ~isolated_r) == '0 || o_pick_valid)
  else $error("no pick with channels %b ready and not isolated", formed_free_r & ~isolated_r);

  // Picked channel is eligible
  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_nxt |-> (pick_bcast_nxt ? eligible[BCAST] : eligible_vc[VC_INDEX_BITS'(pick_vc_nxt)]))
  else $error("picked channel not eligible");

  for (genvar v = 0; v < VCS; v++) begin : g_pick_check
    // No eligible VC has a better key than the one picked
    a_pick_best :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick_valid_nxt && !pick_bcast_nxt && eligible_vc[v] |-> vc_key[VC_INDEX_BITS'(pick_vc_nxt)] >= vc_key[v])
    else $error("picked VC beaten by VC %0d", v);

    // Among eligible VCs of the best key, the first after the last one served is picked
    logic before_pick;
    assign before_pick = ring_distance(last_served, vc_t'(v)) < pick_distance;

    a_pick_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick_valid_nxt && !pick_bcast_nxt && eligible_vc[v] &&
        vc_key[VC_INDEX_BITS'(pick_vc_nxt)] == vc_key[v] |-> !before_pick)
    else $error("picked VC %0d where VC %0d came first", pick_vc_nxt, v);
  end

  // Count the frames of other VCs taken while a VC waits with the best key
  // A pick is formed a cycle before its take. Round-robin lets at most VCS - 1
  // frames of VCs with an equal key pass an eligible VC, and a VC with a
  // better key ends the count.
  logic [VCS-1:0] waiting_r;
  logic [VCS-1:0] outranked_r;
  int             passed_r    [VCS];

  for (genvar v = 0; v < VCS; v++) begin : g_wait_check
    logic outranked;

    always_comb begin
      outranked = 1'b0;
      for (int u = 0; u < VCS; u++) begin
        if (u != v && eligible_vc[u] && vc_key[u] > vc_key[v]) begin
          outranked = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waiting_r[v] <= 1'b0;
        outranked_r[v] <= 1'b0;
        passed_r[v] <= 0;
      end else begin
        waiting_r[v]   <= eligible_vc[v] && !i_link_reset;
        outranked_r[v] <= outranked;
        if (!waiting_r[v] || (i_pick_take && !pick_bcast_r && (pick_vc_r == vc_t'(v) || outranked_r[v]))) begin
          passed_r[v] <= 0;
        end else if (i_pick_take && !pick_bcast_r) begin
          passed_r[v] <= passed_r[v] + 1;
        end
      end
    end

    // An eligible VC is passed by at most VCS - 1 frames of equal key
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[v] < VCS)
    else $error("VC %0d passed over %0d times", v, passed_r[v]);
  end

  // Sent frames fit the frame size
  a_sent_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sent_valid |-> i_sent_words <= 7'(FRAME_WORDS))
  else $error("sent frame longer than FRAME_WORDS");

  for (genvar c = 0; c < CHANNELS; c++) begin : g_bucket_check
    // Buckets stay within the cap and the floor
    a_bucket_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bucket_r[c] <= bucket_t'(BUCKET_CAP) && bucket_r[c] >= bucket_t'(BUCKET_FLOOR))
    else $error("bucket %0d out of range", c);

    // An event raises the flag
    a_babble_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) babble_event_r[c] |-> isolated_r[c])
    else $error("babble event without isolation");

    // Open frames neither wrap nor go below zero
    a_open_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
        !(open_stay[c] == open_t'(OPEN_MAX) && started[c]) && !(ended[c] && open_r[c] == '0))
    else $error("open frame count of channel %0d out of range", c);

    // An isolated channel starts a frame only with a full frame in its balance
    a_isolated_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        started[c] && isolated_r[c] |->
        sum_t'(bucket_r[c]) - (sum_t'(open_r[c]) + sum_t'(late_r[c])) * sum_t'(256 * charge_words(
        c
    )) >= sum_t'(256 * charge_words(
        c
    )))
    else $error("isolated channel %0d started without a full frame in its balance", c);
  end

  // Track what an isolated channel has earned and started since its isolation
  // Frames open at the isolation end first, since a channel's frames end in
  // order, so their refunds are skipped.
  longint earned_r    [CHANNELS];
  longint margin      [CHANNELS];
  int     early_open_r[CHANNELS];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_reservation_check
    localparam longint CHARGE_WORDS = longint'(charge_words(c));

    assign margin[c] = earned_r[c] - (started[c] ? 256 * CHARGE_WORDS : 0) +
        ((ended[c] && early_open_r[c] == 0) ? 256 * (CHARGE_WORDS - longint'(i_sent_words)) : 0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !isolated_nxt[c] || babble_now[c]) begin
        earned_r[c] <= 0;
        early_open_r[c] <= int'(open_nxt[c]);
      end else begin
        earned_r[c] <= margin[c] + longint'(reservation[c]) * LANES;
        if (i_link_reset) begin
          early_open_r[c] <= 0;
        end else if (ended[c] && early_open_r[c] != 0) begin
          early_open_r[c] <= early_open_r[c] - 1;
        end
      end
    end

    // The frames started since the isolation never pass its earnings
    a_reservation_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) isolated_r[c] |-> margin[c] >= 0)
    else
      $error(
          "isolated channel %0d started %0d words past its reservation", c, (-margin[c] + 255) / 256
      );
  end
`endif

endmodule
