// Frame scheduler proof harness

module ldg_sched_babble_fv
  import ldg_pkg::*;
#(
    parameter int LANES = 1,
    parameter int VCS   = 3
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_link_reset,
    input link_cfg_t           i_cfg,
    input logic      [VCS-1:0] i_vc_ready,
    input logic      [VCS-1:0] i_credit_ok,
    input logic                i_bc_ready,
    input logic                i_pick_take,
    input logic                i_sent_valid,
    input logic                i_sent_bcast,
    input vc_t                 i_sent_vc,
    input logic      [    6:0] i_sent_words,
    input vc_t                 i_watched
);

  localparam int CHANNELS = VCS + 1;
  localparam int BCAST = VCS;
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int OPEN_MAX = 7;

  // Margins saturate above the bucket cap, which can only make them smaller
  localparam int MARGIN_BITS = 20;
  localparam int MARGIN_MAX = 2 ** (MARGIN_BITS - 2);

  typedef logic signed [MARGIN_BITS-1:0] margin_t;
  typedef logic [3:0] key_t;

  logic                pick_valid;
  logic                pick_bcast;
  vc_t                 pick_vc;
  logic [     VCS-1:0] isolated;
  logic                bc_isolated;
  logic [     VCS-1:0] babble_event;
  logic                bc_babble_event;

  logic                started_r = 1'b0;
  vc_t                 watched_r;
  logic [CHANNELS-1:0] channel_isolated;
  logic [CHANNELS-1:0] channel_event;
  logic [CHANNELS-1:0] started;
  logic [CHANNELS-1:0] ended;
  logic [         2:0] open_r           [CHANNELS];
  logic [         2:0] open_stay        [CHANNELS];

  ldg_sched #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_reset     (i_link_reset),
      .i_cfg            (i_cfg),
      .i_vc_ready       (i_vc_ready),
      .i_credit_ok      (i_credit_ok),
      .i_bc_ready       (i_bc_ready),
      .o_pick_valid     (pick_valid),
      .o_pick_bcast     (pick_bcast),
      .o_pick_vc        (pick_vc),
      .i_pick_take      (i_pick_take),
      .i_sent_valid     (i_sent_valid),
      .i_sent_bcast     (i_sent_bcast),
      .i_sent_vc        (i_sent_vc),
      .i_sent_words     (i_sent_words),
      .o_isolated       (isolated),
      .o_bc_isolated    (bc_isolated),
      .o_babble_event   (babble_event),
      .o_bc_babble_event(bc_babble_event)
  );

  // Start in reset, watching one VC chosen at the start
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      watched_r <= i_watched;
    end
  end

  // Name the channels as the scheduler does, broadcast last
  always_comb begin
    for (int c = 0; c < VCS; c++) begin
      started[c] = i_pick_take && !pick_bcast && pick_vc == vc_t'(c);
      ended[c]   = i_sent_valid && !i_sent_bcast && i_sent_vc == vc_t'(c);
    end
    started[BCAST] = i_pick_take && pick_bcast;
    ended[BCAST] = i_sent_valid && i_sent_bcast;
    channel_isolated = {bc_isolated, isolated};
    channel_event = {bc_babble_event, babble_event};
  end

  // Count frames started and not yet ended
  for (genvar c = 0; c < CHANNELS; c++) begin : g_open
    assign open_stay[c] = open_r[c] - 3'(ended[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_link_reset) begin
        open_r[c] <= '0;
      end else begin
        open_r[c] <= open_stay[c] + 3'(started[c]);
      end
    end
  end

  // The transmitter takes only a valid pick, ends only a frame it started,
  // and keeps fewer than OPEN_MAX frames of a channel open. A frame carries
  // at most a frame's words, three for a broadcast message. Settings may
  // change in any cycle, as a commit can reach the link side in any cycle.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (int'(i_watched) < VCS);
    assume (int'(i_sent_vc) < VCS);
    if (i_pick_take) begin
      assume (pick_valid);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (ended[c]) begin
        assume (open_r[c] != '0);
      end
      if (started[c]) begin
        assume (open_stay[c] < 3'(OPEN_MAX));
      end
    end
    if (i_sent_valid) begin
      assume (i_sent_words <= 7'(i_sent_bcast ? BCAST_FRAME_WORDS : FRAME_WORDS));
    end
  end

  // Reservation of an isolated channel
  //
  // From the cycle in which an isolation is counted, the margin is what the
  // channel has earned (RESERVATION * LANES per cycle, counted from the cycle
  // after) less 256 per word of every frame it has started since. A frame
  // counts FRAME_WORDS (3 for broadcast) while it is open and its own words
  // once it has ended. Frames open at the isolation end first and are not
  // counted. A margin below zero is a frame that took the channel past its
  // reservation.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_reservation
    localparam int CHARGE_WORDS = (c == BCAST) ? BCAST_FRAME_WORDS : FRAME_WORDS;
    localparam margin_t CHARGE = margin_t'(256 * CHARGE_WORDS);

    margin_t margin_r;
    margin_t margin_base;
    margin_t margin;
    margin_t gain;
    logic [2:0] early_r;
    logic [2:0] early;
    logic [7:0] reservation;

    assign reservation = (c == BCAST) ? i_cfg.bcast_reservation : i_cfg.vc[c].reservation;
    assign gain = margin_t'(reservation) * margin_t'(LANES);
    assign margin_base = channel_event[c] ? '0 : margin_r;
    assign early = channel_event[c] ? open_r[c] : early_r;
    assign margin = margin_base - (started[c] ? CHARGE : '0) +
        ((ended[c] && early == '0) ? margin_t'(256) * margin_t'(7'(CHARGE_WORDS) - i_sent_words) : '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        margin_r <= '0;
        early_r  <= '0;
      end else begin
        margin_r <= (margin + gain > margin_t'(MARGIN_MAX)) ? margin_t'(MARGIN_MAX) : margin + gain;
        if (i_link_reset) begin
          early_r <= '0;
        end else begin
          early_r <= early - 3'(ended[c] && early != '0);
        end
      end
    end

    // Invariants for the induction
    // The balance that the scheduler's cover flags and key were formed from
    // matches its bucket and open frames, and the bucket less the frames
    // started since the isolation never passes the margin.
    // Match the scheduler's bucket width, which a harness can't read by hierarchy
    localparam int BUCKET_BITS = 25;
    typedef logic signed [BUCKET_BITS+1:0] sum_t;
    localparam sum_t SUM_CHARGE = sum_t'(256 * CHARGE_WORDS);

    sum_t bucket;
    sum_t balance;
    sum_t unearned;

    assign bucket = sum_t'(u_dut.bucket_r[c]);
    assign balance = bucket - (sum_t'(open_r[c]) + sum_t'(u_dut.late_r[c])) * SUM_CHARGE;
    assign unearned = bucket - (sum_t'(open_r[c] - early_r) + sum_t'(u_dut.late_r[c])) * SUM_CHARGE;

    always_comb begin
      if (started_r && i_rst_n) begin
        a_reservation_kept : assert (!channel_isolated[c] || margin >= 0);
        a_open_count : assert (u_dut.open_r[c] == open_r[c]);
        a_cover_stay : assert (u_dut.cover_stay_r[c] == (balance >= SUM_CHARGE));
        a_cover_start : assert (u_dut.cover_start_r[c] == (balance >= 2 * SUM_CHARGE));
        a_positive : assert (u_dut.positive_r[c] == (bucket > 0));
        a_event_isolated : assert (!channel_event[c] || channel_isolated[c]);
        a_late_reset : assert (!u_dut.late_r[c] || open_r[c] == '0);
        if (channel_isolated[c] && !channel_event[c]) begin
          a_early_open : assert (early_r <= open_r[c]);
          a_margin_positive : assert (margin_r >= 0);
          a_margin_unearned : assert (unearned <= sum_t'(margin_r));
        end
        if (channel_event[c]) begin
          a_event_bucket : assert (bucket - sum_t'(u_dut.late_r[c]) * SUM_CHARGE < 0);
        end

        // Reach a broadcast frame started under isolation
        // A VC needs more than 20 cycles to earn a frame back, past the
        // cover depth, and runs the same logic with a larger charge.
        if (c == BCAST) begin
          c_isolated_start : cover (channel_isolated[c] && !channel_event[c] && started[c]);
        end
      end
    end
  end

  // Waiting bound of a non-isolated VC
  //
  // A pick is formed in the cycle before it can be taken. A pass is a take
  // of another VC whose pick was formed while the watched VC was eligible
  // (ready, credit, slot open, not isolated then or in the cycle after) and
  // no other VC that was ready, had credit and an open slot had a higher key
  // (positive bucket, then PRIORITY). Passes in a row are counted until the
  // watched VC is taken, is not eligible at a pick, or is outranked.
  key_t                 key                [VCS];
  logic [          5:0] slot_index;
  logic [      VCS-1:0] may_compete;
  logic                 watched_ready;
  logic                 outranked;
  logic [ CHANNELS-1:0] free_ready;
  logic                 formed_ready_r;
  logic                 formed_outranked_r;
  logic [ CHANNELS-1:0] formed_free_r;
  key_t                 formed_key_r       [VCS];
  logic [$clog2(VCS):0] passed_r;
  logic                 taken_vc;
  logic                 counted;

  assign slot_index = u_dut.slot_index_r;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      key[v] = {u_dut.bucket_r[v] > 0, i_cfg.vc[v].priority_level};
      may_compete[v] = i_vc_ready[v] && i_credit_ok[v] && i_cfg.vc[v].slot_mask[slot_index];
    end
    watched_ready = may_compete[watched_r] && !isolated[watched_r];
    outranked = 1'b0;
    free_ready[BCAST] = i_bc_ready && !bc_isolated;
    for (int v = 0; v < VCS; v++) begin
      if (v != int'(watched_r) && may_compete[v] && key[v] > key[watched_r]) begin
        outranked = 1'b1;
      end
      free_ready[v] = may_compete[v] && !isolated[v];
    end
  end

  assign taken_vc = i_pick_take && !pick_bcast;
  assign counted  = formed_ready_r && !isolated[watched_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      formed_ready_r <= 1'b0;
      formed_outranked_r <= 1'b0;
      formed_free_r <= '0;
      for (int v = 0; v < VCS; v++) begin
        formed_key_r[v] <= '0;
      end
    end else begin
      formed_ready_r <= watched_ready && !i_link_reset;
      formed_outranked_r <= outranked;
      formed_free_r <= i_link_reset ? '0 : free_ready;
      for (int v = 0; v < VCS; v++) begin
        formed_key_r[v] <= key[v];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !counted || (taken_vc && (pick_vc == watched_r || formed_outranked_r))) begin
      passed_r <= '0;
    end else if (taken_vc) begin
      passed_r <= passed_r + 1'b1;
    end
  end

  // Invariant for the induction: each pass moves the round-robin pointer
  // closer to the watched VC
  function automatic int distance(vc_t from, vc_t to);
    return (int'(to) > int'(from)) ? int'(to) - int'(from) : VCS + int'(to) - int'(from);
  endfunction

  always_comb begin
    if (started_r) begin
      a_watched_range : assert (int'(watched_r) < VCS);
    end
    if (started_r && i_rst_n) begin
      a_pointer_range : assert (int'(u_dut.last_served_r) < VCS);
      a_pass_distance :
      assert (passed_r == '0 || int'(passed_r) + distance(u_dut.last_served_r, watched_r) <= VCS);
      a_wait_bound : assert (int'(passed_r) < VCS);
      c_wait_longest : cover (int'(passed_r) == VCS - 1);
      if (counted && pick_valid && !pick_bcast) begin
        a_pass_key : assert (formed_key_r[pick_vc] >= formed_key_r[watched_r]);
        a_pass_order :
        assert (formed_outranked_r || distance(
            u_dut.last_served_r, pick_vc
        ) <= distance(
            u_dut.last_served_r, watched_r
        ));
      end
      a_pick_when_eligible : assert ((formed_free_r & ~channel_isolated) == '0 || pick_valid);
    end
  end

endmodule
