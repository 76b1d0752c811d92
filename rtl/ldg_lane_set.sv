// Lane set control

module ldg_lane_set
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [LANES-1:0][1:0] i_cfg_role,
    input logic [LANES-1:0][1:0] i_cfg_dir,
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
    input logic [LANES-1:0] i_tx_map,
    output logic [LANES-1:0] o_tx_map_next,
    output logic o_switch_now,
    output logic [LANES-1:0] o_hot_map,
    output logic [LANES-1:0] o_rx_set,
    output logic [3:0] o_tag,

    // Link state
    output logic o_link_up,
    output logic o_replay_hold,
    output logic o_auto_switched,
    output logic [5:0] o_frame_limit_rows,

    // LSET words
    output logic o_lset_valid,
    input logic i_lset_ready,
    output logic [2:0][WORD_BITS-1:0] o_lset_words,
    input logic i_lset_valid,
    input logic [2:0][WORD_BITS-1:0] i_lset_words
);

  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int LIMIT_BITS = 6;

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

  logic [LANES-1:0][1:0] role_r;
  logic [LANES-1:0][1:0] dir_r;
  logic [LANES-1:0] role_active;
  logic [LANES-1:0] role_hot;
  logic [LANES-1:0] sends;
  logic [LANES-1:0] receives;
  logic table_same;
  logic commit_done_r;
  logic commit_refused_r;
  logic link_up_r;
  logic [LIMIT_BITS-1:0] limit_rows_r;
  logic [COUNT_BITS-1:0] tx_count;

  // Committed table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        role_r[lane] <= ROLE_ACTIVE;
        dir_r[lane]  <= DIR_BOTH;
      end
    end
  end

  // Decode roles and directions
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      role_active[lane] = role_r[lane] == ROLE_ACTIVE;
      role_hot[lane] = role_r[lane] == ROLE_HOT;
      sends[lane] = (dir_r[lane] == DIR_BOTH) || (dir_r[lane] == DIR_OUT);
      receives[lane] = (dir_r[lane] == DIR_BOTH) || (dir_r[lane] == DIR_IN);
    end
  end

  // Answer a commit
  // A commit that changes the table is refused, because changing it needs the LSET
  // agreement of the far end.
  assign table_same = (i_cfg_role == role_r) && (i_cfg_dir == dir_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_done_r    <= 1'b0;
      commit_refused_r <= 1'b0;
    end else begin
      commit_done_r    <= i_commit && table_same;
      commit_refused_r <= i_commit && !table_same;
    end
  end

  // Count transmitting lanes
  always_comb begin
    tx_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      tx_count = tx_count + COUNT_BITS'(i_tx_map[lane]);
    end
  end

  // Link up and frame limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r    <= 1'b0;
      limit_rows_r <= '0;
    end else begin
      link_up_r <= (i_tx_map != '0) && ((i_tx_map & ~i_lane_active) == '0) &&
          ((o_rx_set & role_active & ~i_deskewed) == '0);
      limit_rows_r <= LIMIT_ROWS[tx_count];
    end
  end

  assign o_lane_role        = role_r;
  assign o_tx_map_next      = role_active & sends;
  assign o_hot_map          = role_hot & i_lane_active;
  assign o_rx_set           = (role_active | role_hot) & receives;
  assign o_switch_now       = 1'b0;
  assign o_tag              = '0;
  assign o_commit_done      = commit_done_r;
  assign o_commit_refused   = commit_refused_r;
  assign o_link_up          = link_up_r;
  assign o_replay_hold      = 1'b0;
  assign o_auto_switched    = 1'b0;
  assign o_frame_limit_rows = limit_rows_r;
  assign o_lset_valid       = 1'b0;
  assign o_lset_words       = '0;

  // Inputs of the LSET handshake, which this static table does not use
  logic unused_handshake;
  assign unused_handshake = ^{i_cfg_master, i_rx_map, i_rx_align_seen, i_rx_align_tag,
      i_align_sent, i_lset_ready, i_lset_valid, i_lset_words};

`ifndef SYNTHESIS
  // Assertions
  a_commit_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit_done && o_commit_refused));

  a_limit_whole_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_frame_limit_rows) * LANES <= FRAME_WORDS);
`endif

endmodule
