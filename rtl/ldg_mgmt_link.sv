// Management, link domain

module ldg_mgmt_link
  import ldg_pkg::*;
  import ldg_mgmt_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commit crossing
    input logic i_commit_valid,
    input link_cfg_t i_commit_cfg,
    output logic o_result_valid,
    input logic i_result_ready,
    output logic o_result_refused,
    output logic o_link_alive,

    // Link register crossing
    input logic i_access_valid,
    input access_t i_access,
    output logic o_answer_valid,
    input logic i_answer_ready,
    output answer_t o_answer,

    // IRQ event crossing
    output logic o_event_valid,
    input logic i_event_ready,
    output logic [LINK_IRQ_BITS-1:0] o_events,

    // EDAC counts from the user domain
    input logic i_edac_valid,
    input edac_counts_t i_edac_counts,

    // Active configuration
    output link_cfg_t o_cfg,
    output logic o_cfg_commit,
    input logic i_lanes_done,
    input logic i_lanes_refused,

    // Statistics and status
    input link_events_t i_events,
    input logic i_bc_drop,
    input logic [LANES-1:0][2:0] i_lane_state,
    input logic [LANES-1:0][1:0] i_table_role,
    input logic [LANES-1:0][1:0] i_table_dir,
    input logic [7:0] i_table_interval,
    input logic [LANES-1:0] i_lane_active,
    input logic [LANES-1:0] i_tx_map,
    input logic [LANES-1:0] i_rx_map,
    input logic i_link_up,
    input logic [VCS-1:0] i_isolated,
    input logic i_bc_isolated
);

  // Counters in register order from RX_ERROR[0]
  localparam int COUNTERS = 26;
  localparam int INCREMENT_BITS = 10;
  localparam int COUNT_BITS = 32;
  localparam int LOW_BITS = 12;
  localparam int HIGH_BITS = COUNT_BITS - LOW_BITS;
  localparam int FIRST_COUNTER = (int'(ADDR_RX_ERROR) - int'(ADDR_LINK_BASE)) / 4;
  localparam int RX_ERROR_FIRST = 0;
  localparam int DISCONNECT_FIRST = (int'(ADDR_LANE_DISCONNECT) - int'(ADDR_RX_ERROR)) / 4;
  localparam int RETRY_INDEX = (int'(ADDR_RETRY) - int'(ADDR_RX_ERROR)) / 4;
  localparam int CRC8_INDEX = (int'(ADDR_CRC8_ERR) - int'(ADDR_RX_ERROR)) / 4;
  localparam int CRC16_INDEX = (int'(ADDR_CRC16_ERR) - int'(ADDR_RX_ERROR)) / 4;
  localparam int EDAC_CORRECT_INDEX = (int'(ADDR_EDAC_CORRECT) - int'(ADDR_RX_ERROR)) / 4;
  localparam int EDAC_FAIL_INDEX = (int'(ADDR_EDAC_FAIL) - int'(ADDR_RX_ERROR)) / 4;
  localparam int DROP_TX_INDEX = (int'(ADDR_DROP_TX_RESET) - int'(ADDR_RX_ERROR)) / 4;
  localparam int DROP_RX_INDEX = (int'(ADDR_DROP_RX_RESET) - int'(ADDR_RX_ERROR)) / 4;
  localparam int DROP_CONTINUATION_INDEX = (int'(ADDR_DROP_CONTINUATION) - int'(ADDR_RX_ERROR)) / 4;
  localparam int BCAST_DROP_INDEX = (int'(ADDR_BCAST_DROP) - int'(ADDR_RX_ERROR)) / 4;
  localparam int BABBLE_INDEX = (int'(ADDR_BABBLE) - int'(ADDR_RX_ERROR)) / 4;
  localparam logic [ACCESS_INDEX_BITS-1:0] LINK_STATUS_INDEX =
      ACCESS_INDEX_BITS'((int'(ADDR_LINK_STATUS) - int'(ADDR_LINK_BASE)) / 4);
  localparam logic [ACCESS_INDEX_BITS-1:0] LANE_STATE_INDEX =
      ACCESS_INDEX_BITS'((int'(ADDR_LANE_STATE) - int'(ADDR_LINK_BASE)) / 4);
  localparam logic [ACCESS_INDEX_BITS-1:0] ISOLATION_INDEX =
      ACCESS_INDEX_BITS'((int'(ADDR_ISOLATION) - int'(ADDR_LINK_BASE)) / 4);
  localparam logic [ACCESS_INDEX_BITS-1:0] LANE_TABLE_INDEX =
      ACCESS_INDEX_BITS'((int'(ADDR_LANE_TABLE) - int'(ADDR_LINK_BASE)) / 4);
  localparam logic [ACCESS_INDEX_BITS-1:0] LANE_INTERVAL_INDEX =
      ACCESS_INDEX_BITS'((int'(ADDR_LANE_INTERVAL) - int'(ADDR_LINK_BASE)) / 4);
  localparam link_cfg_t CFG_RESET = cfg_reset(LANES);

  typedef logic [INCREMENT_BITS-1:0] increment_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Configuration
  logic cfg_loaded_r;
  logic waiting_r;
  logic lanes_answer;
  logic result_pending_r;
  logic result_refused_r;
  logic [VCS-1:0] clear_isolation_r;
  logic clear_bcast_r;
  logic link_alive_r;

  // Register access
  logic [ACCESS_INDEX_BITS-1:0] index;
  logic access_write;
  logic counter_hit;
  logic [ACCESS_INDEX_BITS-1:0] counter_index;
  register_t read_data;
  logic answer_pending_r;
  answer_t answer_r;

  // Statistics
  increment_t increment[COUNTERS];
  increment_t increment_r[COUNTERS];
  count_t count_r[COUNTERS];
  logic [COUNTERS-1:0] counter_clear;
  logic [COUNTERS-1:0] clear_r;

  // IRQ events
  logic link_up_r;
  logic [LINK_IRQ_BITS-1:0] event_new;
  logic [LINK_IRQ_BITS-1:0] event_pending_r;

  // Unused event fields of absent lanes and VCs
  logic unused_events;
  assign unused_events = ^{i_events};

  // Active configuration
  // The crossing holds the last bundle, so its register serves as the active
  // configuration once a commit has arrived since the link reset.
  always_comb begin
    o_cfg = (cfg_loaded_r || i_commit_valid) ? i_commit_cfg : CFG_RESET;
    o_cfg.active_lanes = '0;
    o_cfg.clear_isolation = '0;
    o_cfg.clear_isolation[VCS-1:0] = clear_isolation_r;
    o_cfg.clear_bcast_isolation = clear_bcast_r;
  end

  assign o_cfg_commit = i_commit_valid;

  assign lanes_answer = i_lanes_done || i_lanes_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_loaded_r <= 1'b0;
      link_alive_r <= 1'b0;
    end else begin
      link_alive_r <= 1'b1;
      if (i_commit_valid) begin
        cfg_loaded_r <= 1'b1;
      end
    end
  end

  assign o_link_alive = link_alive_r;

  // Wait for the lane set to answer every commit
  // The lane set compares the table with the one in force, which automatic
  // switches change, so only it can tell whether the lanes change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r        <= 1'b0;
      result_pending_r <= 1'b0;
      result_refused_r <= 1'b0;
    end else begin
      if (waiting_r && lanes_answer) begin
        waiting_r        <= 1'b0;
        result_pending_r <= 1'b1;
        result_refused_r <= i_lanes_refused;
      end else begin
        if (i_commit_valid) begin
          waiting_r <= 1'b1;
        end
        if (i_result_ready) begin
          result_pending_r <= 1'b0;
        end
      end
    end
  end

  assign o_result_valid = result_pending_r;
  assign o_result_refused = result_refused_r;

  // Decode the access
  assign index = i_access.index;
  assign access_write = i_access_valid && i_access.write;
  assign counter_index = index - ACCESS_INDEX_BITS'(FIRST_COUNTER);
  assign counter_hit = (index >= ACCESS_INDEX_BITS'(FIRST_COUNTER)) &&
      (counter_index < ACCESS_INDEX_BITS'(COUNTERS));

  // Read link registers
  always_comb begin
    read_data = '0;
    if (index == LINK_STATUS_INDEX) begin
      read_data[LANES-1:0] = i_lane_active;
      read_data[8+:LANES] = i_tx_map;
      read_data[16+:LANES] = i_rx_map;
      read_data[24] = i_link_up;
    end else if (index == LANE_STATE_INDEX) begin
      read_data = 32'(i_lane_state);
    end else if (index == ISOLATION_INDEX) begin
      read_data[VCS-1:0] = i_isolated;
      read_data[8] = i_bc_isolated;
    end else if (index == LANE_TABLE_INDEX) begin
      read_data = {MAX_LANES{4'h3}};
      for (int lane = 0; lane < LANES; lane++) begin
        read_data[4*lane+:4] = {i_table_dir[lane], i_table_role[lane]};
      end
    end else if (index == LANE_INTERVAL_INDEX) begin
      read_data[7:0] = i_table_interval;
    end else if (counter_hit) begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (counter_index == ACCESS_INDEX_BITS'(c)) begin
          read_data = count_r[c];
        end
      end
    end
  end

  // Answer the access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_pending_r <= 1'b0;
      answer_r         <= '0;
    end else if (i_access_valid) begin
      answer_pending_r <= 1'b1;
      answer_r.tag     <= i_access.tag;
      answer_r.data    <= read_data;
    end else if (i_answer_ready) begin
      answer_pending_r <= 1'b0;
    end
  end

  assign o_answer_valid = answer_pending_r;
  assign o_answer = answer_r;

  // Pulse isolation clears for written ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_isolation_r <= '0;
      clear_bcast_r     <= 1'b0;
    end else if (access_write && index == ISOLATION_INDEX) begin
      clear_isolation_r <= i_access.data[VCS-1:0];
      clear_bcast_r     <= i_access.data[8];
    end else begin
      clear_isolation_r <= '0;
      clear_bcast_r     <= 1'b0;
    end
  end

  // Statistics increments
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      increment[c] = '0;
    end
    for (int l = 0; l < LANES; l++) begin
      increment[RX_ERROR_FIRST+l]   = increment_t'(i_events.rx_error[l]);
      increment[DISCONNECT_FIRST+l] = increment_t'(i_events.lane_disconnect[l]);
    end
    increment[RETRY_INDEX] = increment_t'(i_events.retry);
    increment[CRC8_INDEX] = increment_t'(i_events.crc8_error);
    increment[CRC16_INDEX] = increment_t'(i_events.crc16_error);
    increment[EDAC_CORRECT_INDEX] = increment_t'(i_events.edac_correct);
    increment[EDAC_FAIL_INDEX] = increment_t'(i_events.edac_fail);
    if (i_edac_valid) begin
      increment[EDAC_CORRECT_INDEX] = increment[EDAC_CORRECT_INDEX] +
          increment_t'(i_edac_counts.correct);
      increment[EDAC_FAIL_INDEX] = increment[EDAC_FAIL_INDEX] + increment_t'(i_edac_counts.fail);
    end
    increment[DROP_TX_INDEX] = increment_t'(i_events.drop_tx_reset);
    increment[DROP_RX_INDEX] = increment_t'(i_events.drop_rx_reset);
    increment[DROP_CONTINUATION_INDEX] = increment_t'(i_events.drop_continuation);
    increment[BCAST_DROP_INDEX] = increment_t'(i_bc_drop);
    increment[BABBLE_INDEX] = increment_t'(i_events.bcast_isolated);
    for (int v = 0; v < VCS; v++) begin
      increment[BABBLE_INDEX] = increment[BABBLE_INDEX] + increment_t'(i_events.babble_isolated[v]);
    end
  end

  // Register the increments and clears together
  // Both move by one cycle, so an event in the clearing cycle still counts after the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
      for (int c = 0; c < COUNTERS; c++) begin
        increment_r[c] <= '0;
      end
    end else begin
      clear_r <= counter_clear;
      for (int c = 0; c < COUNTERS; c++) begin
        increment_r[c] <= increment[c];
      end
    end
  end

  // Saturating counters, cleared by any write
  // The low part adds the increment while the high part is incremented beside it, and
  // the low carry picks one of the two.
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    count_t base;
    logic [LOW_BITS:0] low_sum;
    logic [HIGH_BITS-1:0] high;
    logic [HIGH_BITS-1:0] high_next;
    logic saturate;

    assign counter_clear[c] = access_write && counter_hit && counter_index == ACCESS_INDEX_BITS'(c);

    assign base = clear_r[c] ? '0 : count_r[c];
    assign low_sum = {1'b0, base[LOW_BITS-1:0]} + (LOW_BITS + 1)'(increment_r[c]);
    assign high = base[COUNT_BITS-1:LOW_BITS];
    assign high_next = low_sum[LOW_BITS] ? high + 1'b1 : high;
    assign saturate = low_sum[LOW_BITS] && (&high);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
      end else begin
        count_r[c] <= saturate ? '1 : {high_next, low_sum[LOW_BITS-1:0]};
      end
    end
  end

  // Collect IRQ events until the crossing takes them
  always_comb begin
    event_new = '0;
    event_new[IRQ_LANE_DISCONNECT-LINK_IRQ_FIRST] = |i_events.lane_disconnect[LANES-1:0];
    event_new[IRQ_LINK_UP-LINK_IRQ_FIRST] = i_link_up && !link_up_r;
    event_new[IRQ_LINK_DOWN-LINK_IRQ_FIRST] = !i_link_up && link_up_r;
    event_new[IRQ_EDAC_FAIL-LINK_IRQ_FIRST] = (i_events.edac_fail != '0);
    event_new[IRQ_BABBLE-LINK_IRQ_FIRST] = (|i_events.babble_isolated[VCS-1:0]) ||
        i_events.bcast_isolated;
    event_new[IRQ_BCAST_DROP-LINK_IRQ_FIRST] = i_bc_drop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r       <= 1'b0;
      event_pending_r <= '0;
    end else begin
      link_up_r <= i_link_up;
      if (o_event_valid && i_event_ready) begin
        event_pending_r <= event_new;
      end else begin
        event_pending_r <= event_pending_r | event_new;
      end
    end
  end

  assign o_event_valid = |event_pending_r;
  assign o_events = event_pending_r;

`ifndef SYNTHESIS
  // Clears last one cycle
  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|clear_isolation_r || clear_bcast_r) |=> !(|clear_isolation_r || clear_bcast_r) ||
      $past(
      access_write
  ))
  else $error("isolation clear held longer than one cycle");

  // Every lane set answer belongs to a commit
  a_answer_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lanes_answer |-> waiting_r)
  else $error("lane set answered with no commit waiting");

  // Lane set never answers done and refused at once
  a_waiting_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r |-> !(i_lanes_done && i_lanes_refused))
  else $error("lane set answered done and refused at once");

  // Counters never go down except by a clear
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter_check
    count_t count_previous_r;
    logic   cleared_r;

    always_ff @(posedge i_clk) begin
      count_previous_r <= count_r[c];
      cleared_r <= clear_r[c] || !i_rst_n;
    end

    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cleared_r || count_r[c] >= count_previous_r)
    else $error("counter %0d went down without a clear", c);
  end
`endif

endmodule
