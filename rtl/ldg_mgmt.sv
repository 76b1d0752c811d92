// Management unit

module ldg_mgmt
  import ldg_pkg::*;
  import ldg_mgmt_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 16,
    parameter int TX_FRAMES = 4
) (
    input logic i_user_clk,
    input logic i_user_rst_n,
    input logic i_link_clk,
    input logic i_link_rst_n,

    // APB4 and interrupt
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [11:0] i_apb_paddr,
    input logic [31:0] i_apb_pwdata,
    input logic [3:0] i_apb_pstrb,
    input logic [2:0] i_apb_pprot,
    output logic o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic o_apb_pslverr,
    output logic o_irq,

    // User-domain EDAC counts
    input logic [1:0] i_user_edac_correct,
    input logic [1:0] i_user_edac_fail,

    // Link-side configuration
    output link_cfg_t o_cfg,
    output logic o_cfg_commit,
    input logic i_lanes_done,
    input logic i_lanes_refused,

    // Link-side statistics and status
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

  localparam int CFG_BITS = $bits(link_cfg_t);
  localparam int ACCESS_BITS = $bits(access_t);
  localparam int ANSWER_BITS = $bits(answer_t);
  localparam int EDAC_BITS = $bits(edac_counts_t);

  // Commit
  logic user_commit_valid;
  logic user_commit_ready;
  link_cfg_t user_commit_cfg;
  logic link_commit_valid;
  link_cfg_t link_commit_cfg;
  logic link_result_valid;
  logic link_result_ready;
  logic link_result_refused;
  logic user_result_valid;
  logic user_result_refused;
  logic link_alive;
  logic user_link_alive;

  // Link register access
  logic user_access_valid;
  logic user_access_ready;
  access_t user_access;
  logic link_access_valid;
  access_t link_access;
  logic link_answer_valid;
  logic link_answer_ready;
  answer_t link_answer;
  logic user_answer_valid;
  answer_t user_answer;

  // IRQ events
  logic link_event_valid;
  logic link_event_ready;
  logic [LINK_IRQ_BITS-1:0] link_events;
  logic user_event_valid;
  logic [LINK_IRQ_BITS-1:0] user_events;

  // EDAC counts
  logic user_edac_valid;
  logic user_edac_ready;
  edac_counts_t user_edac_counts;
  logic link_edac_valid;
  edac_counts_t link_edac_counts;

  // User-domain registers
  ldg_mgmt_regs #(
      .LANES(LANES),
      .VCS(VCS),
      .RX_FRAMES(RX_FRAMES),
      .TX_FRAMES(TX_FRAMES)
  ) u_regs (
      .i_clk(i_user_clk),
      .i_rst_n(i_user_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_pready(o_apb_pready),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq(o_irq),
      .i_user_edac_correct(i_user_edac_correct),
      .i_user_edac_fail(i_user_edac_fail),
      .o_commit_valid(user_commit_valid),
      .i_commit_ready(user_commit_ready),
      .o_commit_cfg(user_commit_cfg),
      .i_result_valid(user_result_valid),
      .i_result_refused(user_result_refused),
      .i_link_alive(user_link_alive),
      .o_access_valid(user_access_valid),
      .i_access_ready(user_access_ready),
      .o_access(user_access),
      .i_answer_valid(user_answer_valid),
      .i_answer(user_answer),
      .i_event_valid(user_event_valid),
      .i_events(user_events),
      .o_edac_valid(user_edac_valid),
      .i_edac_ready(user_edac_ready),
      .o_edac_counts(user_edac_counts)
  );

  // Link-domain registers and statistics
  ldg_mgmt_link #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_link (
      .i_clk(i_link_clk),
      .i_rst_n(i_link_rst_n),
      .i_commit_valid(link_commit_valid),
      .i_commit_cfg(link_commit_cfg),
      .o_result_valid(link_result_valid),
      .i_result_ready(link_result_ready),
      .o_result_refused(link_result_refused),
      .o_link_alive(link_alive),
      .i_access_valid(link_access_valid),
      .i_access(link_access),
      .o_answer_valid(link_answer_valid),
      .i_answer_ready(link_answer_ready),
      .o_answer(link_answer),
      .o_event_valid(link_event_valid),
      .i_event_ready(link_event_ready),
      .o_events(link_events),
      .i_edac_valid(link_edac_valid),
      .i_edac_counts(link_edac_counts),
      .o_cfg(o_cfg),
      .o_cfg_commit(o_cfg_commit),
      .i_lanes_done(i_lanes_done),
      .i_lanes_refused(i_lanes_refused),
      .i_events(i_events),
      .i_bc_drop(i_bc_drop),
      .i_lane_state(i_lane_state),
      .i_table_role(i_table_role),
      .i_table_dir(i_table_dir),
      .i_table_interval(i_table_interval),
      .i_lane_active(i_lane_active),
      .i_tx_map(i_tx_map),
      .i_rx_map(i_rx_map),
      .i_link_up(i_link_up),
      .i_isolated(i_isolated),
      .i_bc_isolated(i_bc_isolated)
  );

  // Commit bundle to the link side
  ldg_cdc_bundle #(
      .WIDTH(CFG_BITS)
  ) u_commit_cdc (
      .i_src_clk  (i_user_clk),
      .i_src_rst_n(i_user_rst_n),
      .i_src_valid(user_commit_valid),
      .o_src_ready(user_commit_ready),
      .i_src_data (user_commit_cfg),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(link_commit_valid),
      .o_dst_data (link_commit_cfg)
  );

  // Commit result back
  ldg_cdc_bundle #(
      .WIDTH(1)
  ) u_result_cdc (
      .i_src_clk  (i_link_clk),
      .i_src_rst_n(i_link_rst_n),
      .i_src_valid(link_result_valid),
      .o_src_ready(link_result_ready),
      .i_src_data (link_result_refused),
      .i_dst_clk  (i_user_clk),
      .i_dst_rst_n(i_user_rst_n),
      .o_dst_valid(user_result_valid),
      .o_dst_data (user_result_refused)
  );

  // Link side seen out of reset
  // Resets to "alive" so that a commit in the first cycles after a user reset
  // is not refused before the synchronizer has filled.
  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_alive_sync (
      .i_clk  (i_user_clk),
      .i_rst_n(i_user_rst_n),
      .i_data (link_alive),
      .o_data (user_link_alive)
  );

  // Link register request
  ldg_cdc_bundle #(
      .WIDTH(ACCESS_BITS)
  ) u_access_cdc (
      .i_src_clk  (i_user_clk),
      .i_src_rst_n(i_user_rst_n),
      .i_src_valid(user_access_valid),
      .o_src_ready(user_access_ready),
      .i_src_data (user_access),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(link_access_valid),
      .o_dst_data (link_access)
  );

  // Link register answer
  ldg_cdc_bundle #(
      .WIDTH(ANSWER_BITS)
  ) u_answer_cdc (
      .i_src_clk  (i_link_clk),
      .i_src_rst_n(i_link_rst_n),
      .i_src_valid(link_answer_valid),
      .o_src_ready(link_answer_ready),
      .i_src_data (link_answer),
      .i_dst_clk  (i_user_clk),
      .i_dst_rst_n(i_user_rst_n),
      .o_dst_valid(user_answer_valid),
      .o_dst_data (user_answer)
  );

  // IRQ events
  ldg_cdc_bundle #(
      .WIDTH(LINK_IRQ_BITS)
  ) u_event_cdc (
      .i_src_clk  (i_link_clk),
      .i_src_rst_n(i_link_rst_n),
      .i_src_valid(link_event_valid),
      .o_src_ready(link_event_ready),
      .i_src_data (link_events),
      .i_dst_clk  (i_user_clk),
      .i_dst_rst_n(i_user_rst_n),
      .o_dst_valid(user_event_valid),
      .o_dst_data (user_events)
  );

  // EDAC counts
  ldg_cdc_bundle #(
      .WIDTH(EDAC_BITS)
  ) u_edac_cdc (
      .i_src_clk  (i_user_clk),
      .i_src_rst_n(i_user_rst_n),
      .i_src_valid(user_edac_valid),
      .o_src_ready(user_edac_ready),
      .i_src_data (user_edac_counts),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(link_edac_valid),
      .o_dst_data (link_edac_counts)
  );

endmodule
