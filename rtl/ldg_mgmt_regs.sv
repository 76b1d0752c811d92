// Management registers, user domain

module ldg_mgmt_regs
  import ldg_pkg::*;
  import ldg_mgmt_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 16,
    parameter int TX_FRAMES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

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
    output logic o_irq,

    // EDAC counts of the receive buffer
    input logic [1:0] i_user_edac_correct,
    input logic [1:0] i_user_edac_fail,

    // Commit crossing
    output logic o_commit_valid,
    input logic i_commit_ready,
    output link_cfg_t o_commit_cfg,
    input logic i_result_valid,
    input logic i_result_refused,
    input logic i_link_alive,

    // Link register crossing
    output logic o_access_valid,
    input logic i_access_ready,
    output access_t o_access,
    input logic i_answer_valid,
    input answer_t i_answer,

    // Link events for IRQ_STATUS
    input logic i_event_valid,
    input logic [LINK_IRQ_BITS-1:0] i_events,

    // EDAC count crossing
    output logic o_edac_valid,
    input logic i_edac_ready,
    output edac_counts_t o_edac_counts
);

  localparam int LINK_TIMEOUT = 64;
  localparam int TIMER_BITS = $clog2(LINK_TIMEOUT + 1);
  localparam int ACCESS_INDEX_MSB = ACCESS_INDEX_BITS + 1;
  localparam int FRAME_WORDS = frame_words(LANES);
  localparam register_t BUILD = {
    1'b0, 7'(FRAME_WORDS), 4'b0000, 4'(TX_FRAMES), 3'b000, 5'(RX_FRAMES), 4'(VCS), 4'(LANES)
  };

  typedef logic [EDAC_COUNT_BITS-1:0] edac_count_t;

  // APB phases
  logic setup;
  logic access;
  logic link_address;
  logic user_write;
  address_t word_address;

  // Shadow registers
  register_t link_cfg_r;
  register_t error_cfg_r;
  register_t quiet_cfg_r;
  register_t ack_cfg_r;
  register_t nack_cfg_r;
  register_t fct_cfg_r;
  register_t slot_cfg_r;
  register_t bcast_cfg_r;
  register_t lane_cfg_r[MAX_LANES];
  register_t vc_cfg_r[VCS];
  register_t vc_threshold_r[VCS];
  register_t vc_slots_lo_r[VCS];
  register_t vc_slots_hi_r[VCS];
  link_cfg_t shadow_cfg;

  // Decoded accesses
  logic lane_hit;
  logic [2:0] lane_index;
  logic vc_hit;
  logic [2:0] vc_index;
  logic [3:0] vc_register;
  register_t read_data;

  // Commit
  commit_status_e commit_status_r;
  logic commit_write;
  logic commit_send_r;
  link_cfg_t commit_cfg_r;
  logic commit_done;
  logic commit_refused;

  // Interrupt
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_status_nxt;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] irq_enable_nxt;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic irq_r;

  // Link register access
  logic link_busy_r;
  logic access_valid_r;
  access_t access_r;
  logic [ACCESS_TAG_BITS-1:0] tag_r;
  logic [TIMER_BITS-1:0] timer_r;
  logic timed_out;
  logic answer_match;
  logic link_done;

  // APB outputs
  logic pready_r;
  register_t prdata_r;
  logic pslverr_r;

  // EDAC counts
  edac_count_t edac_correct_r;
  edac_count_t edac_fail_r;
  edac_count_t edac_correct_base;
  edac_count_t edac_fail_base;
  logic edac_accept;

  // Byte strobes and protection are not used
  logic unused_apb;
  assign unused_apb = ^{i_apb_pstrb, i_apb_pprot, i_apb_paddr[1:0]};

  // Decode the APB phase and address
  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable;
  assign word_address = {i_apb_paddr[11:2], 2'b00};
  assign link_address = (i_apb_paddr[11:8] == ADDR_LINK_BASE[11:8]);
  assign user_write = access && i_apb_pwrite && !link_address;

  assign lane_hit = (word_address[11:5] == ADDR_LANE_CFG[11:5]);
  assign lane_index = word_address[4:2];

  // VC registers repeat every 16 bytes
  assign vc_hit = (word_address[11:7] == ADDR_VC_CFG[11:7]) && ({1'b0, word_address[6:4]} < 4'(VCS));
  assign vc_index = word_address[6:4];
  assign vc_register = word_address[3:0];

  // Write global shadows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_cfg_r  <= RESET_LINK_CFG;
      error_cfg_r <= RESET_ERROR_CFG;
      quiet_cfg_r <= RESET_QUIET_CFG;
      ack_cfg_r   <= RESET_ACK_CFG;
      nack_cfg_r  <= RESET_NACK_CFG;
      fct_cfg_r   <= RESET_FCT_CFG;
      slot_cfg_r  <= RESET_SLOT_CFG;
      bcast_cfg_r <= RESET_BCAST_CFG;
    end else if (user_write) begin
      case (word_address)
        ADDR_LINK_CFG: link_cfg_r <= clamp_link_cfg(i_apb_pwdata & MASK_LINK_CFG);
        ADDR_ERROR_CFG: error_cfg_r <= i_apb_pwdata & MASK_ERROR_CFG;
        ADDR_QUIET_CFG: quiet_cfg_r <= i_apb_pwdata & MASK_QUIET_CFG;
        ADDR_ACK_CFG: ack_cfg_r <= i_apb_pwdata & MASK_ACK_CFG;
        ADDR_NACK_CFG: nack_cfg_r <= i_apb_pwdata & MASK_NACK_CFG;
        ADDR_FCT_CFG: fct_cfg_r <= i_apb_pwdata & MASK_FCT_CFG;
        ADDR_SLOT_CFG: slot_cfg_r <= i_apb_pwdata & MASK_SLOT_CFG;
        ADDR_BCAST_CFG: bcast_cfg_r <= i_apb_pwdata & MASK_BCAST_CFG;
        default: ;
      endcase
    end
  end

  // Write lane shadows
  for (genvar l = 0; l < MAX_LANES; l++) begin : g_lane
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_cfg_r[l] <= (l < LANES) ? RESET_LANE_CFG : RESET_LANE_CFG_ABSENT;
      end else if (user_write && lane_hit && lane_index == 3'(l)) begin
        lane_cfg_r[l] <= i_apb_pwdata & MASK_LANE_CFG;
      end
    end
  end

  // Write VC shadows
  for (genvar v = 0; v < VCS; v++) begin : g_vc
    logic vc_write;
    assign vc_write = user_write && vc_hit && vc_index == 3'(v);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vc_cfg_r[v]       <= RESET_VC_CFG;
        vc_threshold_r[v] <= RESET_VC_THRESHOLD;
        vc_slots_lo_r[v]  <= RESET_VC_SLOTS;
        vc_slots_hi_r[v]  <= RESET_VC_SLOTS;
      end else if (vc_write) begin
        case (vc_register)
          ADDR_VC_CFG[3:0]:       vc_cfg_r[v] <= i_apb_pwdata & MASK_VC_CFG;
          ADDR_VC_THRESHOLD[3:0]: vc_threshold_r[v] <= i_apb_pwdata & MASK_VC_THRESHOLD;
          ADDR_VC_SLOTS_LO[3:0]:  vc_slots_lo_r[v] <= i_apb_pwdata;
          ADDR_VC_SLOTS_HI[3:0]:  vc_slots_hi_r[v] <= i_apb_pwdata;
          default:                ;
        endcase
      end
    end
  end

  // Assemble the shadow configuration
  always_comb begin
    shadow_cfg = cfg_global(
      link_cfg_r,
      error_cfg_r,
      quiet_cfg_r,
      ack_cfg_r,
      nack_cfg_r,
      fct_cfg_r,
      slot_cfg_r,
      bcast_cfg_r
    );
    for (int l = 0; l < MAX_LANES; l++) begin
      shadow_cfg.role[l] = lane_cfg_r[l][1:0];
      shadow_cfg.dir[l] = lane_cfg_r[l][3:2];
      shadow_cfg.standby[l] = lane_cfg_r[l][4];
    end
    for (int v = 0; v < MAX_VCS; v++) begin
      if (v < VCS) begin
        shadow_cfg.vc[v] =
            cfg_vc(vc_cfg_r[v], vc_threshold_r[v], vc_slots_lo_r[v], vc_slots_hi_r[v]);
      end else begin
        shadow_cfg.vc[v] = cfg_vc(RESET_VC_CFG, RESET_VC_THRESHOLD, RESET_VC_SLOTS, RESET_VC_SLOTS);
      end
    end
  end

  // Commit
  assign commit_write = user_write && word_address == ADDR_COMMIT && i_apb_pwdata[0];
  assign commit_done = commit_status_r == COMMIT_PENDING && i_result_valid && !i_result_refused;
  assign commit_refused = commit_status_r == COMMIT_PENDING &&
      ((i_result_valid && i_result_refused) || (!i_result_valid && !i_link_alive));

  // A pending commit is refused when the link side is seen in reset, because the
  // link side then returns to its reset configuration and sends no result.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_status_r <= COMMIT_NONE;
      commit_send_r   <= 1'b0;
    end else begin
      if (commit_write && commit_status_r != COMMIT_PENDING) begin
        commit_status_r <= COMMIT_PENDING;
        commit_send_r   <= 1'b1;
      end else if (commit_done) begin
        commit_status_r <= COMMIT_DONE;
      end else if (commit_refused) begin
        commit_status_r <= COMMIT_REFUSED;
        commit_send_r   <= 1'b0;
      end else if (i_commit_ready) begin
        commit_send_r <= 1'b0;
      end
    end
  end

  // Capture the shadows at the COMMIT write
  always_ff @(posedge i_clk) begin
    if (commit_write && commit_status_r != COMMIT_PENDING) begin
      commit_cfg_r <= shadow_cfg;
    end
  end

  assign o_commit_valid = commit_send_r;
  assign o_commit_cfg   = commit_cfg_r;

  // Interrupt status
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMMIT_DONE] = commit_done;
    irq_set[IRQ_COMMIT_REFUSED] = commit_refused;
    if (i_event_valid) begin
      irq_set[IRQ_BITS-1:LINK_IRQ_FIRST] = i_events;
    end
    if (i_user_edac_fail != 2'd0) begin
      irq_set[IRQ_EDAC_FAIL] = 1'b1;
    end

    irq_clear = '0;
    irq_enable_nxt = irq_enable_r;
    if (user_write && word_address == ADDR_IRQ_STATUS) begin
      irq_clear = IRQ_BITS'(i_apb_pwdata & MASK_IRQ);
    end
    if (user_write && word_address == ADDR_IRQ_ENABLE) begin
      irq_enable_nxt = IRQ_BITS'(i_apb_pwdata & MASK_IRQ);
    end

    // A new event wins over a clear in the same cycle
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // Read user registers
  always_comb begin
    read_data = '0;
    case (word_address)
      ADDR_ID:            read_data = RESET_ID;
      ADDR_BUILD:         read_data = BUILD;
      ADDR_LINK_CFG:      read_data = link_cfg_r;
      ADDR_COMMIT_STATUS: read_data = 32'(commit_status_r);
      ADDR_IRQ_STATUS:    read_data = 32'(irq_status_r);
      ADDR_IRQ_ENABLE:    read_data = 32'(irq_enable_r);
      ADDR_ERROR_CFG:     read_data = error_cfg_r;
      ADDR_QUIET_CFG:     read_data = quiet_cfg_r;
      ADDR_ACK_CFG:       read_data = ack_cfg_r;
      ADDR_NACK_CFG:      read_data = nack_cfg_r;
      ADDR_FCT_CFG:       read_data = fct_cfg_r;
      ADDR_SLOT_CFG:      read_data = slot_cfg_r;
      ADDR_BCAST_CFG:     read_data = bcast_cfg_r;
      default: begin
        if (lane_hit) begin
          read_data = lane_cfg_r[lane_index];
        end
        for (int v = 0; v < VCS; v++) begin
          if (vc_hit && vc_index == 3'(v)) begin
            case (vc_register)
              ADDR_VC_CFG[3:0]:       read_data = vc_cfg_r[v];
              ADDR_VC_THRESHOLD[3:0]: read_data = vc_threshold_r[v];
              ADDR_VC_SLOTS_LO[3:0]:  read_data = vc_slots_lo_r[v];
              ADDR_VC_SLOTS_HI[3:0]:  read_data = vc_slots_hi_r[v];
              default:                ;
            endcase
          end
        end
      end
    endcase
  end

  // Link register access
  // The timeout is taken one cycle early, because the flopped pready adds one.
  assign timed_out = (timer_r == TIMER_BITS'(LINK_TIMEOUT - 1));
  assign answer_match = i_answer_valid && (i_answer.tag == tag_r);
  assign link_done = access && link_busy_r && (answer_match || timed_out);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_busy_r    <= 1'b0;
      access_valid_r <= 1'b0;
      tag_r          <= '0;
      timer_r        <= '0;
    end else begin
      if (setup && link_address) begin
        link_busy_r    <= 1'b1;
        access_valid_r <= 1'b1;
        tag_r          <= tag_r + 1'b1;
        timer_r        <= '0;
      end else if (link_done) begin
        link_busy_r    <= 1'b0;
        access_valid_r <= 1'b0;
      end else if (link_busy_r) begin
        if (i_access_ready) begin
          access_valid_r <= 1'b0;
        end
        timer_r <= timer_r + 1'b1;
      end
    end
  end

  // Hold the request for the crossing
  always_ff @(posedge i_clk) begin
    if (setup && link_address) begin
      access_r.tag   <= tag_r + 1'b1;
      access_r.index <= i_apb_paddr[ACCESS_INDEX_MSB:2];
      access_r.write <= i_apb_pwrite;
      access_r.data  <= i_apb_pwdata;
    end
  end

  assign o_access_valid = access_valid_r;
  assign o_access = access_r;

  // Complete the APB access from flops
  // A user register completes in the first access cycle from data sampled in
  // the setup phase, and a link register in the cycle after its answer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= (setup && !link_address) || link_done;
      pslverr_r <= link_done && !answer_match;
      if (setup && !link_address) begin
        prdata_r <= read_data;
      end else if (link_done) begin
        prdata_r <= answer_match ? i_answer.data : '0;
      end
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // Gather EDAC counts for the link-side statistics
  assign edac_accept = o_edac_valid && i_edac_ready;
  assign edac_correct_base = edac_accept ? '0 : edac_correct_r;
  assign edac_fail_base = edac_accept ? '0 : edac_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edac_correct_r <= '0;
      edac_fail_r    <= '0;
    end else begin
      edac_correct_r <= saturate(edac_correct_base, i_user_edac_correct);
      edac_fail_r    <= saturate(edac_fail_base, i_user_edac_fail);
    end
  end

  function automatic edac_count_t saturate(edac_count_t count, logic [1:0] increment);
    logic [EDAC_COUNT_BITS:0] sum;
    sum = {1'b0, count} + (EDAC_COUNT_BITS + 1)'(increment);
    return sum[EDAC_COUNT_BITS] ? '1 : sum[EDAC_COUNT_BITS-1:0];
  endfunction

  assign o_edac_valid = (edac_correct_r != '0) || (edac_fail_r != '0);
  assign o_edac_counts.correct = edac_correct_r;
  assign o_edac_counts.fail = edac_fail_r;

`ifndef SYNTHESIS
  // APB completes only in the access phase
  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |-> access)
  else $error("pready outside the access phase");

  // APB signals hold while waiting
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && !o_apb_pready |=> i_apb_psel && i_apb_penable && $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata}
  ))
  else $error("APB request changed during wait states");

  // A link access completes within the timeout
  a_link_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_busy_r |-> timer_r <= TIMER_BITS'(LINK_TIMEOUT))
  else $error("link access timer ran past the timeout");

  // One commit in flight
  a_commit_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_send_r |-> commit_status_r == COMMIT_PENDING)
  else $error("commit sent while not pending");

  // Captured configuration holds while it is sent
  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_send_r |=> $stable(
      commit_cfg_r
  ) || !commit_send_r)
  else $error("commit bundle changed while sent");
`endif

endmodule
