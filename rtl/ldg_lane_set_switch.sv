// Lane set switch follower and frame limit

module ldg_lane_set_switch
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int ALIGN_TAG_BITS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,

    // Switch to a new table
    input logic i_switch_event,
    input logic i_switch_automatic,
    input logic [LANES-1:0][1:0] i_switch_role,
    input logic [LANES-1:0][1:0] i_switch_live,
    input logic [LANES-1:0][1:0] i_role,
    input logic [LANES-1:0][1:0] i_dir,
    input logic [ALIGN_TAG_BITS-1:0] i_set_align_tag,
    input logic [7:0] i_interval,
    output logic o_own_switch_done,
    output logic o_switch_busy,

    // Multi-lane transmitter
    input logic [LANES-1:0] i_lane_active,
    input logic [LANES-1:0] i_deskewed,
    input logic [LANES-1:0] i_tx_map,
    input logic i_tx_queued,
    input logic i_align_sent,
    output logic [LANES-1:0] o_tx_map_next,
    output logic o_switch_now,
    output logic o_take_hold,
    output logic [ALIGN_TAG_BITS-1:0] o_tag,
    output logic [7:0] o_tx_interval,

    // Link state
    output logic o_link_up,
    output logic o_auto_switched,
    output logic [5:0] o_frame_limit_rows
);

  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int LIMIT_BITS = 6;

  // Cycles the transmit queue must stay empty before a held switch, enough
  // for the group register and the gearbox of the multi-lane transmitter to
  // drain, one ALIGN pair included
  localparam int GEARBOX_WORDS = 1 << $clog2(2 * (LANES + 2));
  localparam int DRAIN_CYCLES = GEARBOX_WORDS + LANES + 4;
  localparam int DRAIN_BITS = $clog2(DRAIN_CYCLES + 1);

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Transmit map of the table of the reset LANE_CFG
  localparam map_t RESET_MAP = '1;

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

  // Switch of the transmitter
  logic switch_now_r;
  switch_state_e switch_state_r;
  logic switch_automatic_r;
  logic auto_switched_r;
  switch_state_e switch_state_nxt;
  logic switch_automatic_nxt;
  logic auto_switched_nxt;
  logic own_switch_done;

  // Switch held for a change of the frame limit
  logic hold_r;
  logic take_hold_r;
  logic [DRAIN_BITS-1:0] drain_count_r;
  logic [ALIGN_TAG_BITS-1:0] hold_tag_r;
  logic [7:0] hold_interval_r;
  count_t switch_tx_count;
  logic limit_changes;
  logic hold_start;
  logic hold_release;

  // Link up and frame limit
  logic link_up_r;
  logic [LIMIT_BITS-1:0] limit_rows_r;
  count_t tx_count;
  count_t tx_count_now;
  count_t tx_count_next;

  assign own_switch_done = !hold_r && !switch_now_r && (switch_state_r == SWITCH_IDLE);

  // Hold a switch that changes the frame limit
  // Frames taken with the old limit must leave on the old map, so from the
  // accept until the switching ALIGN pair is out no new frame is taken, and
  // the pair waits until the transmit queue has been empty long enough to
  // clear the multi-lane transmitter. With the link down nothing drains, so
  // such a switch goes at once.
  assign switch_tx_count = count_of(role_is(i_switch_role, ROLE_ACTIVE) & sending(i_switch_live));
  assign limit_changes = LIMIT_ROWS[switch_tx_count] != LIMIT_ROWS[count_of(i_tx_map)];
  assign hold_start = i_switch_event && link_up_r && limit_changes;
  assign hold_release = hold_r && (!link_up_r || (drain_count_r == DRAIN_BITS'(DRAIN_CYCLES)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      take_hold_r <= 1'b0;
    end else if (hold_start) begin
      take_hold_r <= 1'b1;
    end else if (own_switch_done) begin
      take_hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      hold_r          <= 1'b0;
      drain_count_r   <= '0;
      hold_tag_r      <= '0;
      hold_interval_r <= ALIGN_INTERVAL_RESET;
    end else if (hold_start) begin
      hold_r          <= 1'b1;
      drain_count_r   <= '0;
      hold_tag_r      <= i_set_align_tag;
      hold_interval_r <= i_interval;
    end else if (hold_release) begin
      hold_r <= 1'b0;
    end else if (hold_r) begin
      drain_count_r <= i_tx_queued ? '0 : drain_count_r + 1'b1;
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
    if (i_switch_event) begin
      switch_automatic_nxt = i_switch_automatic ||
          (switch_automatic_r && (switch_now_r || (switch_state_r != SWITCH_IDLE)));
    end
  end

  // Send the reset table's map at once after a reset of the far end's link
  // domain, unless it is the map in use already. No replay follows, as the
  // retry layer restarts. When both ends start together each takes the
  // other's flag with the map unchanged, and an extra ALIGN pair there would
  // only move the regular ones.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_now_r       <= 1'b0;
      switch_state_r     <= SWITCH_IDLE;
      switch_automatic_r <= 1'b0;
      auto_switched_r    <= 1'b0;
    end else if (i_far_reset) begin
      switch_now_r       <= o_tx_map_next != RESET_MAP;
      switch_state_r     <= SWITCH_IDLE;
      switch_automatic_r <= 1'b0;
      auto_switched_r    <= 1'b0;
    end else begin
      switch_now_r       <= (i_switch_event && !hold_start) || hold_release;
      switch_state_r     <= switch_state_nxt;
      switch_automatic_r <= switch_automatic_nxt;
      auto_switched_r    <= auto_switched_nxt;
    end
  end

  // Count transmitting lanes
  // A new frame takes the smaller limit of the map in use and the committed
  // map. Frames are not taken while a switch that changes the limit is held
  // or its ALIGN pair is on its way out, so the smaller limit only matters
  // for a switch made while the link is down.
  assign tx_count_now = count_of(i_tx_map);
  assign tx_count_next = count_of(role_is(i_role, ROLE_ACTIVE) & sending(i_dir));
  assign tx_count = (tx_count_next < tx_count_now) ? tx_count_next : tx_count_now;

  // Link up and frame limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r    <= 1'b0;
      limit_rows_r <= '0;
    end else begin
      link_up_r <= (i_tx_map != '0) && ((i_tx_map & ~i_lane_active) == '0) && ((role_is(
          i_role, ROLE_ACTIVE
      ) & receiving(
          i_dir
      ) & ~i_deskewed) == '0);
      limit_rows_r <= LIMIT_ROWS[tx_count];
    end
  end

  assign o_own_switch_done  = own_switch_done;
  assign o_switch_busy      = hold_r || switch_now_r || (switch_state_r != SWITCH_IDLE);
  assign o_tx_map_next      = hold_r ? i_tx_map : role_is(i_role, ROLE_ACTIVE) & sending(i_dir);
  assign o_switch_now       = switch_now_r;
  assign o_take_hold        = take_hold_r;
  assign o_tag              = hold_r ? hold_tag_r : i_set_align_tag;
  assign o_tx_interval      = hold_r ? hold_interval_r : i_interval;
  assign o_link_up          = link_up_r;
  assign o_auto_switched    = auto_switched_r;
  assign o_frame_limit_rows = limit_rows_r;

`ifndef SYNTHESIS
  // Assertions
  a_limit_whole_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_frame_limit_rows) * LANES <= FRAME_WORDS);

  a_map_moves_with_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      o_tx_map_next
  ) |-> o_switch_now);

  a_no_switch_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_switch_event);

  a_far_reset_switches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_far_reset && (o_tx_map_next != RESET_MAP) |=> o_switch_now);
`endif

endmodule
