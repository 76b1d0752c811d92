// Multi-lane transmitter

module ldg_mlane_tx
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LANES-1:0] i_lane_active,

    // Lane map
    output logic [LANES-1:0] o_tx_map,
    input logic [LANES-1:0] i_tx_map_next,
    input logic i_switch_now,
    input logic [LANES-1:0] i_hot_map,
    input logic [7:0] i_align_interval,
    input logic [3:0] i_tag,

    // Word groups from the retry layer
    input logic i_grp_flush,
    input logic i_grp_valid,
    output logic o_grp_ready,
    input logic [$clog2(LANES+3)-1:0] i_grp_count,
    input logic [LANES+1:0][WORD_BITS-1:0] i_grp_words,
    input logic [LANES+1:0] i_grp_control,
    input logic [1:0] i_grp_mode,

    // Lanes
    output logic [LANES-1:0][WORD_BITS-1:0] o_lane_word,
    output logic [LANES-1:0][BYTES_PER_WORD-1:0] o_lane_k,
    output logic o_align_sent
);

  localparam int GROUP_WORDS = LANES + 2;
  localparam int GROUP_COUNT_BITS = $clog2(GROUP_WORDS + 1);
  localparam int INDEX_BITS = $clog2(LANES + 1);
  // Two groups deep, so a full row is ready every cycle while the producer keeps up
  localparam int DEPTH = 1 << $clog2(2 * GROUP_WORDS);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);

  // Take a shorter ALIGN interval as 40 rows here as well as in the register, because closer
  // pairs would let a lane that joins a running set lock onto the wrong pair
  localparam logic [7:0] ALIGN_INTERVAL_MIN = 8'd40;

  // Entry kinds, stripe words below the replicated rows
  typedef enum logic [1:0] {
    ENTRY_DATA    = 2'd0,
    ENTRY_CONTROL = 2'd1,
    ENTRY_MAP_ROW = 2'd2,
    ENTRY_SET_ROW = 2'd3
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    word_t word;
  } entry_t;

  localparam int ENTRY_BITS = $bits(entry_t);

  typedef enum logic {
    ROW_DATA = 1'b0,
    ROW_ALIGN_SECOND = 1'b1
  } row_state_e;

  // Gearbox
  logic [GROUP_COUNT_BITS-1:0] push_count;
  entry_t [GROUP_WORDS-1:0] push_entries;
  logic [INDEX_BITS-1:0] pop_count;
  entry_t [LANES-1:0] head_entries;
  logic [COUNT_BITS-1:0] fifo_count;

  // Map and row state
  logic [LANES-1:0] map_r;
  logic [LANES-1:0][INDEX_BITS-1:0] slot_r;
  logic [INDEX_BITS-1:0] width_r;
  logic [LANES-1:0][INDEX_BITS-1:0] next_slot;
  logic [INDEX_BITS-1:0] next_width;
  row_state_e row_state_r;
  logic [7:0] interval_count_r;
  logic [7:0] align_interval;
  logic switch_pending_r;
  logic grp_ready_r;
  logic grp_take;
  logic align_start;
  logic [LANES-1:0] align_lanes;

  // Row words
  logic [LANES-1:0][WORD_BITS-1:0] lane_word_nxt;
  logic [LANES-1:0][BYTES_PER_WORD-1:0] lane_k_nxt;
  logic [LANES-1:0][WORD_BITS-1:0] lane_word_r;
  logic [LANES-1:0][BYTES_PER_WORD-1:0] lane_k_r;
  logic align_sent_r;
  logic [INDEX_BITS-1:0] stripe_run;

  // Frame words queued ahead of a replay
  logic [COUNT_BITS-1:0] stale_r;
  logic stale_held_r;
  logic [COUNT_BITS-1:0] stale_popped;
  logic [LANES-1:0] stale_frame;
  logic [INDEX_BITS-1:0] discard_run;

  // Control words that would repeat on their lane
  logic [LANES-1:0] stripe_repeat;
  logic [LANES-1:0] slot_repeat;
  logic [LANES-1:0] row_targets;
  logic row_repeat;

  // Accept a group
  assign grp_take = i_grp_valid && grp_ready_r;

  always_comb begin
    push_count   = '0;
    push_entries = '0;
    if (grp_take) begin
      if (i_grp_mode == 2'd0) begin
        push_count = i_grp_count;
        for (int slot = 0; slot < GROUP_WORDS; slot++) begin
          push_entries[slot].kind = i_grp_control[slot] ? ENTRY_CONTROL : ENTRY_DATA;
          push_entries[slot].word = i_grp_words[slot];
        end
      end else begin
        push_count = GROUP_COUNT_BITS'(1);
        push_entries[0].kind = (i_grp_mode == 2'd1) ? ENTRY_MAP_ROW : ENTRY_SET_ROW;
        push_entries[0].word = i_grp_words[0];
      end
    end
  end

  ldg_mlane_gearbox #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(DEPTH),
      .IN_WORDS(GROUP_WORDS),
      .OUT_WORDS(LANES)
  ) u_gearbox (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_count(push_count),
      .i_push_words(push_entries),
      .i_pop_count(pop_count),
      .o_head_words(head_entries),
      .o_count(fifo_count)
  );

  // Ready when a whole group fits after this cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_ready_r <= 1'b0;
    end else begin
      grp_ready_r <= (32'(fifo_count) + 32'(push_count) - 32'(pop_count) + GROUP_WORDS) <= DEPTH;
    end
  end

  assign o_grp_ready = grp_ready_r;

  // Drop the frame words queued before a replay
  // A NACK cuts the frame in progress, so the frame words waiting here would only delay the
  // replay, by up to a gearbox of words at one active lane. They are popped up to LANES a cycle
  // and never sent, and control words among them still go out in order.
  function automatic logic frame_entry(entry_t entry);
    return (entry.kind == ENTRY_DATA) || ((entry.kind == ENTRY_CONTROL) &&
        ((entry.word[7:0] == CODE_SOF) || (entry.word[7:0] == CODE_END)));
  endfunction

  always_comb begin
    logic open;
    discard_run = '0;
    open = 1'b1;
    for (int slot = 0; slot < LANES; slot++) begin
      stale_frame[slot] = (32'(slot) < 32'(fifo_count)) && (32'(slot) < 32'(stale_r)) &&
          frame_entry(head_entries[slot]);
      if (open && stale_frame[slot]) begin
        discard_run = INDEX_BITS'(slot + 1);
      end else begin
        open = 1'b0;
      end
    end
  end

  // Count down the words queued before the flush, and the group that waited in front of it
  assign stale_popped = (COUNT_BITS'(pop_count) < stale_r) ? COUNT_BITS'(pop_count) : stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
      stale_held_r <= 1'b0;
    end else if (i_grp_flush) begin
      stale_r <= COUNT_BITS'(fifo_count + COUNT_BITS'(push_count) - COUNT_BITS'(pop_count));
      stale_held_r <= i_grp_valid && !grp_take;
    end else begin
      stale_r <= stale_r - stale_popped +
          ((stale_held_r && grp_take) ? COUNT_BITS'(push_count) : '0);
      if (grp_take) begin
        stale_held_r <= 1'b0;
      end
    end
  end

  // Slot of each lane in the next map
  always_comb begin
    next_width = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      next_slot[lane] = next_width;
      next_width = next_width + INDEX_BITS'(i_tx_map_next[lane]);
    end
  end

  // Find control words that equal the last word of their lane
  // The far end takes such a repeat as a stuck lane's copy, so the word waits a
  // row. IDLE and ALIGN may repeat and are left alone.
  function automatic logic may_repeat(logic [7:0] code);
    return (code == K28_5) || (code == K28_1);
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stripe_repeat[lane] = map_r[lane] && (lane_k_r[lane] == K_CONTROL) &&
          (head_entries[slot_r[lane]].kind == ENTRY_CONTROL) &&
          !may_repeat(head_entries[slot_r[lane]].word[7:0]) &&
          (head_entries[slot_r[lane]].word == lane_word_r[lane]);
    end
    for (int slot = 0; slot < LANES; slot++) begin
      slot_repeat[slot] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (stripe_repeat[lane] && (slot_r[lane] == INDEX_BITS'(slot))) begin
          slot_repeat[slot] = 1'b1;
        end
      end
    end
  end

  assign row_targets = map_r | ((head_entries[0].kind == ENTRY_SET_ROW) ? i_hot_map : '0);

  always_comb begin
    row_repeat = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (row_targets[lane] && (lane_k_r[lane] == K_CONTROL) &&
          (lane_word_r[lane] == head_entries[0].word) && !may_repeat(
              head_entries[0].word[7:0]
          )) begin
        row_repeat = 1'b1;
      end
    end
  end

  // Leading stripe words that fit the row
  always_comb begin
    logic open;
    stripe_run = '0;
    open = 1'b1;
    for (int slot = 0; slot < LANES; slot++) begin
      if (open && (32'(slot) < 32'(fifo_count)) && (INDEX_BITS'(slot) < width_r) &&
          !head_entries[slot].kind[1] && !slot_repeat[slot] && !stale_frame[slot]) begin
        stripe_run = INDEX_BITS'(slot + 1);
      end else begin
        open = 1'b0;
      end
    end
  end

  // ALIGN pair is due
  // A switching pair sent right after another pair makes one ALIGN run with it. The far end
  // counts from the start of a run, so the rows of the second pair count toward the interval,
  // and the next run starts ALIGN_INTERVAL + 2 rows after this one as usual.
  assign align_interval = (i_align_interval < ALIGN_INTERVAL_MIN) ? ALIGN_INTERVAL_MIN :
      i_align_interval;
  assign align_start = (row_state_r == ROW_DATA) &&
      ((interval_count_r >= align_interval) || switch_pending_r || i_switch_now);
  assign align_lanes = i_lane_active | map_r | i_hot_map;

  // Build the next lane row
  always_comb begin
    pop_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_word_nxt[lane] = WORD_IDLE;
      lane_k_nxt[lane] = K_CONTROL;
    end

    if (align_start) begin
      pop_count = discard_run;
      for (int lane = 0; lane < LANES; lane++) begin
        if (align_lanes[lane] || i_tx_map_next[lane]) begin
          lane_word_nxt[lane] = make_align(MAX_LANES'(i_tx_map_next), 1'b0, i_tag);
        end
      end
    end else if (row_state_r == ROW_ALIGN_SECOND) begin
      pop_count = discard_run;
      for (int lane = 0; lane < LANES; lane++) begin
        if (align_lanes[lane]) begin
          lane_word_nxt[lane] = make_align(MAX_LANES'(map_r), 1'b1, i_tag);
        end
      end
    end else if (discard_run != '0) begin
      pop_count = discard_run;
    end else if ((fifo_count != '0) && head_entries[0].kind[1]) begin
      // Replicated word on its own row, after a row of IDLE if it would repeat
      if (!row_repeat) begin
        pop_count = INDEX_BITS'(1);
        for (int lane = 0; lane < LANES; lane++) begin
          if (row_targets[lane]) begin
            lane_word_nxt[lane] = head_entries[0].word;
          end
        end
      end
    end else begin
      pop_count = stripe_run;
      for (int lane = 0; lane < LANES; lane++) begin
        if (map_r[lane] && (slot_r[lane] < stripe_run)) begin
          lane_word_nxt[lane] = head_entries[slot_r[lane]].word;
          lane_k_nxt[lane] = (head_entries[slot_r[lane]].kind == ENTRY_CONTROL) ? K_CONTROL : K_DATA;
        end
      end
    end
  end

  // Row state and map in force
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r            <= '1;
      width_r          <= INDEX_BITS'(LANES);
      row_state_r      <= ROW_DATA;
      interval_count_r <= '1;
      switch_pending_r <= 1'b0;
      align_sent_r     <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        slot_r[lane] <= INDEX_BITS'(lane);
      end
    end else begin
      align_sent_r <= (row_state_r == ROW_ALIGN_SECOND);
      if (align_start) begin
        map_r            <= i_tx_map_next;
        slot_r           <= next_slot;
        width_r          <= next_width;
        row_state_r      <= ROW_ALIGN_SECOND;
        interval_count_r <= align_sent_r ? (interval_count_r + 8'd2) : '0;
        switch_pending_r <= 1'b0;
      end else begin
        if (row_state_r == ROW_ALIGN_SECOND) begin
          row_state_r <= ROW_DATA;
        end else if (interval_count_r != '1) begin
          interval_count_r <= interval_count_r + 8'd1;
        end
        if (i_switch_now) begin
          switch_pending_r <= 1'b1;
        end
      end
    end
  end

  // Lane outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_word_r[lane] <= WORD_IDLE;
        lane_k_r[lane]    <= K_CONTROL;
      end
    end else begin
      lane_word_r <= lane_word_nxt;
      lane_k_r    <= lane_k_nxt;
    end
  end

  assign o_lane_word  = lane_word_r;
  assign o_lane_k     = lane_k_r;
  assign o_tx_map     = map_r;
  assign o_align_sent = align_sent_r;

`ifndef SYNTHESIS
  // Assertions
  a_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_valid |-> (i_grp_mode != 2'd3));

  // The count port is exactly wide enough when LANES is 1
  /* verilator lint_off CMPCONST */
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid |-> (32'(i_grp_count) <= GROUP_WORDS));
  /* verilator lint_on CMPCONST */

  a_single_word_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid && (i_grp_mode != 2'd0) |-> (i_grp_count == GROUP_COUNT_BITS'(1)));

  a_group_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid && !o_grp_ready |=> i_grp_valid);

  a_stale_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r <= fifo_count);

  a_pair_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_start |=> (row_state_r == ROW_ALIGN_SECOND) ##1 o_align_sent);

  // No lane sends a control word other than IDLE and ALIGN twice in a row
  for (genvar lane = 0; lane < LANES; lane++) begin : g_no_repeat
    a_no_repeat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (lane_k_nxt[lane] == K_CONTROL) && (lane_word_nxt[lane][7:0] != K28_5) &&
        (lane_word_nxt[lane][7:0] != K28_1) |-> (lane_word_nxt[lane] != lane_word_r[lane]) ||
        (lane_k_r[lane] != K_CONTROL));
  end
`endif

endmodule
