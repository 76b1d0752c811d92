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

  // Selects of the global registers
  localparam int SELECT_ID = 0;
  localparam int SELECT_BUILD = 1;
  localparam int SELECT_LINK_CFG = 2;
  localparam int SELECT_COMMIT = 3;
  localparam int SELECT_COMMIT_STATUS = 4;
  localparam int SELECT_IRQ_STATUS = 5;
  localparam int SELECT_IRQ_ENABLE = 6;
  localparam int SELECT_ERROR_CFG = 7;
  localparam int SELECT_QUIET_CFG = 8;
  localparam int SELECT_ACK_CFG = 9;
  localparam int SELECT_NACK_CFG = 10;
  localparam int SELECT_FCT_CFG = 11;
  localparam int SELECT_SLOT_CFG = 12;
  localparam int SELECT_BCAST_CFG = 13;
  localparam int GLOBAL_SELECTS = 14;

  // Selects of the four registers of a VC
  localparam int VC_FIELDS = 4;
  localparam int FIELD_CFG = 0;
  localparam int FIELD_THRESHOLD = 1;
  localparam int FIELD_SLOTS_LO = 2;
  localparam int FIELD_SLOTS_HI = 3;

  typedef logic [EDAC_COUNT_BITS-1:0] edac_count_t;

  // APB phases
  logic setup;
  logic access;
  logic link_address;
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

  // Decoded in the setup phase
  logic lane_hit;
  logic [2:0] lane_index;
  logic vc_hit;
  logic [2:0] vc_index;
  logic [3:0] vc_register;
  logic [GLOBAL_SELECTS-1:0] global_select_nxt;
  logic [MAX_LANES-1:0] lane_select_nxt;
  logic [VCS-1:0] vc_select_nxt;
  logic [VC_FIELDS-1:0] field_select_nxt;

  // Registered selects of the access phase
  logic user_write_r;
  logic user_read_r;
  logic [GLOBAL_SELECTS-1:0] global_select_r;
  logic [MAX_LANES-1:0] lane_select_r;
  logic [VCS-1:0] vc_select_r;
  logic [VC_FIELDS-1:0] field_select_r;
  register_t write_data_r;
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

  assign lane_hit = (word_address[11:5] == ADDR_LANE_CFG[11:5]);
  assign lane_index = word_address[4:2];

  // VC registers repeat every 16 bytes
  assign vc_hit = (word_address[11:7] == ADDR_VC_CFG[11:7]) && ({1'b0, word_address[6:4]} < 4'(VCS));
  assign vc_index = word_address[6:4];
  assign vc_register = word_address[3:0];

  always_comb begin
    global_select_nxt = '0;
    case (word_address)
      ADDR_ID:            global_select_nxt[SELECT_ID] = 1'b1;
      ADDR_BUILD:         global_select_nxt[SELECT_BUILD] = 1'b1;
      ADDR_LINK_CFG:      global_select_nxt[SELECT_LINK_CFG] = 1'b1;
      ADDR_COMMIT:        global_select_nxt[SELECT_COMMIT] = 1'b1;
      ADDR_COMMIT_STATUS: global_select_nxt[SELECT_COMMIT_STATUS] = 1'b1;
      ADDR_IRQ_STATUS:    global_select_nxt[SELECT_IRQ_STATUS] = 1'b1;
      ADDR_IRQ_ENABLE:    global_select_nxt[SELECT_IRQ_ENABLE] = 1'b1;
      ADDR_ERROR_CFG:     global_select_nxt[SELECT_ERROR_CFG] = 1'b1;
      ADDR_QUIET_CFG:     global_select_nxt[SELECT_QUIET_CFG] = 1'b1;
      ADDR_ACK_CFG:       global_select_nxt[SELECT_ACK_CFG] = 1'b1;
      ADDR_NACK_CFG:      global_select_nxt[SELECT_NACK_CFG] = 1'b1;
      ADDR_FCT_CFG:       global_select_nxt[SELECT_FCT_CFG] = 1'b1;
      ADDR_SLOT_CFG:      global_select_nxt[SELECT_SLOT_CFG] = 1'b1;
      ADDR_BCAST_CFG:     global_select_nxt[SELECT_BCAST_CFG] = 1'b1;
      default:            ;
    endcase

    for (int l = 0; l < MAX_LANES; l++) begin
      lane_select_nxt[l] = lane_hit && lane_index == 3'(l);
    end
    for (int v = 0; v < VCS; v++) begin
      vc_select_nxt[v] = vc_hit && vc_index == 3'(v);
    end
    field_select_nxt = '0;
    case (vc_register)
      ADDR_VC_CFG[3:0]:       field_select_nxt[FIELD_CFG] = 1'b1;
      ADDR_VC_THRESHOLD[3:0]: field_select_nxt[FIELD_THRESHOLD] = 1'b1;
      ADDR_VC_SLOTS_LO[3:0]:  field_select_nxt[FIELD_SLOTS_LO] = 1'b1;
      ADDR_VC_SLOTS_HI[3:0]:  field_select_nxt[FIELD_SLOTS_HI] = 1'b1;
      default:                ;
    endcase
  end

  // Register the selects and write data in the setup phase. The access phase
  // that follows, with no wait state for a user register, then takes its write
  // enable and read select from flops rather than from the APB inputs. The
  // selects and data are sampled every cycle with no enable, because they are
  // used only while user_write_r or user_read_r is set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      user_write_r <= 1'b0;
      user_read_r  <= 1'b0;
    end else begin
      user_write_r <= setup && i_apb_pwrite && !link_address;
      user_read_r  <= setup && !link_address;
    end
  end

  always_ff @(posedge i_clk) begin
    global_select_r <= global_select_nxt;
    lane_select_r   <= lane_select_nxt;
    vc_select_r     <= vc_select_nxt;
    field_select_r  <= field_select_nxt;
    write_data_r    <= i_apb_pwdata;
  end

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
    end else if (user_write_r) begin
      if (global_select_r[SELECT_LINK_CFG]) begin
        link_cfg_r <= clamp_link_cfg(write_data_r & MASK_LINK_CFG);
      end
      if (global_select_r[SELECT_ERROR_CFG]) begin
        error_cfg_r <= write_data_r & MASK_ERROR_CFG;
      end
      if (global_select_r[SELECT_QUIET_CFG]) begin
        quiet_cfg_r <= write_data_r & MASK_QUIET_CFG;
      end
      if (global_select_r[SELECT_ACK_CFG]) begin
        ack_cfg_r <= write_data_r & MASK_ACK_CFG;
      end
      if (global_select_r[SELECT_NACK_CFG]) begin
        nack_cfg_r <= write_data_r & MASK_NACK_CFG;
      end
      if (global_select_r[SELECT_FCT_CFG]) begin
        fct_cfg_r <= write_data_r & MASK_FCT_CFG;
      end
      if (global_select_r[SELECT_SLOT_CFG]) begin
        slot_cfg_r <= write_data_r & MASK_SLOT_CFG;
      end
      if (global_select_r[SELECT_BCAST_CFG]) begin
        bcast_cfg_r <= write_data_r & MASK_BCAST_CFG;
      end
    end
  end

  // Write lane shadows
  for (genvar l = 0; l < MAX_LANES; l++) begin : g_lane
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_cfg_r[l] <= (l < LANES) ? RESET_LANE_CFG : RESET_LANE_CFG_ABSENT;
      end else if (user_write_r && lane_select_r[l]) begin
        lane_cfg_r[l] <= write_data_r & MASK_LANE_CFG;
      end
    end
  end

  // Write VC shadows
  for (genvar v = 0; v < VCS; v++) begin : g_vc
    logic vc_write;
    assign vc_write = user_write_r && vc_select_r[v];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vc_cfg_r[v]       <= RESET_VC_CFG;
        vc_threshold_r[v] <= RESET_VC_THRESHOLD;
        vc_slots_lo_r[v]  <= RESET_VC_SLOTS;
        vc_slots_hi_r[v]  <= RESET_VC_SLOTS;
      end else if (vc_write) begin
        if (field_select_r[FIELD_CFG]) begin
          vc_cfg_r[v] <= write_data_r & MASK_VC_CFG;
        end
        if (field_select_r[FIELD_THRESHOLD]) begin
          vc_threshold_r[v] <= write_data_r & MASK_VC_THRESHOLD;
        end
        if (field_select_r[FIELD_SLOTS_LO]) begin
          vc_slots_lo_r[v] <= write_data_r;
        end
        if (field_select_r[FIELD_SLOTS_HI]) begin
          vc_slots_hi_r[v] <= write_data_r;
        end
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
  assign commit_write = user_write_r && global_select_r[SELECT_COMMIT] && write_data_r[0];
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
    if (user_write_r && global_select_r[SELECT_IRQ_STATUS]) begin
      irq_clear = IRQ_BITS'(write_data_r & MASK_IRQ);
    end
    if (user_write_r && global_select_r[SELECT_IRQ_ENABLE]) begin
      irq_enable_nxt = IRQ_BITS'(write_data_r & MASK_IRQ);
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

  // Read user registers in the access phase
  always_comb begin
    read_data = '0;
    if (global_select_r[SELECT_ID]) read_data |= RESET_ID;
    if (global_select_r[SELECT_BUILD]) read_data |= BUILD;
    if (global_select_r[SELECT_LINK_CFG]) read_data |= link_cfg_r;
    if (global_select_r[SELECT_COMMIT_STATUS]) read_data |= 32'(commit_status_r);
    if (global_select_r[SELECT_IRQ_STATUS]) read_data |= 32'(irq_status_r);
    if (global_select_r[SELECT_IRQ_ENABLE]) read_data |= 32'(irq_enable_r);
    if (global_select_r[SELECT_ERROR_CFG]) read_data |= error_cfg_r;
    if (global_select_r[SELECT_QUIET_CFG]) read_data |= quiet_cfg_r;
    if (global_select_r[SELECT_ACK_CFG]) read_data |= ack_cfg_r;
    if (global_select_r[SELECT_NACK_CFG]) read_data |= nack_cfg_r;
    if (global_select_r[SELECT_FCT_CFG]) read_data |= fct_cfg_r;
    if (global_select_r[SELECT_SLOT_CFG]) read_data |= slot_cfg_r;
    if (global_select_r[SELECT_BCAST_CFG]) read_data |= bcast_cfg_r;
    for (int l = 0; l < MAX_LANES; l++) begin
      if (lane_select_r[l]) read_data |= lane_cfg_r[l];
    end
    for (int v = 0; v < VCS; v++) begin
      if (vc_select_r[v]) begin
        if (field_select_r[FIELD_CFG]) read_data |= vc_cfg_r[v];
        if (field_select_r[FIELD_THRESHOLD]) read_data |= vc_threshold_r[v];
        if (field_select_r[FIELD_SLOTS_LO]) read_data |= vc_slots_lo_r[v];
        if (field_select_r[FIELD_SLOTS_HI]) read_data |= vc_slots_hi_r[v];
      end
    end
  end

  // Link register access
  // The timeout is taken one cycle early, because the flopped pready adds one.
  // A busy link access is always in its access phase, so the end of the access
  // is taken from flops alone.
  assign timed_out = (timer_r == TIMER_BITS'(LINK_TIMEOUT - 1));
  assign answer_match = i_answer_valid && (i_answer.tag == tag_r);
  assign link_done = link_busy_r && (answer_match || timed_out);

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
  // A user register completes in the first access cycle and reads through the
  // registered selects. A link register completes in the cycle after its answer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= (setup && !link_address) || link_done;
      pslverr_r <= link_done && !answer_match;
      if (link_done) begin
        prdata_r <= answer_match ? i_answer.data : '0;
      end
    end
  end

  assign o_apb_pready = pready_r;
  assign o_apb_prdata = user_read_r ? read_data : prdata_r;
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
  // The registered selects rely on a setup phase being followed by its access phase
  a_apb_access_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access && $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata}
  ))
  else $error("APB setup phase not followed by its access phase");

  // A user access completes in its first access cycle
  a_user_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) user_read_r |-> o_apb_pready)
  else $error("user register access without pready");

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
