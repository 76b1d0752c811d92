// Ledger-MLI top level

module ldg_top
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 16,
    parameter int TX_FRAMES = 4
) (
    input logic i_link_clk,
    input logic i_link_rst_n,
    input logic i_user_clk,
    input logic i_user_rst_n,

    // PHY
    output logic [LANES-1:0][WORD_BITS-1:0] o_phy_tx_data,
    output logic [LANES-1:0][BYTES_PER_WORD-1:0] o_phy_tx_k,
    output logic [LANES-1:0] o_phy_tx_quiet,
    output logic [LANES-1:0] o_phy_pd,
    input logic [LANES-1:0][WORD_BITS-1:0] i_phy_rx_data,
    input logic [LANES-1:0][BYTES_PER_WORD-1:0] i_phy_rx_k,
    input logic [LANES-1:0][BYTES_PER_WORD-1:0] i_phy_rx_cv,
    input logic [LANES-1:0] i_phy_rx_lol,

    // Transmit AXI4-Stream
    input logic [VCS-1:0] i_tx_tvalid,
    output logic [VCS-1:0] o_tx_tready,
    input logic [VCS-1:0][LANES*WORD_BITS-1:0] i_tx_tdata,
    input logic [VCS-1:0][LANES*BYTES_PER_WORD-1:0] i_tx_tkeep,
    input logic [VCS-1:0] i_tx_tlast,
    input logic [VCS-1:0] i_tx_tuser,

    // Receive AXI4-Stream
    output logic [VCS-1:0] o_rx_tvalid,
    input logic [VCS-1:0] i_rx_tready,
    output logic [VCS-1:0][LANES*WORD_BITS-1:0] o_rx_tdata,
    output logic [VCS-1:0][LANES*BYTES_PER_WORD-1:0] o_rx_tkeep,
    output logic [VCS-1:0] o_rx_tlast,
    output logic [VCS-1:0] o_rx_tuser,

    // Broadcast
    input logic i_bc_tx_valid,
    output logic o_bc_tx_ready,
    input logic [BCAST_CHANNEL_BITS-1:0] i_bc_tx_channel,
    input logic [BCAST_DATA_BITS-1:0] i_bc_tx_data,
    output logic o_bc_rx_valid,
    input logic i_bc_rx_ready,
    output logic [BCAST_CHANNEL_BITS-1:0] o_bc_rx_channel,
    output logic [BCAST_DATA_BITS-1:0] o_bc_rx_data,

    // APB4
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

    output logic o_irq
);

  localparam int GROUP_WORDS = LANES + 2;
  localparam int GROUP_COUNT_BITS = $clog2(GROUP_WORDS + 1);
  localparam int ROW_COUNT_BITS = $clog2(LANES + 1);
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);

  // Link-side configuration
  link_cfg_t cfg;
  logic cfg_commit;
  logic cfg_lanes_done;
  logic cfg_lanes_refused;

  // Lane layer
  logic [LANES-1:0][WORD_BITS-1:0] lane_tx_word;
  logic [LANES-1:0][BYTES_PER_WORD-1:0] lane_tx_k;
  logic [LANES-1:0] lane_rx_valid;
  logic [LANES-1:0][WORD_BITS-1:0] lane_rx_word;
  logic [LANES-1:0][BYTES_PER_WORD-1:0] lane_rx_k;
  logic [LANES-1:0] lane_rx_damaged;
  logic [LANES-1:0][2:0] lane_state;
  logic [LANES-1:0] lane_active;
  logic [LANES-1:0] lane_far_reset;
  logic [LANES-1:0] lane_rx_error;
  logic [LANES-1:0] lane_disconnect;
  logic [LANES-1:0][1:0] lane_role;
  logic [LANES-1:0][1:0] lane_dir;
  logic [LANES-1:0][1:0] table_role;
  logic [LANES-1:0][1:0] table_dir;
  logic [7:0] table_interval;

  // Lane set
  logic [LANES-1:0] tx_map;
  logic [LANES-1:0] hot_map;
  logic [LANES-1:0] rx_set;
  logic [3:0] lane_tag;
  logic [7:0] tx_interval;
  logic switch_now;
  logic [LANES-1:0] tx_map_next;
  logic align_sent;
  logic [LANES-1:0] deskewed;
  logic [LANES-1:0] rx_map;
  logic rx_align_seen;
  logic [3:0] rx_align_tag;
  logic [LANES-1:0] deskew_error;
  logic link_up;
  logic lset_up;
  logic replay_hold;
  logic auto_switched;
  logic lset_tx_valid;
  logic lset_tx_ready;
  logic [LSET_WORDS-1:0][WORD_BITS-1:0] lset_tx_words;
  logic lset_rx_valid;
  logic [LSET_WORDS-1:0][WORD_BITS-1:0] lset_rx_words;

  // Link transmit to multi-lane
  logic grp_flush;
  logic grp_valid;
  logic grp_ready;
  logic [GROUP_COUNT_BITS-1:0] grp_count;
  logic [GROUP_WORDS-1:0][WORD_BITS-1:0] grp_words;
  logic [GROUP_WORDS-1:0] grp_control;
  logic [1:0] grp_mode;

  // Multi-lane to link receive
  logic row_valid;
  logic row_sof_valid;
  logic [WORD_BITS-1:0] row_sof;
  logic [ROW_COUNT_BITS-1:0] row_count;
  logic [LANES-1:0][WORD_BITS-1:0] row_data;
  logic row_end_valid;
  logic [WORD_BITS-1:0] row_end;
  logic row_damaged;
  ack_t rx_ack;
  nack_t rx_nack;
  fct_t [VCS-1:0] rx_fct;
  logic [3:0] rx_crc8_errors;

  // Link receive to link transmit
  logic ack_request;
  logic ack_taken;
  seq_t ack_seq;
  logic nack_request;
  logic nack_taken;
  seq_t nack_seq;
  recovery_t nack_recovery;
  logic fct_request;
  logic fct_taken;
  vc_t fct_vc;
  credit_t fct_limit;

  // Link state
  logic link_reset;
  logic [LANES-1:0] lane_receiving;
  logic [5:0] frame_limit_rows;
  logic take_hold;
  logic tx_queued;

  // Scheduler
  logic [VCS-1:0] vc_ready;
  logic [VCS-1:0] credit_ok;
  logic pick_valid;
  logic pick_bcast;
  vc_t pick_vc;
  logic pick_take;
  logic sent_valid;
  logic sent_bcast;
  vc_t sent_vc;
  logic [6:0] sent_words;
  logic [VCS-1:0] isolated;
  logic bc_isolated;
  logic [VCS-1:0] babble_event;
  logic bc_babble_event;

  // Transmit buffer link side
  logic txb_rd_en;
  vc_t txb_rd_vc;
  logic txb_rd_last_ahead;
  logic txb_rd_valid;
  logic [LANES-1:0][WORD_BITS-1:0] txb_rd_data;
  logic txb_rd_last;
  logic [ROW_BYTES_BITS-1:0] txb_rd_bytes;
  logic txb_rd_user_error;
  logic txb_rd_corrected;
  logic txb_rd_fail;
  logic txb_rd_held_end;
  logic [VCS-1:0][DROP_COUNT_BITS-1:0] txb_ends_acked;
  logic [VCS-1:0] txb_drop_event;

  // Receive buffer link side
  logic rxb_wr_valid;
  vc_t rxb_wr_vc;
  logic [LANES-1:0][WORD_BITS-1:0] rxb_wr_data;
  logic rxb_wr_last;
  logic [ROW_BYTES_BITS-1:0] rxb_wr_bytes;
  logic rxb_wr_error;
  logic rxb_commit;
  logic rxb_rewind;
  vc_t rxb_frame_vc;
  logic rxb_free_valid;
  vc_t rxb_free_vc;
  logic [5:0] rxb_free_rows;
  credit_t [VCS-1:0] rxb_credit_limit;
  logic [VCS-1:0] rxb_emptied;
  logic [1:0] rxb_edac_correct;
  logic [1:0] rxb_edac_fail;

  // Retry buffer
  logic rtb_wr_en;
  logic [SLOT_BITS-1:0] rtb_wr_slot;
  logic [5:0] rtb_wr_row;
  logic [LANES-1:0][WORD_BITS-1:0] rtb_wr_data;
  logic rtb_rd_en;
  logic [SLOT_BITS-1:0] rtb_rd_slot;
  logic [5:0] rtb_rd_row;
  logic rtb_rd_valid;
  logic [LANES-1:0][WORD_BITS-1:0] rtb_rd_data;
  logic rtb_rd_corrected;
  logic rtb_rd_fail;

  // Broadcast link side
  logic bc_tx_msg_valid;
  logic bc_tx_msg_take;
  logic [BCAST_CHANNEL_BITS-1:0] bc_tx_msg_channel;
  logic [BCAST_DATA_BITS-1:0] bc_tx_msg_data;
  logic bc_rx_msg_valid;
  logic [BCAST_CHANNEL_BITS-1:0] bc_rx_msg_channel;
  logic [BCAST_DATA_BITS-1:0] bc_rx_msg_data;
  logic bc_rx_drop;

  // Statistics
  link_events_t events;
  logic retry_event;
  logic [DROP_COUNT_BITS-1:0] retry_drop_tx_reset;
  logic sof_crc8_error;
  logic crc16_error;
  logic drop_rx_reset;
  logic [VCS-1:0] rxb_drop_rx_reset;
  logic drop_continuation;

  // Registered resets
  logic link_rst_n;
  logic user_rst_n;

  // Register each reset port once. Every internal use, in its own domain or
  // across a crossing, takes the flop, so no port output depends on a reset
  // input through logic.
  ldg_reset_reg u_link_reset (
      .i_clk  (i_link_clk),
      .i_rst_n(i_link_rst_n),
      .o_rst_n(link_rst_n)
  );

  ldg_reset_reg u_user_reset (
      .i_clk  (i_user_clk),
      .i_rst_n(i_user_rst_n),
      .o_rst_n(user_rst_n)
  );

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ldg_lane #(
        .LANE_INDEX(lane)
    ) u_lane (
        .i_clk(i_link_clk),
        .i_rst_n(link_rst_n),
        .o_phy_tx_data(o_phy_tx_data[lane]),
        .o_phy_tx_k(o_phy_tx_k[lane]),
        .o_phy_tx_quiet(o_phy_tx_quiet[lane]),
        .o_phy_pd(o_phy_pd[lane]),
        .i_phy_rx_data(i_phy_rx_data[lane]),
        .i_phy_rx_k(i_phy_rx_k[lane]),
        .i_phy_rx_cv(i_phy_rx_cv[lane]),
        .i_phy_rx_lol(i_phy_rx_lol[lane]),
        .i_role(lane_role[lane]),
        .i_dir(lane_dir[lane]),
        .i_standby(cfg.standby[lane]),
        .i_align_interval(cfg.align_interval),
        .i_error_window(cfg.error_window),
        .i_error_threshold(cfg.error_threshold),
        .i_quiet_time(cfg.quiet_time),
        .i_tx_word(lane_tx_word[lane]),
        .i_tx_k(lane_tx_k[lane]),
        .o_rx_valid(lane_rx_valid[lane]),
        .o_rx_word(lane_rx_word[lane]),
        .o_rx_k(lane_rx_k[lane]),
        .o_rx_damaged(lane_rx_damaged[lane]),
        .o_state(lane_state[lane]),
        .o_active(lane_active[lane]),
        .o_far_link_reset(lane_far_reset[lane]),
        .o_rx_error(lane_rx_error[lane]),
        .o_disconnect(lane_disconnect[lane])
    );
  end

  // Take a far-end link reset only while no lane that receives is active
  // An outbound-only lane ignores its receiver, so it stays ACTIVE until the
  // far end's INIT words reach it, which can be after the other lanes have
  // brought the flag.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_receiving[lane] = lane_active[lane] && (lane_dir[lane] != DIR_OUT);
    end
  end

  assign link_reset = |lane_far_reset && !(|lane_receiving);

  // LSET rows still reach the far end while the link is down on any live lane they use
  assign lset_up = |((tx_map | hot_map) & lane_active);

  // Lane set
  ldg_lane_set #(
      .LANES(LANES)
  ) u_lane_set (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_far_reset(link_reset),
      .i_cfg_role(cfg.role[LANES-1:0]),
      .i_cfg_dir(cfg.dir[LANES-1:0]),
      .i_cfg_interval(cfg.align_interval),
      .i_cfg_master(cfg.master),
      .i_commit(cfg_commit),
      .o_commit_done(cfg_lanes_done),
      .o_commit_refused(cfg_lanes_refused),
      .i_lane_active(lane_active),
      .i_deskewed(deskewed),
      .i_rx_map(rx_map),
      .i_rx_align_seen(rx_align_seen),
      .i_rx_align_tag(rx_align_tag),
      .i_align_sent(align_sent),
      .o_lane_role(lane_role),
      .o_lane_dir(lane_dir),
      .o_table_role(table_role),
      .o_table_dir(table_dir),
      .o_table_interval(table_interval),
      .i_tx_map(tx_map),
      .o_tx_map_next(tx_map_next),
      .o_switch_now(switch_now),
      .i_tx_queued(tx_queued),
      .o_take_hold(take_hold),
      .o_hot_map(hot_map),
      .o_rx_set(rx_set),
      .o_tag(lane_tag),
      .o_tx_interval(tx_interval),
      .o_rx_interval(),
      .o_rx_new_valid(),
      .o_rx_tag_new(),
      .o_rx_interval_new(),
      .o_link_up(link_up),
      .o_replay_hold(replay_hold),
      .o_auto_switched(auto_switched),
      .o_frame_limit_rows(frame_limit_rows),
      .o_lset_valid(lset_tx_valid),
      .i_lset_ready(lset_tx_ready),
      .o_lset_words(lset_tx_words),
      .i_lset_valid(lset_rx_valid),
      .i_lset_words(lset_rx_words)
  );

  // Multi-lane transmit
  ldg_mlane_tx #(
      .LANES(LANES)
  ) u_mlane_tx (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_lane_active(lane_active),
      .o_tx_map(tx_map),
      .i_tx_map_next(tx_map_next),
      .i_switch_now(switch_now),
      .i_hot_map(hot_map),
      .i_align_interval(tx_interval),
      .i_tag(lane_tag),
      .i_grp_flush(grp_flush),
      .i_grp_valid(grp_valid),
      .o_grp_ready(grp_ready),
      .i_grp_count(grp_count),
      .i_grp_words(grp_words),
      .i_grp_control(grp_control),
      .i_grp_mode(grp_mode),
      .o_lane_word(lane_tx_word),
      .o_lane_k(lane_tx_k),
      .o_align_sent(align_sent)
  );

  // Multi-lane receive
  ldg_mlane_rx #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_mlane_rx (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_lane_valid(lane_rx_valid),
      .i_lane_word(lane_rx_word),
      .i_lane_k(lane_rx_k),
      .i_lane_damaged(lane_rx_damaged),
      .i_rx_set(rx_set),
      .o_deskewed(deskewed),
      .o_rx_map(rx_map),
      .o_align_seen(rx_align_seen),
      .o_align_tag(rx_align_tag),
      .o_deskew_error(deskew_error),
      .o_row_valid(row_valid),
      .o_row_sof_valid(row_sof_valid),
      .o_row_sof(row_sof),
      .o_row_count(row_count),
      .o_row_data(row_data),
      .o_row_end_valid(row_end_valid),
      .o_row_end(row_end),
      .o_row_damaged(row_damaged),
      .o_ack(rx_ack),
      .o_nack(rx_nack),
      .o_fct(rx_fct),
      .o_lset_valid(lset_rx_valid),
      .o_lset_words(lset_rx_words),
      .o_crc8_errors(rx_crc8_errors)
  );

  // Retry layer transmit
  ldg_link_tx #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_link_tx (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_link_reset(link_reset),
      .i_link_up(link_up),
      .i_lset_up(lset_up),
      .i_replay_hold(replay_hold),
      .i_auto_switched(auto_switched),
      .i_frame_limit_rows(frame_limit_rows),
      .i_take_hold(take_hold),
      .o_tx_queued(tx_queued),
      .i_ack_timeout(cfg.ack_timeout),
      .o_grp_flush(grp_flush),
      .o_grp_valid(grp_valid),
      .i_grp_ready(grp_ready),
      .o_grp_count(grp_count),
      .o_grp_words(grp_words),
      .o_grp_control(grp_control),
      .o_grp_mode(grp_mode),
      .i_ack_request(ack_request),
      .i_ack_seq(ack_seq),
      .o_ack_taken(ack_taken),
      .i_nack_request(nack_request),
      .i_nack_seq(nack_seq),
      .i_nack_recovery(nack_recovery),
      .o_nack_taken(nack_taken),
      .i_fct_request(fct_request),
      .i_fct_vc(fct_vc),
      .i_fct_limit(fct_limit),
      .o_fct_taken(fct_taken),
      .i_lset_valid(lset_tx_valid),
      .i_lset_words(lset_tx_words),
      .o_lset_ready(lset_tx_ready),
      .i_rx_ack(rx_ack),
      .i_rx_nack(rx_nack),
      .i_rx_fct(rx_fct),
      .o_credit_ok(credit_ok),
      .i_vc_ready(vc_ready),
      .i_pick_valid(pick_valid),
      .i_pick_bcast(pick_bcast),
      .i_pick_vc(pick_vc),
      .o_pick_take(pick_take),
      .o_sent_valid(sent_valid),
      .o_sent_bcast(sent_bcast),
      .o_sent_vc(sent_vc),
      .o_sent_words(sent_words),
      .o_txb_rd_en(txb_rd_en),
      .o_txb_rd_vc(txb_rd_vc),
      .i_txb_rd_last_ahead(txb_rd_last_ahead),
      .i_txb_rd_valid(txb_rd_valid),
      .i_txb_rd_data(txb_rd_data),
      .i_txb_rd_last(txb_rd_last),
      .i_txb_rd_bytes(txb_rd_bytes),
      .i_txb_rd_user_error(txb_rd_user_error),
      .i_txb_rd_fail(txb_rd_fail),
      .i_txb_rd_held_end(txb_rd_held_end),
      .o_txb_ends_acked(txb_ends_acked),
      .i_bc_msg_valid(bc_tx_msg_valid),
      .i_bc_msg_channel(bc_tx_msg_channel),
      .i_bc_msg_data(bc_tx_msg_data),
      .o_bc_msg_take(bc_tx_msg_take),
      .o_rtb_wr_en(rtb_wr_en),
      .o_rtb_wr_slot(rtb_wr_slot),
      .o_rtb_wr_row(rtb_wr_row),
      .o_rtb_wr_data(rtb_wr_data),
      .o_rtb_rd_en(rtb_rd_en),
      .o_rtb_rd_slot(rtb_rd_slot),
      .o_rtb_rd_row(rtb_rd_row),
      .i_rtb_rd_valid(rtb_rd_valid),
      .i_rtb_rd_data(rtb_rd_data),
      .i_rtb_rd_fail(rtb_rd_fail),
      .o_retry(retry_event),
      .o_drop_tx_reset(retry_drop_tx_reset)
  );

  // Retry buffer
  ldg_retry_buf #(
      .LANES(LANES)
  ) u_retry_buf (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_wr_en(rtb_wr_en),
      .i_wr_slot(rtb_wr_slot),
      .i_wr_row(rtb_wr_row),
      .i_wr_data(rtb_wr_data),
      .i_rd_en(rtb_rd_en),
      .i_rd_slot(rtb_rd_slot),
      .i_rd_row(rtb_rd_row),
      .o_rd_valid(rtb_rd_valid),
      .o_rd_data(rtb_rd_data),
      .o_rd_corrected(rtb_rd_corrected),
      .o_rd_fail(rtb_rd_fail)
  );

  // Retry layer receive
  ldg_link_rx #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_link_rx (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_link_reset(link_reset),
      .i_link_up(link_up),
      .i_ack_gap(cfg.ack_gap),
      .i_nack_repeat(cfg.nack_repeat),
      .i_recovery_timeout(cfg.recovery_timeout),
      .i_fct_refresh(cfg.fct_refresh),
      .i_frame_rows(frame_limit_rows),
      .i_row_valid(row_valid),
      .i_row_sof_valid(row_sof_valid),
      .i_row_sof(row_sof),
      .i_row_count(row_count),
      .i_row_data(row_data),
      .i_row_end_valid(row_end_valid),
      .i_row_end(row_end),
      .i_row_damaged(row_damaged),
      .o_ack_request(ack_request),
      .o_ack_seq(ack_seq),
      .i_ack_taken(ack_taken),
      .o_nack_request(nack_request),
      .o_nack_seq(nack_seq),
      .o_nack_recovery(nack_recovery),
      .i_nack_taken(nack_taken),
      .o_fct_request(fct_request),
      .o_fct_vc(fct_vc),
      .o_fct_limit(fct_limit),
      .i_fct_taken(fct_taken),
      .o_wr_valid(rxb_wr_valid),
      .o_wr_vc(rxb_wr_vc),
      .o_wr_data(rxb_wr_data),
      .o_wr_last(rxb_wr_last),
      .o_wr_bytes(rxb_wr_bytes),
      .o_wr_error(rxb_wr_error),
      .o_commit(rxb_commit),
      .o_rewind(rxb_rewind),
      .o_frame_vc(rxb_frame_vc),
      .o_free_valid(rxb_free_valid),
      .o_free_vc(rxb_free_vc),
      .o_free_rows(rxb_free_rows),
      .i_credit_limit(rxb_credit_limit),
      .i_emptied(rxb_emptied),
      .o_bc_valid(bc_rx_msg_valid),
      .o_bc_channel(bc_rx_msg_channel),
      .o_bc_data(bc_rx_msg_data),
      .o_crc8_error(sof_crc8_error),
      .o_crc16_error(crc16_error),
      .o_drop_continuation(drop_continuation),
      .o_drop_rx_reset(drop_rx_reset)
  );

  // Scheduler
  ldg_sched #(
      .LANES(LANES),
      .VCS  (VCS)
  ) u_sched (
      .i_clk(i_link_clk),
      .i_rst_n(link_rst_n),
      .i_link_reset(link_reset),
      .i_cfg(cfg),
      .i_vc_ready(vc_ready),
      .i_credit_ok(credit_ok),
      .i_bc_ready(bc_tx_msg_valid),
      .o_pick_valid(pick_valid),
      .o_pick_bcast(pick_bcast),
      .o_pick_vc(pick_vc),
      .i_pick_take(pick_take),
      .i_sent_valid(sent_valid),
      .i_sent_bcast(sent_bcast),
      .i_sent_vc(sent_vc),
      .i_sent_words(sent_words),
      .o_isolated(isolated),
      .o_bc_isolated(bc_isolated),
      .o_babble_event(babble_event),
      .o_bc_babble_event(bc_babble_event)
  );

  // Transmit VC buffer
  ldg_vc_tx_buf #(
      .LANES(LANES),
      .VCS(VCS),
      .TX_FRAMES(TX_FRAMES)
  ) u_vc_tx_buf (
      .i_user_clk(i_user_clk),
      .i_user_rst_n(user_rst_n),
      .i_link_clk(i_link_clk),
      .i_link_rst_n(link_rst_n),
      .i_tx_tvalid(i_tx_tvalid),
      .o_tx_tready(o_tx_tready),
      .i_tx_tdata(i_tx_tdata),
      .i_tx_tkeep(i_tx_tkeep),
      .i_tx_tlast(i_tx_tlast),
      .i_tx_tuser(i_tx_tuser),
      .i_link_reset(link_reset),
      .i_frame_rows(frame_limit_rows),
      .o_vc_ready(vc_ready),
      .i_rd_en(txb_rd_en),
      .i_rd_vc(txb_rd_vc),
      .o_rd_last_ahead(txb_rd_last_ahead),
      .o_rd_valid(txb_rd_valid),
      .o_rd_data(txb_rd_data),
      .o_rd_last(txb_rd_last),
      .o_rd_bytes(txb_rd_bytes),
      .o_rd_user_error(txb_rd_user_error),
      .o_rd_corrected(txb_rd_corrected),
      .o_rd_fail(txb_rd_fail),
      .o_rd_held_end(txb_rd_held_end),
      .i_ends_acked(txb_ends_acked),
      .o_drop_event(txb_drop_event)
  );

  // Receive VC buffer
  ldg_vc_rx_buf #(
      .LANES(LANES),
      .VCS(VCS),
      .RX_FRAMES(RX_FRAMES)
  ) u_vc_rx_buf (
      .i_user_clk(i_user_clk),
      .i_user_rst_n(user_rst_n),
      .i_link_clk(i_link_clk),
      .i_link_rst_n(link_rst_n),
      .i_link_reset(link_reset),
      .i_wr_valid(rxb_wr_valid),
      .i_wr_vc(rxb_wr_vc),
      .i_wr_data(rxb_wr_data),
      .i_wr_last(rxb_wr_last),
      .i_wr_bytes(rxb_wr_bytes),
      .i_wr_error(rxb_wr_error),
      .i_commit(rxb_commit),
      .i_rewind(rxb_rewind),
      .i_frame_vc(rxb_frame_vc),
      .i_free_valid(rxb_free_valid),
      .i_free_vc(rxb_free_vc),
      .i_free_rows(rxb_free_rows),
      .o_credit_limit(rxb_credit_limit),
      .o_emptied(rxb_emptied),
      .o_rx_tvalid(o_rx_tvalid),
      .i_rx_tready(i_rx_tready),
      .o_rx_tdata(o_rx_tdata),
      .o_rx_tkeep(o_rx_tkeep),
      .o_rx_tlast(o_rx_tlast),
      .o_rx_tuser(o_rx_tuser),
      .o_edac_correct(rxb_edac_correct),
      .o_edac_fail(rxb_edac_fail),
      .o_drop_rx_reset(rxb_drop_rx_reset)
  );

  // Broadcast
  ldg_bcast u_bcast (
      .i_user_clk(i_user_clk),
      .i_user_rst_n(user_rst_n),
      .i_link_clk(i_link_clk),
      .i_link_rst_n(link_rst_n),
      .i_bc_tx_valid(i_bc_tx_valid),
      .o_bc_tx_ready(o_bc_tx_ready),
      .i_bc_tx_channel(i_bc_tx_channel),
      .i_bc_tx_data(i_bc_tx_data),
      .o_bc_rx_valid(o_bc_rx_valid),
      .i_bc_rx_ready(i_bc_rx_ready),
      .o_bc_rx_channel(o_bc_rx_channel),
      .o_bc_rx_data(o_bc_rx_data),
      .o_tx_msg_valid(bc_tx_msg_valid),
      .o_tx_msg_channel(bc_tx_msg_channel),
      .o_tx_msg_data(bc_tx_msg_data),
      .i_tx_msg_take(bc_tx_msg_take),
      .i_rx_msg_valid(bc_rx_msg_valid),
      .i_rx_msg_channel(bc_rx_msg_channel),
      .i_rx_msg_data(bc_rx_msg_data),
      .o_rx_drop(bc_rx_drop)
  );

  // Statistics events
  always_comb begin
    events = '0;
    events.rx_error[LANES-1:0] = lane_rx_error | deskew_error;
    events.lane_disconnect[LANES-1:0] = lane_disconnect;
    events.retry = retry_event;
    events.crc8_error = rx_crc8_errors + 4'(sof_crc8_error);
    events.crc16_error = crc16_error;
    events.edac_correct = 2'(txb_rd_corrected) + 2'(rtb_rd_corrected);
    events.edac_fail = 2'(txb_rd_fail) + 2'(rtb_rd_fail);
    events.drop_tx_reset = DROP_COUNT_BITS'($countones(txb_drop_event)) + retry_drop_tx_reset;
    events.drop_rx_reset = DROP_COUNT_BITS'($countones(rxb_drop_rx_reset)) +
        DROP_COUNT_BITS'(drop_rx_reset);
    events.drop_continuation = drop_continuation;
    events.babble_isolated[VCS-1:0] = babble_event;
    events.bcast_isolated = bc_babble_event;
  end

  // Management
  ldg_mgmt #(
      .LANES(LANES),
      .VCS(VCS),
      .RX_FRAMES(RX_FRAMES),
      .TX_FRAMES(TX_FRAMES)
  ) u_mgmt (
      .i_user_clk(i_user_clk),
      .i_user_rst_n(user_rst_n),
      .i_link_clk(i_link_clk),
      .i_link_rst_n(link_rst_n),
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
      .i_user_edac_correct(rxb_edac_correct),
      .i_user_edac_fail(rxb_edac_fail),
      .o_cfg(cfg),
      .o_cfg_commit(cfg_commit),
      .i_lanes_done(cfg_lanes_done),
      .i_lanes_refused(cfg_lanes_refused),
      .i_events(events),
      .i_bc_drop(bc_rx_drop),
      .i_lane_state(lane_state),
      .i_table_role(table_role),
      .i_table_dir(table_dir),
      .i_table_interval(table_interval),
      .i_lane_active(lane_active),
      .i_tx_map(tx_map),
      .i_rx_map(rx_map),
      .i_link_up(link_up),
      .i_isolated(isolated),
      .i_bc_isolated(bc_isolated)
  );

endmodule
