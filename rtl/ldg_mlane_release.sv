// Deskew release control

module ldg_mlane_release #(
    parameter int LANES = 4,
    parameter int TIME_BITS = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lanes of the receive set that present words
    input logic [LANES-1:0] i_live,
    input logic [LANES-1:0] i_overflow,

    // Deskew FIFO heads and their oldest marks
    input logic [LANES-1:0] i_head_valid,
    input logic [LANES-1:0] i_head_mark,
    input logic [LANES-1:0] i_head_damaged,
    input logic [LANES-1:0] i_mark_pending,
    input logic [LANES-1:0][TIME_BITS-1:0] i_mark_age,
    input logic [LANES-1:0] i_mark_good,
    input logic [LANES-1:0][LANES-1:0] i_mark_map,
    input logic [LANES-1:0][3:0] i_mark_tag,
    input logic [LANES-1:0] i_mark_switching,

    // Reads of this cycle
    output logic [LANES-1:0] o_pop,
    output logic [LANES-1:0] o_skip,
    output logic [LANES-1:0] o_present,
    output logic o_row_read,
    output logic [LANES-1:0] o_row_map,

    // Set, map and errors
    output logic [LANES-1:0] o_deskewed,
    output logic [LANES-1:0] o_rx_map,
    output logic o_align_seen,
    output logic [3:0] o_align_tag,
    output logic [LANES-1:0] o_deskew_error
);

  localparam int AGE_BITS = TIME_BITS + 1;

  // Marks up to 16 words of skew apart, widened by a word slipped early on one lane and a
  // word slipped late on another, are one release
  localparam int MARK_SPREAD = 18;

  // A seeking lane drops a held mark this old so its FIFO cannot fill
  localparam int HOLD_LIMIT = 28;

  // Words that stand in for a pair of ALIGN words
  localparam int STAND_IN_WORDS = 2;
  localparam int DROP_BITS = $clog2(STAND_IN_WORDS + 1);

  // Rows a trailing lane may owe, and rows counted after a release
  localparam int DEBT_BITS = $clog2(HOLD_LIMIT + 2);

  logic [LANES-1:0][AGE_BITS-1:0] age;
  logic [LANES-1:0] over_spread;
  logic [LANES-1:0] over_hold;
  logic [LANES-1:0][LANES-1:0] older;
  logic [LANES-1:0][LANES-1:0] other_set;

  // Running set and the lanes that pace it
  logic [LANES-1:0] base;
  logic [LANES-1:0] map_live;
  logic [LANES-1:0] pacing;
  logic [LANES-1:0] debt_zero;
  logic [LANES-1:0] in_step;
  logic [LANES-1:0] ready;
  logic [LANES-1:0] at_mark;
  logic [LANES-1:0] catching;
  logic [LANES-1:0] rebase;
  logic boundary;
  logic [LANES-1:0] named_map;
  logic [LANES-1:0] gate;

  // Gating lanes by state
  logic pair_good;
  logic [3:0] pair_tag;
  logic pair_switching;
  logic pair_good_r;
  logic [3:0] pair_tag_r;
  logic pair_switching_r;
  logic [LANES-1:0] own_pending;
  logic [LANES-1:0] standing_in;
  logic [LANES-1:0] droppable;
  logic [LANES-1:0] gate_mark;
  logic [LANES-1:0] gate_drop;
  logic [LANES-1:0] gate_virtual;
  logic [LANES-1:0] gate_unmarked;
  logic [LANES-1:0] gate_waiting;
  logic [LANES-1:0] gate_kept;
  logic [LANES-1:0] pacing_kept;

  // Release decision
  logic expired;
  logic pacing_expired;
  logic [LANES-1:0] stalled;
  logic [LANES-1:0] late_pacing;
  logic [LANES-1:0] late_follower;
  logic [LANES-1:0] late;
  logic [LANES-1:0] kept_base;
  logic [LANES-1:0] kept;
  logic [LANES-1:0] reference;
  logic [LANES-1:0] seek_marked;
  logic [LANES-1:0] seek_unmarked;
  logic [LANES-1:0] joiners;
  logic [LANES-1:0] rejects;
  logic [LANES-1:0] stale;
  logic [LANES-1:0] awaited;
  logic [LANES-1:0] releasing;
  logic [LANES-1:0] present;
  logic [LANES-1:0] catch_pop;
  logic [LANES-1:0] rebase_release;
  logic [LANES-1:0] stepped_r;
  logic [LANES-1:0] wrong_pair;
  logic seekers_ready;
  logic any_held;
  logic any_pacing;
  logic read_row;
  logic release_row;

  // Follower bookkeeping
  logic [LANES-1:0][DEBT_BITS-1:0] debt_r;
  logic [LANES-1:0][DEBT_BITS-1:0] debt_nxt;
  logic [LANES-1:0] owed_r;
  logic [LANES-1:0] owed_nxt;
  logic [LANES-1:0][DROP_BITS-1:0] drops_r;
  logic [LANES-1:0] drops_zero;
  logic [DEBT_BITS-1:0] rows_after_r;
  logic [DEBT_BITS-1:0] rows_after_nxt;
  logic [DEBT_BITS-1:0] since_release_r;
  logic [LANES-1:0] missed;
  logic [LANES-1:0] hold_set;

  // Set state
  // The pacing choice and the lone pacing lane are taken from the cycle before,
  // to keep the reduction off the read path. When the last map lane drops, the
  // set then reads nothing for that one cycle.
  logic no_map_r;
  logic lone_r;
  logic [LANES-1:0] aligned_r;
  logic [LANES-1:0] early_r;
  logic [LANES-1:0] marked_r;
  logic map_update;
  logic [LANES-1:0] map_new;
  logic [3:0] tag_new;
  logic [LANES-1:0] rx_map_r;
  logic [3:0] align_tag_r;
  logic align_seen_r;
  logic [LANES-1:0] deskew_error_r;

  // Compare the marks of every lane pair at once, so no decision waits on a running min or max
  // A switching pair and the regular pair after it carry the same tag and can come a few rows
  // apart, so the switching flag tells their marks apart.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      age[lane] = AGE_BITS'(i_mark_age[lane]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      over_spread[lane] = age[lane] > AGE_BITS'(MARK_SPREAD);
      over_hold[lane]   = age[lane] > AGE_BITS'(HOLD_LIMIT);
      for (int other = 0; other < LANES; other++) begin
        older[lane][other] = age[lane] > age[other] + AGE_BITS'(MARK_SPREAD);
        other_set[lane][other] = i_mark_good[lane] && i_mark_good[other] &&
            ((i_mark_tag[lane] != i_mark_tag[other]) ||
             (i_mark_switching[lane] != i_mark_switching[other]));
      end
    end
  end

  // Split the running set into pacing lanes and followers
  // The lanes of the map in force pace the reads. A hot spare follows them and
  // owes the rows read while its words had not arrived, so a late spare adds no
  // skew to the data lanes. Without a live map lane every lane of the set paces.
  always_comb begin
    base = aligned_r & i_live;
    map_live = base & rx_map_r;
    pacing = map_live | (base & {LANES{no_map_r}});
    for (int lane = 0; lane < LANES; lane++) begin
      debt_zero[lane]  = debt_r[lane] == '0;
      drops_zero[lane] = drops_r[lane] == '0;
    end
    in_step = base & ~owed_r & debt_zero;
    ready = in_step & i_head_valid;
    at_mark = ready & i_head_mark;
    catching = base & i_head_valid & (owed_r | ~debt_zero);

    // A mark at the head of a pacing lane shows the set at a pair. A lone
    // pacing lane takes a follower's mark as well, which the lockstep read
    // places at the same row.
    boundary = ((pacing & at_mark) != '0) || (lone_r && (at_mark != '0));

    // A lane catching up that finds its mark at a release is back in step. So is a lane that
    // left the last release with the set and meets its mark before the next one, as it owed
    // rows that its words never held (after a lost pair placed one word late, its FIFO runs dry
    // for a row before its next pair). Such a lane drops the debt and waits at its mark.
    rebase = catching & ~owed_r & i_head_mark & ({LANES{boundary}} | stepped_r);

    // Lane map named by the oldest pending marks of the pacing lanes
    // Taking it from the mark registers rather than the FIFO heads keeps the
    // deskew read path short. The release waits for the lanes of that map.
    named_map = rx_map_r;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (pacing[lane] && i_mark_pending[lane] && i_mark_good[lane]) begin
        named_map = i_mark_map[lane];
      end
    end
    gate = pacing | (base & named_map);

    // Tag and kind of the pair at which the pacing lanes stand
    pair_good = 1'b0;
    pair_tag = align_tag_r;
    pair_switching = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (pacing[lane] && at_mark[lane] && i_mark_good[lane]) begin
        pair_good = 1'b1;
        pair_tag = i_mark_tag[lane];
        pair_switching = i_mark_switching[lane];
      end
    end
  end

  // Hold the pair of the boundary for the cycles after it
  // Words stand in for a lost pair only after the boundary's first cycle, so
  // the registered pair is in time, and it keeps the heads off the set's path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_good_r      <= 1'b0;
      pair_tag_r       <= '0;
      pair_switching_r <= 1'b0;
    end else begin
      pair_good_r      <= pair_good;
      pair_tag_r       <= pair_tag;
      pair_switching_r <= pair_switching;
    end
  end

  // Classify the gating lanes
  // At a release, a gating lane whose pair brought no ALIGN word holds damaged
  // words in its place. Up to two are dropped, and the word after them is
  // released with the marks of the set.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      // A pending mark of another pair than the boundary's belongs to a later pair, such as the
      // regular pair a few rows after a lost switching pair
      own_pending[lane] = i_mark_pending[lane] &&
          !(i_mark_good[lane] && pair_good_r &&
            ((i_mark_tag[lane] != pair_tag_r) || (i_mark_switching[lane] != pair_switching_r)));
      droppable[lane] = i_head_damaged[lane] && (drops_r[lane] < DROP_BITS'(STAND_IN_WORDS));
      gate_drop[lane] = gate[lane] && ready[lane] && !i_head_mark[lane] && boundary && droppable[lane];
      gate_virtual[lane] = gate[lane] && ready[lane] && !i_head_mark[lane] && boundary &&
          !droppable[lane] && !drops_zero[lane] && !own_pending[lane];
    end
    gate_mark = gate & at_mark;

    // Lanes that have dropped words in place of a pair, or that catch up, which the window
    // does not end. Only registers decide it, to keep the heads off the set's path.
    standing_in = ~drops_zero | owed_r | ~debt_zero;
    gate_unmarked = gate & ready & ~i_head_mark & ~gate_drop & ~gate_virtual;
    gate_waiting = gate & ~ready;
  end

  // Decide the read of this cycle
  always_comb begin
    logic any_seek_marked;

    // Pacing lanes that missed the release window
    // A follower's mark held past the window ends it too when pacing lanes
    // bring no words and no mark, as a lane stuck on an ALIGN word does. Only
    // those pacing lanes then leave, and the follower is released.
    stalled = pacing & ~i_head_valid & ~i_mark_pending & ~standing_in;
    pacing_expired = |(pacing & i_mark_pending & over_spread);
    expired = pacing_expired || (((at_mark & ~gate & over_spread) != '0) && (stalled != '0));
    if (pacing_expired) begin
      late_pacing = pacing & ~i_mark_pending & ~standing_in;
    end else if (expired) begin
      late_pacing = stalled;
    end else begin
      late_pacing = '0;
    end
    gate_kept = gate & ~late_pacing;
    pacing_kept = pacing & ~late_pacing;
    kept_base = base & ~late_pacing;
    any_held = |kept_base;
    any_pacing = |pacing_kept;
    reference = at_mark & kept_base;

    seek_unmarked = i_live & ~kept_base & i_head_valid & ~i_head_mark;

    // A seeker's mark older than every pending mark of the set by more than the spread is stale
    stale = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic older_than_set;
      older_than_set = over_spread[lane];
      for (int other = 0; other < LANES; other++) begin
        if (pacing_kept[other] && i_mark_pending[other] && !older[lane][other]) begin
          older_than_set = 1'b0;
        end
      end
      if (i_live[lane] && !kept_base[lane] && i_head_valid[lane] && i_head_mark[lane] &&
          ((any_held && older_than_set) || over_hold[lane])) begin
        stale[lane] = 1'b1;
      end
    end
    seek_marked = i_live & ~kept_base & i_head_valid & i_head_mark & ~stale;
    awaited = i_live & ~kept_base & ~seek_marked & ~early_r & (any_held ? marked_r : '1);
    seekers_ready = awaited == '0;

    // With no running set the seekers time their own window
    if (!any_held && ((seek_marked & over_spread) != '0)) begin
      expired = 1'b1;
    end
    any_seek_marked = |seek_marked;

    // After the window only the pacing lanes are waited for
    hold_set = expired ? pacing_kept : gate_kept;
    read_row = any_pacing && ((gate_waiting & hold_set) == '0) &&
        ((gate_unmarked & hold_set) != '0);
    if (any_held) begin
      release_row = any_pacing && (((gate_unmarked | gate_drop | gate_waiting) & hold_set) == '0) &&
          (expired || seekers_ready);
    end else begin
      release_row = any_seek_marked && (expired || seekers_ready);
    end

    // Seekers join when their mark is within the spread of every reference mark
    // A seeker whose mark names another lane set than a reference mark keeps
    // it for a later release. A switching pair can follow a regular pair by
    // fewer rows than twice the spread, and joining at the wrong one of the
    // two would skew the lane by the rows between them. Without a running
    // set every lower seeker is a reference.
    joiners = '0;
    rejects = '0;
    wrong_pair = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic close;
      close = 1'b1;
      for (int other = 0; other < LANES; other++) begin
        if ((any_held ? reference[other] : seek_marked[other]) && older[lane][other]) close = 1'b0;
        if (any_held && reference[other] && older[other][lane]) close = 1'b0;
        if ((any_held ? reference[other] : (seek_marked[other] && (other < lane))) &&
            other_set[lane][other]) begin
          wrong_pair[lane] = 1'b1;
        end
      end
      if (seek_marked[lane] && release_row && !wrong_pair[lane]) begin
        if (close) begin
          joiners[lane] = 1'b1;
        end else begin
          rejects[lane] = 1'b1;
        end
      end
    end

    // Lanes out of step leave the set: a follower's mark held past the hold
    // limit, a mark still owed past the window after the release, or a debt
    // past the hold limit
    late_follower = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (kept_base[lane]) begin
        if ((!gate_kept[lane] && at_mark[lane] && over_hold[lane] && !release_row) ||
            (owed_r[lane] && (since_release_r > DEBT_BITS'(MARK_SPREAD + 1))) ||
            (debt_r[lane] > DEBT_BITS'(HOLD_LIMIT))) begin
          late_follower[lane] = 1'b1;
        end
      end
    end
    late = late_pacing | late_follower;
    kept = kept_base & ~late_follower;

    releasing = release_row ? (((gate_mark | gate_virtual) & gate_kept) |
        (kept & ~gate_kept & at_mark) | joiners) : '0;
    present = (read_row ? (kept & ready & ~i_head_mark & ~gate_drop & ~gate_virtual) : '0) |
        releasing;
    catch_pop = kept & catching & ~rebase;

    // A lane that meets its mark in the cycle of the release leaves it with the set's marks
    rebase_release = release_row ? (kept & rebase & stepped_r) : '0;
    o_pop = present | rejects | stale | (gate_drop & gate_kept) | catch_pop | rebase_release;
    o_skip = seek_unmarked;
  end

  // Count rows read after the last release
  always_comb begin
    if (release_row) begin
      rows_after_nxt = '0;
    end else if (read_row && (rows_after_r != '1)) begin
      rows_after_nxt = rows_after_r + DEBT_BITS'(1);
    end else begin
      rows_after_nxt = rows_after_r;
    end
  end

  // Rows that a follower missed, and what it owes next
  // A follower not released with the set owes its mark. The mark, once it
  // arrives, stands for the release row, so the lane then owes every row read
  // since.
  always_comb begin
    missed = read_row ? (kept & ~owed_r & ~present & ~at_mark & ~(gate_drop | gate_virtual)) : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      owed_nxt[lane] = owed_r[lane];
      debt_nxt[lane] = debt_r[lane] + DEBT_BITS'(missed[lane]) - DEBT_BITS'(catch_pop[lane]);
      if (!kept[lane] || releasing[lane] || rebase_release[lane]) begin
        owed_nxt[lane] = 1'b0;
        debt_nxt[lane] = '0;
      end else if (release_row) begin
        owed_nxt[lane] = 1'b1;
        debt_nxt[lane] = '0;
      end else if (owed_r[lane] && i_head_valid[lane] && i_head_mark[lane]) begin
        owed_nxt[lane] = 1'b0;
        debt_nxt[lane] = rows_after_nxt;
      end else if (owed_r[lane]) begin
        debt_nxt[lane] = '0;
      end else if (rebase[lane]) begin
        debt_nxt[lane] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debt_r          <= '0;
      owed_r          <= '0;
      drops_r         <= '0;
      rows_after_r    <= '0;
      since_release_r <= '0;
      no_map_r        <= 1'b1;
      lone_r          <= 1'b1;
    end else begin
      debt_r       <= debt_nxt;
      owed_r       <= owed_nxt;
      rows_after_r <= rows_after_nxt;
      no_map_r     <= map_live == '0;
      lone_r       <= (pacing & (pacing - 1'b1)) == '0;
      if (release_row) begin
        since_release_r <= '0;
      end else if (since_release_r != '1) begin
        since_release_r <= since_release_r + DEBT_BITS'(1);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (!boundary || release_row || !kept[lane]) begin
          drops_r[lane] <= '0;
        end else if (gate_drop[lane]) begin
          drops_r[lane] <= drops_r[lane] + DROP_BITS'(1);
        end
      end
    end
  end

  // Note the lanes that left the last release with the set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stepped_r <= '0;
    end else if (release_row) begin
      stepped_r <= kept & (releasing | rebase_release);
    end else begin
      stepped_r <= stepped_r & kept;
    end
  end

  // Flag seekers that dropped a mark while the set's own marks were pending, until the set
  // releases. Such a lane is ahead of the set, so waiting for it can't help, and every cycle
  // waited stays in the set's latency and would keep the early lane out for good. A running
  // set waits only for lanes that have shown a mark since they came up, for the same reason.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_r  <= '0;
      marked_r <= '0;
    end else begin
      if (release_row) begin
        early_r <= '0;
      end else begin
        early_r <= (early_r | (|(pacing_kept & i_mark_pending) ? stale : '0)) & i_live;
      end
      marked_r <= (marked_r | (i_head_valid & i_head_mark)) & i_live;
    end
  end

  // ALIGN contents of the release, from the lowest lane released at a good pair
  // A lane released without a mark shows the contents of an older mark, so it gives none. The
  // lanes of a running set are picked before the release is decided, which keeps the pick off
  // the release path, and joiners are picked only when there is no running set.
  always_comb begin
    logic [LANES-1:0] set_source;
    logic [LANES-1:0] join_source;
    logic [LANES-1:0] set_map;
    logic [LANES-1:0] join_map;
    logic [3:0] set_tag;
    logic [3:0] join_tag;
    set_source = at_mark & kept_base & ~(over_spread & ~gate) & i_mark_good;
    join_source = joiners & i_mark_good;
    set_map = rx_map_r;
    set_tag = align_tag_r;
    join_map = rx_map_r;
    join_tag = align_tag_r;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (set_source[lane]) begin
        set_map = i_mark_map[lane];
        set_tag = i_mark_tag[lane];
      end
      if (join_source[lane]) begin
        join_map = i_mark_map[lane];
        join_tag = i_mark_tag[lane];
      end
    end
    map_update = release_row && ((set_source | join_source) != '0);
    map_new = rx_map_r;
    tag_new = align_tag_r;
    if (release_row && (set_source != '0)) begin
      map_new = set_map;
      tag_new = set_tag;
    end else if (release_row && (join_source != '0)) begin
      map_new = join_map;
      tag_new = join_tag;
    end
  end

  // Set membership, map and errors
  // A gating lane released without a mark counts a deskew error, as its pair
  // brought no ALIGN word while the set's did.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aligned_r      <= '0;
      rx_map_r       <= '0;
      align_tag_r    <= '0;
      align_seen_r   <= 1'b0;
      deskew_error_r <= '0;
    end else begin
      aligned_r <= (kept | joiners) & ~i_overflow;
      align_seen_r <= map_update;
      deskew_error_r <= late | rejects | (i_overflow & aligned_r) |
          (release_row ? (gate_virtual & gate_kept) : '0);
      if (map_update) begin
        rx_map_r    <= map_new;
        align_tag_r <= tag_new;
      end
    end
  end

  assign o_present      = present;
  assign o_row_read     = read_row || release_row;
  assign o_row_map      = map_new;
  assign o_deskewed     = aligned_r;
  assign o_rx_map       = rx_map_r;
  assign o_align_seen   = align_seen_r;
  assign o_align_tag    = align_tag_r;
  assign o_deskew_error = deskew_error_r;

`ifndef SYNTHESIS
  // Assertions
  a_join_named_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (joiners & wrong_pair) == '0);

  a_read_or_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_row && release_row));

  a_pop_only_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_live) == '0);

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_head_valid) == '0);

  a_present_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (present & ~ready & ~joiners) == '0);

  a_owed_absent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (present & owed_r) == '0);

  a_pacing_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_row || release_row) && any_held |-> ((pacing_kept & ~ready) == '0));
`endif

endmodule
