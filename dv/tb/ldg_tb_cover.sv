// Test plan cover points

module ldg_tb_cover
  import ldg_tb_pkg::*;
  import ldg_tb_8b10b_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int FRAME_WORDS = 64
) (
    input logic i_link_clk,
    input logic [ENDS-1:0] i_user_clk,
    input logic [ENDS-1:0] i_link_rst_n,
    input logic [ENDS-1:0] i_user_rst_n,
    input logic i_enable,

    input logic [LANES-1:0][31:0] i_phy_tx_data[ENDS],
    input logic [LANES-1:0][3:0] i_phy_tx_k[ENDS],
    input logic [LANES-1:0] i_phy_tx_quiet[ENDS],
    input logic [LANES-1:0] i_phy_pd[ENDS],

    input logic [VCS-1:0] i_tx_tvalid[ENDS],
    input logic [VCS-1:0] i_tx_tready[ENDS],
    input logic [VCS-1:0][4*LANES-1:0] i_tx_tkeep[ENDS],
    input logic [VCS-1:0] i_tx_tlast[ENDS],
    input logic [VCS-1:0] i_rx_tvalid[ENDS],
    input logic [VCS-1:0] i_rx_tready[ENDS],
    input logic [VCS-1:0][4*LANES-1:0] i_rx_tkeep[ENDS],
    input logic [VCS-1:0] i_rx_tlast[ENDS],
    input logic [VCS-1:0] i_rx_tuser[ENDS],

    input logic i_apb_psel[ENDS],
    input logic i_apb_penable[ENDS],
    input logic i_apb_pwrite[ENDS],
    input logic [11:0] i_apb_paddr[ENDS],
    input logic [31:0] i_apb_pwdata[ENDS],
    input logic i_apb_pready[ENDS],
    input logic [31:0] i_apb_prdata[ENDS],
    input logic i_apb_pslverr[ENDS]
);

  localparam int BEAT_BYTES = 4 * LANES;
  localparam int FRAME_BYTES = 4 * FRAME_WORDS;

  // Edge of a packet length against the frame size
  localparam int EDGE_NONE = 0;
  localparam int EDGE_BELOW = 1;
  localparam int EDGE_EXACT = 2;
  localparam int EDGE_ABOVE = 3;

  // Transmit beats by tkeep, plus KEEP_LAST on the last beat
  localparam int KEEP_ZERO = 0;
  localparam int KEEP_PARTIAL = 1;
  localparam int KEEP_FULL = 2;
  localparam int KEEP_LAST = 4;

  // Channel fault kinds, as the lane model numbers them
  localparam int FAULT_FLIP = 0;
  localparam int FAULT_BURST = 1;
  localparam int FAULT_SILENT = 2;

  // Line fault points: word kind times 16 plus fault
  localparam int HIT_CV = 0;
  localparam int HIT_SILENT = 1;
  localparam int HIT_BURST = 2;
  localparam int HIT_LSET_REQUEST = 16 * 20;
  localparam int HIT_LSET_ACCEPT = 16 * 21;
  localparam int HIT_LSET_REFUSE = 16 * 22;

  // Named events of the corner cases and lane-set cases
  localparam int POINT_FAIL_IN_CHANGE = 1;
  localparam int POINT_WRAP_FULL = 2;
  localparam int POINT_FAR_RESET_MID_FRAME = 3;
  localparam int POINT_RX_FAIL_STALLED = 4;
  localparam int POINT_HOT_TAKEOVER = 5;
  localparam int POINT_COLD_PROMOTION = 6;
  localparam int POINT_ONE_WAY = 7;
  localparam int POINT_DEGRADE = 8;
  localparam int POINT_REJOIN = 9;
  localparam int POINT_MANUAL_SWAP = 10;
  localparam int POINT_BOTH_ASK = 11;
  localparam int POINT_REFUSED = 12;
  localparam int POINT_REINIT_UNDER_TRAFFIC = 13;
  localparam int POINT_STANDBY = 14;
  localparam int POINT_COMMIT_DONE = 15;
  localparam int POINT_COMMIT_REFUSED = 16;
  localparam int POINT_ISOLATED_VC = 17;
  localparam int POINT_ISOLATED_BCAST = 18;
  localparam int POINT_ISOLATION_CLEARED = 19;
  localparam int POINT_RESERVATION = 20;
  localparam int POINT_PRIORITY = 21;
  localparam int POINT_SLOTS = 22;
  localparam int POINT_THRESHOLD = 23;
  localparam int POINT_BCAST_CFG = 24;
  localparam int POINT_ERROR_END_BEAT = 25;

  // Statistics counters, numbered by word address from RX_ERROR
  localparam logic [11:0] COUNTER_BASE = 12'h180;

  localparam int LSET_REQUEST = 1;
  localparam int LSET_ACCEPT = 2;
  localparam int LSET_REFUSE = 3;

  // Window after an LSET answer that still counts as the change, in link cycles
  localparam int CHANGE_TAIL = 256;
  // Quiet cycles of a lane that the far end sends on before it counts as one-way
  localparam int ONE_WAY_CYCLES = 1000;
  // Link cycles after the last AXI transfer that still count as under traffic
  localparam int TRAFFIC_CYCLES = 200;

  covergroup cg_length with function sample (int word_residue, int beat_residue, int edge_kind);
    option.per_instance = 1;
    cp_word_residue: coverpoint word_residue {bins residue[] = {[0 : 3]};}
    cp_beat_residue: coverpoint beat_residue {bins residue[] = {[0 : BEAT_BYTES - 1]};}
    cp_frame_edge: coverpoint edge_kind {
      bins below = {EDGE_BELOW};
      bins exact = {EDGE_EXACT};
      bins above = {EDGE_ABOVE};
    }
  endgroup

  covergroup cg_keep with function sample (int beat_kind);
    option.per_instance = 1;
    cp_beat: coverpoint beat_kind {
      bins one_byte_keep_zero = {KEEP_LAST + KEEP_ZERO};
      bins partial_last = {KEEP_LAST + KEEP_PARTIAL};
      bins random_keep_inside = {KEEP_PARTIAL, KEEP_ZERO};
    }
  endgroup

  covergroup cg_line_fault with function sample (int point, int burst_words);
    option.per_instance = 1;
    cp_fault: coverpoint point {
      bins sof_code_violation = {16 * KIND_SOF + HIT_CV};
      bins data_code_violation = {16 * KIND_DATA + HIT_CV};
      bins end_code_violation = {16 * KIND_END + HIT_CV};
      bins ack_code_violation = {16 * KIND_ACK + HIT_CV};
      bins nack_code_violation = {16 * KIND_NACK + HIT_CV};
      bins fct_code_violation = {16 * KIND_FCT + HIT_CV};
      bins align_code_violation = {16 * KIND_ALIGN + HIT_CV};
      bins idle_code_violation = {16 * KIND_IDLE + HIT_CV};
      bins sof_silent = {16 * KIND_SOF + HIT_SILENT};
      bins data_silent = {16 * KIND_DATA + HIT_SILENT};
      bins end_silent = {16 * KIND_END + HIT_SILENT};
      bins ack_silent = {16 * KIND_ACK + HIT_SILENT};
      bins nack_silent = {16 * KIND_NACK + HIT_SILENT};
      bins fct_silent = {16 * KIND_FCT + HIT_SILENT};
      bins nack_burst = {16 * KIND_NACK + HIT_BURST};
      bins lset_request_damaged = {[HIT_LSET_REQUEST : HIT_LSET_REQUEST + 15]};
      bins lset_accept_damaged = {[HIT_LSET_ACCEPT : HIT_LSET_ACCEPT + 15]};
      bins lset_refuse_damaged = {[HIT_LSET_REFUSE : HIT_LSET_REFUSE + 15]};
      bins lset_roles_damaged = {[16 * KIND_LSET_ROLE : 16 * KIND_LSET_ROLE + 15]};
      bins lset_directions_damaged = {[16 * KIND_LSET_DIR : 16 * KIND_LSET_DIR + 15]};
      bins lset_interval_damaged = {[16 * KIND_LSET_INTERVAL : 16 * KIND_LSET_INTERVAL + 15]};
    }
    cp_burst: coverpoint burst_words {
      bins words_2 = {2};
      bins words_3 = {3};
      bins words_4 = {4};
    }
  endgroup

  covergroup cg_reset with function sample (int end_id, int domain);
    option.per_instance = 1;
    cp_end: coverpoint end_id {
      bins a = {END_A};
      bins b = {END_B};
    }
    cp_domain: coverpoint domain {
      bins link = {0};
      bins user = {1};
    }
    x_end_domain: cross cp_end, cp_domain;
  endgroup

  // Same bins as cg_reset under a type of its own, because the coverage data
  // names bins by covergroup type, and two instances of one type would share them
  covergroup cg_reset_access with function sample (int end_id, int domain);
    option.per_instance = 1;
    cp_end: coverpoint end_id {
      bins a = {END_A};
      bins b = {END_B};
    }
    cp_domain: coverpoint domain {
      bins link = {0};
      bins user = {1};
    }
    x_end_domain: cross cp_end, cp_domain;
  endgroup

  covergroup cg_buffer_fault with function sample (int buffer, bit uncorrectable);
    option.per_instance = 1;
    cp_buffer: coverpoint buffer {
      bins tx = {0};
      bins rx = {1};
      bins retry = {2};
    }
    cp_severity: coverpoint uncorrectable {
      bins correctable = {0};
      bins uncorrectable = {1};
    }
    x_buffer_severity: cross cp_buffer, cp_severity;
  endgroup

  covergroup cg_counter with function sample (int counter);
    option.per_instance = 1;
    cp_nonzero: coverpoint counter {
      bins rx_error = {[0 : 7]};
      bins lane_disconnect = {[8 : 15]};
      bins retry = {16};
      bins crc8_err = {17};
      bins crc16_err = {18};
      bins edac_correct = {19};
      bins edac_fail = {20};
      bins drop_tx_reset = {21};
      bins drop_rx_reset = {22};
      bins drop_continuation = {23};
      bins bcast_drop = {24};
      bins babble = {25};
    }
  endgroup

  covergroup cg_case with function sample (int point);
    option.per_instance = 1;
    cp_case: coverpoint point {
      bins lane_fail_in_change = {POINT_FAIL_IN_CHANGE};
      bins seq_wrap_window_full = {POINT_WRAP_FULL};
      bins far_reset_mid_frame = {POINT_FAR_RESET_MID_FRAME};
      bins rx_fail_user_stalled = {POINT_RX_FAIL_STALLED};
      bins hot_spare_takeover = {POINT_HOT_TAKEOVER};
      bins cold_spare_promotion = {POINT_COLD_PROMOTION};
      bins one_way_lane = {POINT_ONE_WAY};
      bins degrade = {POINT_DEGRADE};
      bins rejoin = {POINT_REJOIN};
      bins manual_swap = {POINT_MANUAL_SWAP};
      bins both_ends_ask = {POINT_BOTH_ASK};
      bins lset_refused = {POINT_REFUSED};
      bins reinit_under_traffic = {POINT_REINIT_UNDER_TRAFFIC};
      bins standby = {POINT_STANDBY};
      bins commit_done = {POINT_COMMIT_DONE};
      bins commit_refused = {POINT_COMMIT_REFUSED};
      bins isolated_vc = {POINT_ISOLATED_VC};
      bins isolated_broadcast = {POINT_ISOLATED_BCAST};
      bins isolation_cleared = {POINT_ISOLATION_CLEARED};
      bins reservation_commit = {POINT_RESERVATION};
      bins priority_commit = {POINT_PRIORITY};
      bins slot_mask_commit = {POINT_SLOTS};
      bins threshold_commit = {POINT_THRESHOLD};
      bins broadcast_cfg_commit = {POINT_BCAST_CFG};
      bins error_end_beat = {POINT_ERROR_END_BEAT};
    }
  endgroup

  cg_length length_cover = new();
  cg_keep keep_cover = new();
  cg_line_fault line_fault_cover = new();
  cg_reset reset_cover = new();
  cg_reset_access reset_access_cover = new();
  cg_buffer_fault buffer_fault_cover = new();
  cg_counter counter_cover = new();
  cg_case case_cover = new();

  longint unsigned cycle = 0;
  longint unsigned last_traffic = 0;
  bit link_was_up = 1'b0;

  // Sample a case and report its first hit
  bit case_seen[32];

  function automatic void hit_case(input int point);
    case_cover.sample(point);
    if (case_seen[point]) return;
    case_seen[point] = 1'b1;
    $display("cover: %s first hit at link cycle %0d", case_name(point), cycle);
  endfunction

  function automatic string case_name(input int point);
    case (point)
      POINT_FAIL_IN_CHANGE: return "lane_fail_in_change";
      POINT_WRAP_FULL: return "seq_wrap_window_full";
      POINT_FAR_RESET_MID_FRAME: return "far_reset_mid_frame";
      POINT_RX_FAIL_STALLED: return "rx_fail_user_stalled";
      POINT_HOT_TAKEOVER: return "hot_spare_takeover";
      POINT_COLD_PROMOTION: return "cold_spare_promotion";
      POINT_ONE_WAY: return "one_way_lane";
      POINT_DEGRADE: return "degrade";
      POINT_REJOIN: return "rejoin";
      POINT_MANUAL_SWAP: return "manual_swap";
      POINT_BOTH_ASK: return "both_ends_ask";
      POINT_REFUSED: return "lset_refused";
      POINT_REINIT_UNDER_TRAFFIC: return "reinit_under_traffic";
      POINT_STANDBY: return "standby";
      POINT_COMMIT_DONE: return "commit_done";
      POINT_COMMIT_REFUSED: return "commit_refused";
      POINT_ISOLATED_VC: return "isolated_vc";
      POINT_ISOLATED_BCAST: return "isolated_broadcast";
      POINT_ISOLATION_CLEARED: return "isolation_cleared";
      POINT_RESERVATION: return "reservation_commit";
      POINT_PRIORITY: return "priority_commit";
      POINT_SLOTS: return "slot_mask_commit";
      POINT_THRESHOLD: return "threshold_commit";
      POINT_BCAST_CFG: return "broadcast_cfg_commit";
      POINT_ERROR_END_BEAT: return "error_end_beat";
      default: return "unknown case";
    endcase
  endfunction

  always @(posedge i_link_clk) begin
    cycle++;
    if (i_enable && i_link_rst_n == '1 && i_user_rst_n == '1) link_was_up = 1'b1;
  end

  // Transmit beats and error end beats, at each user clock
  int packet_bytes[ENDS][VCS];

  for (genvar e = 0; e < ENDS; e++) begin : gen_user
    always @(posedge i_user_clk[e]) begin
      int length;
      int keep_kind;
      int top;
      for (int v = 0; v < VCS; v++) begin
        if (i_tx_tvalid[e][v] && i_tx_tready[e][v]) begin
          last_traffic = cycle;
          keep_kind = i_tx_tkeep[e][v] == '1 ? KEEP_FULL : i_tx_tkeep[e][v] == '0 ? KEEP_ZERO :
              KEEP_PARTIAL;
          keep_cover.sample((i_tx_tlast[e][v] ? KEEP_LAST : 0) + keep_kind);
          if (!i_tx_tlast[e][v]) begin
            packet_bytes[e][v] += BEAT_BYTES;
          end else begin
            top = 0;
            for (int b = 0; b < BEAT_BYTES; b++) if (i_tx_tkeep[e][v][b]) top = b;
            length = packet_bytes[e][v] + top + 1;
            packet_bytes[e][v] = 0;
            length_cover.sample(length % 4, length % BEAT_BYTES, frame_edge(length));
          end
        end
        if (i_rx_tvalid[e][v] && i_rx_tready[e][v]) begin
          last_traffic = cycle;
          if (i_rx_tlast[e][v] && i_rx_tuser[e][v] && i_rx_tkeep[e][v] == '0)
            hit_case(POINT_ERROR_END_BEAT);
        end
      end
      if (!i_user_rst_n[e]) for (int v = 0; v < VCS; v++) packet_bytes[e][v] = 0;
    end
  end

  function automatic int frame_edge(input int length);
    int rest;
    if (length < FRAME_BYTES - 4) return EDGE_NONE;
    rest = length % FRAME_BYTES;
    if (rest == 0) return EDGE_EXACT;
    if (rest <= 4) return EDGE_ABOVE;
    if (rest >= FRAME_BYTES - 4) return EDGE_BELOW;
    return EDGE_NONE;
  endfunction

  // Resets of one domain alone under traffic, and the first access after each
  logic [ENDS-1:0] link_rst_seen;

  always @(posedge i_link_clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (link_was_up && link_rst_seen[e] && !i_link_rst_n[e] && alone(e, 0) && busy())
        reset_cover.sample(e, 0);
    end
    link_rst_seen = i_link_rst_n;
  end

  for (genvar e = 0; e < ENDS; e++) begin : gen_access
    logic user_rst_previous;
    int link_edges;
    int user_edges;

    always @(posedge i_user_clk[e]) begin
      if (link_was_up && user_rst_previous && !i_user_rst_n[e] && alone(e, 1) && busy())
        reset_cover.sample(e, 1);
      user_rst_previous = i_user_rst_n[e];

      // Count user edges since each reset ended
      if (!i_user_rst_n[e]) user_edges = 0;
      else if (user_edges < 3) user_edges++;
      if (!i_link_rst_n[e]) link_edges = 0;
      else if (link_edges < 3) link_edges++;
      if (link_was_up && i_apb_psel[e] && !i_apb_penable[e]) begin
        if (user_edges inside {[1 : 2]}) reset_access_cover.sample(e, 1);
        if (link_edges inside {[1 : 2]}) reset_access_cover.sample(e, 0);
      end
    end
  end

  // Only one domain of one end is in reset
  function automatic bit alone(input int end_id, input int domain);
    if (i_link_rst_n[1-end_id] !== 1'b1 || i_user_rst_n[1-end_id] !== 1'b1) return 1'b0;
    return domain == 0 ? i_user_rst_n[end_id] === 1'b1 : i_link_rst_n[end_id] === 1'b1;
  endfunction

  function automatic bit busy();
    return cycle - last_traffic <= TRAFFIC_CYCLES;
  endfunction

  // Management accesses: counters, states, isolation, commits
  logic [31:0] shadow_vc_cfg[ENDS][VCS];
  logic [31:0] shadow_threshold[ENDS][VCS];
  logic [31:0] shadow_slots[ENDS][VCS][2];
  logic [31:0] shadow_bcast[ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : gen_apb
    always @(posedge i_user_clk[e]) begin
      if (!i_user_rst_n[e]) begin
        for (int v = 0; v < VCS; v++) begin
          shadow_vc_cfg[e][v] = 32'h0000_4000;
          shadow_threshold[e][v] = '0;
          shadow_slots[e][v][0] = '1;
          shadow_slots[e][v][1] = '1;
        end
        shadow_bcast[e] = 32'h0000_0010;
      end else if (i_apb_psel[e] && i_apb_penable[e] && i_apb_pready[e] && !i_apb_pslverr[e]) begin
        if (i_apb_pwrite[e]) apb_write(e, i_apb_paddr[e], i_apb_pwdata[e]);
        else apb_read(e, i_apb_paddr[e], i_apb_prdata[e]);
      end
    end
  end

  function automatic void apb_write(input int end_id, input logic [11:0] address,
                                    input logic [31:0] data);
    int v;
    v = int'(address[6:4]);
    if (address == 12'h108 && data[8:0] != '0) hit_case(POINT_ISOLATION_CLEARED);
    if (address == 12'h034) shadow_bcast[end_id] = data;
    if (address >= 12'h080 && address < 12'h100 && v < VCS) begin
      case (address[3:0])
        4'h0: shadow_vc_cfg[end_id][v] = data;
        4'h4: shadow_threshold[end_id][v] = data;
        4'h8: shadow_slots[end_id][v][0] = data;
        default: shadow_slots[end_id][v][1] = data;
      endcase
    end
    if (address == 12'h00C && data[0]) commit_settings(end_id);
  endfunction

  // Name the scheduler settings a commit carries
  function automatic void commit_settings(input int end_id);
    bit priorities_differ;
    priorities_differ = 1'b0;
    for (int v = 0; v < VCS; v++) begin
      if (shadow_vc_cfg[end_id][v][15:8] != 8'h40) hit_case(POINT_RESERVATION);
      if (shadow_vc_cfg[end_id][v][2:0] != shadow_vc_cfg[end_id][0][2:0]) priorities_differ = 1'b1;
      if (shadow_threshold[end_id][v][15:0] != '0) hit_case(POINT_THRESHOLD);
      if (shadow_slots[end_id][v][0] != '1 || shadow_slots[end_id][v][1] != '1)
        hit_case(POINT_SLOTS);
    end
    if (priorities_differ) hit_case(POINT_PRIORITY);
    if (shadow_bcast[end_id] != 32'h0000_0010) hit_case(POINT_BCAST_CFG);
  endfunction

  function automatic void apb_read(input int end_id, input logic [11:0] address,
                                   input logic [31:0] data);
    if (address >= COUNTER_BASE && address <= 12'h1E4 && data != '0)
      counter_cover.sample(int'((address - COUNTER_BASE) >> 2));
    if (address == 12'h104)
      for (int l = 0; l < LANES; l++) if (data[3*l+:3] == 3'd1) hit_case(POINT_STANDBY);
    if (address == 12'h108) begin
      if (data[7:0] != '0) hit_case(POINT_ISOLATED_VC);
      if (data[8]) hit_case(POINT_ISOLATED_BCAST);
    end
    if (address == 12'h010) begin
      if (data[1:0] == 2'd2) hit_case(POINT_COMMIT_DONE);
      if (data[1:0] == 2'd3) hit_case(POINT_COMMIT_REFUSED);
    end
  endfunction

  // Lane sets seen on the line
  bit lset_pending[ENDS];
  logic [7:0] lset_tag[ENDS];
  bit lset_automatic[ENDS];
  longint unsigned last_answer = 0;
  bit last_accept_automatic = 1'b0;
  logic [7:0] tx_map[ENDS];
  bit map_known[ENDS];
  bit lane_was_down[ENDS][LANES];
  int quiet_cycles[ENDS][LANES];

  always @(negedge i_link_clk) begin
    logic [31:0] word;
    bit lset_done;
    for (int e = 0; e < ENDS && i_enable; e++) begin
      if (!i_link_rst_n[e]) begin
        lset_pending[e] = 1'b0;
        map_known[e] = 1'b0;
        continue;
      end
      lset_done = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (i_phy_tx_quiet[e][l] || i_phy_pd[e][l] || i_phy_tx_k[e][l] != 4'b0001) continue;
        word = i_phy_tx_data[e][l];
        if (word[7:0] == 8'h9C && !lset_done && crc8(word) == word[31:24]) begin
          lset_done = 1'b1;
          lset_word(e, word);
        end
        if (word[7:0] == 8'h3C && !word[23] && crc8(word) == word[31:24]) align_map(e, word[15:8]);
      end

      // Lanes powered down after the link came up, and lanes left quiet
      for (int l = 0; l < LANES; l++) begin
        if (link_was_up && i_phy_pd[e][l]) lane_was_down[e][l] = 1'b1;
        if ((i_phy_tx_quiet[e][l] || i_phy_pd[e][l]) && map_known[1-e] && tx_map[1-e][l])
          quiet_cycles[e][l]++;
        else quiet_cycles[e][l] = 0;
        if (quiet_cycles[e][l] == ONE_WAY_CYCLES) hit_case(POINT_ONE_WAY);
      end
    end
  end

  function automatic void lset_word(input int end_id, input logic [31:0] word);
    int kind;
    kind = int'(word[9:8]);
    if (kind == LSET_REQUEST) begin
      if (lset_pending[1-end_id] && (!lset_pending[end_id] || lset_tag[end_id] != word[23:16]))
        hit_case(POINT_BOTH_ASK);
      lset_pending[end_id] = 1'b1;
      lset_tag[end_id] = word[23:16];
      lset_automatic[end_id] = word[10];
    end else if ((kind == LSET_ACCEPT || kind == LSET_REFUSE) && lset_pending[1-end_id] &&
                 lset_tag[1-end_id] == word[23:16]) begin
      lset_pending[1-end_id] = 1'b0;
      last_answer = cycle;
      if (kind == LSET_REFUSE) hit_case(POINT_REFUSED);
      else last_accept_automatic = lset_automatic[1-end_id];
    end
  endfunction

  function automatic void align_map(input int end_id, input logic [7:0] map);
    int lanes_before;
    int lanes_after;
    if (map_known[end_id] && map != tx_map[end_id]) begin
      lanes_before = $countones(tx_map[end_id]);
      lanes_after  = $countones(map);
      if (lanes_after == lanes_before) begin
        hit_case(change_automatic() ? POINT_HOT_TAKEOVER : POINT_MANUAL_SWAP);
      end else if (lanes_after < lanes_before && change_automatic()) begin
        hit_case(POINT_DEGRADE);
      end else if (lanes_after > lanes_before && change_automatic()) begin
        hit_case(POINT_REJOIN);
      end
      for (int l = 0; l < LANES; l++)
        if (map[l] && !tx_map[end_id][l] && lane_was_down[end_id][l])
          hit_case(POINT_COLD_PROMOTION);
    end
    tx_map[end_id] = map;
    map_known[end_id] = 1'b1;
  endfunction

  // An end can switch before its answer is on the line, so a pending request names the change
  function automatic bit change_automatic();
    if (lset_pending[END_A] || lset_pending[END_B])
      return (lset_pending[END_A] && lset_automatic[END_A]) ||
          (lset_pending[END_B] && lset_automatic[END_B]);
    return last_accept_automatic;
  endfunction

  function automatic bit in_change();
    return lset_pending[END_A] || lset_pending[END_B] || cycle - last_answer < CHANGE_TAIL;
  endfunction

  // Channel faults, as the lane models report them
  int hits_seen[2][LANES];
  longint unsigned lock_losses[2][LANES];
  longint unsigned stuck_cycles[2][LANES];
  bit stuck_active[2][LANES];

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    always @(negedge i_link_clk) begin
      line_fault(0, l, ldg_tb_top.u_link.gen_lane[l].u_a_to_b.hits,
                 ldg_tb_top.u_link.gen_lane[l].u_a_to_b.hit_kind,
                 ldg_tb_top.u_link.gen_lane[l].u_a_to_b.hit_data,
                 int'(ldg_tb_top.u_link.gen_lane[l].u_a_to_b.fault_type),
                 ldg_tb_top.u_link.gen_lane[l].u_a_to_b.fault_words);
      line_fault(1, l, ldg_tb_top.u_link.gen_lane[l].u_b_to_a.hits,
                 ldg_tb_top.u_link.gen_lane[l].u_b_to_a.hit_kind,
                 ldg_tb_top.u_link.gen_lane[l].u_b_to_a.hit_data,
                 int'(ldg_tb_top.u_link.gen_lane[l].u_b_to_a.fault_type),
                 ldg_tb_top.u_link.gen_lane[l].u_b_to_a.fault_words);
      lane_failure(0, l, ldg_tb_top.u_link.gen_lane[l].u_a_to_b.stats);
      lane_failure(1, l, ldg_tb_top.u_link.gen_lane[l].u_b_to_a.stats);
    end
  end

  function automatic void line_fault(input int direction, input int lane, input int hits,
                                     input word_kind_e kind, input logic [31:0] data,
                                     input int fault, input int words);
    int point;
    if (hits == hits_seen[direction][lane]) return;
    hits_seen[direction][lane] = hits;
    if (!link_was_up) return;
    point = 16 * int'(kind);
    if (kind == KIND_LSET)
      point = data[9:8] == 2'd1 ? HIT_LSET_REQUEST : data[9:8] == 2'd2 ? HIT_LSET_ACCEPT :
          HIT_LSET_REFUSE;
    // A burst of one word is a single code violation
    case (fault)
      FAULT_FLIP: point += HIT_CV;
      FAULT_SILENT: point += HIT_SILENT;
      default: point += words > 1 ? HIT_BURST : HIT_CV;
    endcase
    line_fault_cover.sample(point, fault == FAULT_BURST ? words : 0);
  endfunction

  // A lane of the sending map that loses lock or sticks
  function automatic void lane_failure(input int direction, input int lane,
                                       input phy_stats_t stats);
    bit failed;
    bit stuck_now;
    int sender;
    stuck_now = stats.stuck_cycles != stuck_cycles[direction][lane];
    failed = stats.forced_lock_losses != lock_losses[direction][lane] ||
        (stuck_now && !stuck_active[direction][lane]);
    lock_losses[direction][lane] = stats.forced_lock_losses;
    stuck_cycles[direction][lane] = stats.stuck_cycles;
    stuck_active[direction][lane] = stuck_now;
    if (!failed || !link_was_up) return;
    sender = direction == 0 ? END_A : END_B;
    if (!(map_known[sender] && tx_map[sender][lane])) return;
    if (in_change()) hit_case(POINT_FAIL_IN_CHANGE);
    if (LANES > 1 && busy()) hit_case(POINT_REINIT_UNDER_TRAFFIC);
  endfunction

  // New frames with the retry window full across the sequence wrap
  int frames_seen[ENDS];

  always @(negedge i_link_clk) begin
    int seq;
    int outstanding;
    for (int e = 0; e < ENDS && env != null; e++) begin
      if (env.link.new_frames[e] != frames_seen[e]) begin
        frames_seen[e] = env.link.new_frames[e];
        seq = (env.link.next_new_seq[e] + SEQ_COUNT - 1) % SEQ_COUNT;
        outstanding = (seq - env.link.known_ack[e] + SEQ_COUNT) % SEQ_COUNT + 1;
        if (outstanding >= 16 && seq < 15) hit_case(POINT_WRAP_FULL);
      end
    end
  end

  // A link reset while both ends are inside a frame
  logic [ENDS-1:0] link_rst_mid;

  always @(negedge i_link_clk) begin
    if (env != null) begin
      for (int e = 0; e < ENDS; e++) begin
        if (link_was_up && link_rst_mid[e] && !i_link_rst_n[e] && env.link.in_frame[e] &&
            env.link.in_frame[1-e])
          hit_case(POINT_FAR_RESET_MID_FRAME);
      end
    end
    link_rst_mid = i_link_rst_n;
  end

  // Bit flips in the buffer RAMs, one or two in the same row at one time
  int flip_end = -1;
  int flip_kind;
  int flip_address;
  int flip_count;
  bit flip_stalled;

  always @(ldg_tb_top.ram_event) begin
    if (ldg_tb_top.ram_op == 1) begin
      if (flip_end == ldg_tb_top.ram_end && flip_kind == ldg_tb_top.ram_kind &&
          flip_address == ldg_tb_top.ram_address) begin
        flip_count++;
      end else begin
        flush_flip();
        flip_end = ldg_tb_top.ram_end;
        flip_kind = ldg_tb_top.ram_kind;
        flip_address = ldg_tb_top.ram_address;
        flip_count = 1;
        flip_stalled = 1'b0;
        for (int v = 0; v < VCS; v++)
          if (i_rx_tvalid[flip_end][v] && !i_rx_tready[flip_end][v]) flip_stalled = 1'b1;
      end
    end
  end

  always @(posedge i_link_clk) flush_flip();

  function automatic void flush_flip();
    if (flip_end < 0) return;
    buffer_fault_cover.sample(flip_kind, flip_count > 1);
    if (flip_kind == 1 && flip_count > 1 && flip_stalled) hit_case(POINT_RX_FAIL_STALLED);
    flip_end = -1;
  endfunction

endmodule
