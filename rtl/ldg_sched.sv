// Frame scheduler

module ldg_sched
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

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

  typedef logic signed [BUCKET_BITS-1:0] bucket_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic [KEY_BITS-1:0] key_t;

  bucket_t                       bucket_r        [CHANNELS];
  bucket_t                       bucket_nxt      [CHANNELS];
  logic    [       CHANNELS-1:0] positive;
  logic    [       CHANNELS-1:0] isolated_r;
  logic    [       CHANNELS-1:0] isolated_nxt;
  logic    [       CHANNELS-1:0] babble_now;
  logic    [       CHANNELS-1:0] babble_event_r;
  logic    [       CHANNELS-1:0] clear_isolation;
  logic    [       CHANNELS-1:0] charged;
  logic    [                7:0] reservation     [CHANNELS];
  logic    [               15:0] threshold       [CHANNELS];

  logic    [               11:0] period_count_r;
  logic    [SLOT_INDEX_BITS-1:0] slot_index_r;
  logic                          slot_advance;

  logic    [            VCS-1:0] vc_eligible;
  logic                          bc_eligible;
  key_t                          vc_key          [     VCS];
  logic    [            VCS-1:0] candidates;
  logic    [            VCS-1:0] keyed;
  logic    [       CHANNELS-1:0] grant;
  vc_t                           choice;
  vc_t                           last_served_r;

  logic                          pick_valid_nxt;
  logic                          pick_bcast_nxt;
  vc_t                           pick_vc_nxt;
  logic                          pick_valid_r;
  logic                          pick_bcast_r;
  vc_t                           pick_vc_r;

  // Gather per-channel settings
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      reservation[v] = i_cfg.vc[v].reservation;
      threshold[v] = i_cfg.vc[v].babble_threshold;
      clear_isolation[v] = i_cfg.clear_isolation[v];
      charged[v] = i_sent_valid && !i_sent_bcast && (i_sent_vc == vc_t'(v));
    end
    reservation[BCAST] = i_cfg.bcast_reservation;
    threshold[BCAST] = i_cfg.bcast_threshold;
    clear_isolation[BCAST] = i_cfg.clear_bcast_isolation;
    charged[BCAST] = i_sent_valid && i_sent_bcast;
  end

  // Buckets and isolation
  for (genvar c = 0; c < CHANNELS; c++) begin : g_bucket
    sum_t gain;
    sum_t take;
    sum_t sum;
    sum_t level;

    assign gain  = sum_t'(reservation[c]) * sum_t'(LANES);
    assign take  = charged[c] ? sum_t'({i_sent_words, 8'h00}) : '0;
    assign sum   = sum_t'(bucket_r[c]) + gain - take;
    assign level = -sum_t'({threshold[c], 8'h00});

    // Clamp to the cap and the floor
    always_comb begin
      if (sum > sum_t'(BUCKET_CAP)) begin
        bucket_nxt[c] = bucket_t'(BUCKET_CAP);
      end else if (sum < sum_t'(BUCKET_FLOOR)) begin
        bucket_nxt[c] = bucket_t'(BUCKET_FLOOR);
      end else begin
        bucket_nxt[c] = bucket_t'(sum);
      end
    end

    // A new isolation wins over a clear in the same cycle
    assign babble_now[c] = (threshold[c] != '0) && !isolated_r[c] &&
        (sum_t'(bucket_nxt[c]) < level);
    assign isolated_nxt[c] = babble_now[c] || (isolated_r[c] && !clear_isolation[c]);
    assign positive[c] = (bucket_r[c] > bucket_t'(0));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bucket_r[c]       <= '0;
        isolated_r[c]     <= 1'b0;
        babble_event_r[c] <= 1'b0;
      end else begin
        bucket_r[c]       <= bucket_nxt[c];
        isolated_r[c]     <= isolated_nxt[c];
        babble_event_r[c] <= babble_now[c];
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

  // Eligibility
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      vc_eligible[v] = i_vc_ready[v] && i_credit_ok[v] &&
          i_cfg.vc[v].slot_mask[slot_index_r] && (!isolated_r[v] || positive[v]);
      vc_key[v] = {positive[v], i_cfg.vc[v].priority_level};
    end
    bc_eligible = i_bc_ready && (!isolated_r[BCAST] || positive[BCAST]);
  end

  // Keep the VCs with the best key, one key bit at a time
  always_comb begin
    candidates = vc_eligible;
    for (int b = KEY_BITS - 1; b >= 0; b--) begin
      for (int v = 0; v < VCS; v++) begin
        keyed[v] = candidates[v] && vc_key[v][b];
      end
      if (|keyed) begin
        candidates = keyed;
      end
    end
  end

  // Round-robin from the VC after the last one served
  always_comb begin
    int   index;
    logic found;
    choice = '0;
    found  = 1'b0;
    for (int offset = 1; offset <= VCS; offset++) begin
      index = int'(last_served_r) + offset;
      if (index >= VCS) begin
        index = index - VCS;
      end
      if (!found && candidates[index]) begin
        found  = 1'b1;
        choice = vc_t'(index);
      end
    end
  end

  // Broadcast goes first
  always_comb begin
    grant = '0;
    if (bc_eligible) begin
      grant[BCAST] = 1'b1;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        grant[v] = candidates[v] && (choice == vc_t'(v));
      end
    end
  end

  // Hold the pick back for a cycle after a take, as inputs still show the old frame
  assign pick_valid_nxt = !i_pick_take && (|grant);
  assign pick_bcast_nxt = grant[BCAST];
  assign pick_vc_nxt = grant[BCAST] ? '0 : choice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r  <= 1'b0;
      pick_bcast_r  <= 1'b0;
      pick_vc_r     <= '0;
      last_served_r <= vc_t'(VCS - 1);
    end else begin
      pick_valid_r <= pick_valid_nxt;
      pick_bcast_r <= pick_bcast_nxt;
      pick_vc_r    <= pick_vc_nxt;
      if (i_pick_take && !pick_bcast_r) begin
        last_served_r <= pick_vc_r;
      end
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
  // Take only a valid pick
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_take |-> o_pick_valid)
  else $error("pick taken while not valid");

  // No stale pick right after a take
  a_take_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_take |=> !o_pick_valid)
  else $error("pick presented in the cycle after a take");

  // One grant at most, and one whenever a channel is eligible
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant
  ) && ((|grant) == (bc_eligible || (|vc_eligible))))
  else $error("grant vector inconsistent");

  // Picked channel is eligible
  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_nxt |-> (pick_bcast_nxt ? bc_eligible : vc_eligible[VC_INDEX_BITS'(pick_vc_nxt)]))
  else $error("picked channel not eligible");

  for (genvar v = 0; v < VCS; v++) begin : g_pick_check
    // No eligible VC has a better key than the one picked
    a_pick_best :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick_valid_nxt && !pick_bcast_nxt && vc_eligible[v] |-> vc_key[VC_INDEX_BITS'(pick_vc_nxt)] >= vc_key[v])
    else $error("picked VC beaten by VC %0d", v);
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
  end
`endif

endmodule
