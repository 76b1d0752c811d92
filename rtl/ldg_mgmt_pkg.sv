// Management register map

package ldg_mgmt_pkg;

  import ldg_pkg::*;

  typedef logic [11:0] address_t;
  typedef logic [31:0] register_t;

  // User-domain registers
  localparam address_t ADDR_ID = 12'h000;
  localparam address_t ADDR_BUILD = 12'h004;
  localparam address_t ADDR_LINK_CFG = 12'h008;
  localparam address_t ADDR_COMMIT = 12'h00C;
  localparam address_t ADDR_COMMIT_STATUS = 12'h010;
  localparam address_t ADDR_IRQ_STATUS = 12'h014;
  localparam address_t ADDR_IRQ_ENABLE = 12'h018;
  localparam address_t ADDR_ERROR_CFG = 12'h01C;
  localparam address_t ADDR_QUIET_CFG = 12'h020;
  localparam address_t ADDR_ACK_CFG = 12'h024;
  localparam address_t ADDR_NACK_CFG = 12'h028;
  localparam address_t ADDR_FCT_CFG = 12'h02C;
  localparam address_t ADDR_SLOT_CFG = 12'h030;
  localparam address_t ADDR_BCAST_CFG = 12'h034;
  localparam address_t ADDR_LANE_CFG = 12'h040;
  localparam address_t ADDR_VC_CFG = 12'h080;
  localparam address_t ADDR_VC_THRESHOLD = 12'h084;
  localparam address_t ADDR_VC_SLOTS_LO = 12'h088;
  localparam address_t ADDR_VC_SLOTS_HI = 12'h08C;

  // Link-domain registers
  localparam address_t ADDR_LINK_BASE = 12'h100;
  localparam address_t ADDR_LINK_STATUS = 12'h100;
  localparam address_t ADDR_LANE_STATE = 12'h104;
  localparam address_t ADDR_ISOLATION = 12'h108;
  localparam address_t ADDR_LANE_TABLE = 12'h10C;
  localparam address_t ADDR_LANE_INTERVAL = 12'h110;
  localparam address_t ADDR_RX_ERROR = 12'h180;
  localparam address_t ADDR_LANE_DISCONNECT = 12'h1A0;
  localparam address_t ADDR_RETRY = 12'h1C0;
  localparam address_t ADDR_CRC8_ERR = 12'h1C4;
  localparam address_t ADDR_CRC16_ERR = 12'h1C8;
  localparam address_t ADDR_EDAC_CORRECT = 12'h1CC;
  localparam address_t ADDR_EDAC_FAIL = 12'h1D0;
  localparam address_t ADDR_DROP_TX_RESET = 12'h1D4;
  localparam address_t ADDR_DROP_RX_RESET = 12'h1D8;
  localparam address_t ADDR_DROP_CONTINUATION = 12'h1DC;
  localparam address_t ADDR_BCAST_DROP = 12'h1E0;
  localparam address_t ADDR_BABBLE = 12'h1E4;

  // Reset values
  localparam register_t RESET_ID = 32'h4C44_4701;
  localparam register_t RESET_LINK_CFG = 32'h0000_4000;
  localparam register_t RESET_ERROR_CFG = 32'h0008_4000;
  localparam register_t RESET_QUIET_CFG = 32'd128;
  localparam register_t RESET_ACK_CFG = 32'h0200_0008;
  localparam register_t RESET_NACK_CFG = 32'h0100_0020;
  localparam register_t RESET_FCT_CFG = 32'd256;
  localparam register_t RESET_SLOT_CFG = 32'd64;
  localparam register_t RESET_BCAST_CFG = 32'h0000_0010;
  localparam register_t RESET_LANE_CFG = 32'h0000_0000;
  localparam register_t RESET_LANE_CFG_ABSENT = 32'h0000_0003;
  localparam register_t RESET_VC_CFG = 32'h0000_4000;
  localparam register_t RESET_VC_THRESHOLD = 32'h0000_0000;
  localparam register_t RESET_VC_SLOTS = 32'hFFFF_FFFF;

  // Writable bits
  localparam register_t MASK_LINK_CFG = 32'h0000_FF01;
  localparam register_t MASK_IRQ = 32'h0000_00FF;
  localparam register_t MASK_ERROR_CFG = 32'h00FF_FFFF;
  localparam register_t MASK_QUIET_CFG = 32'h0000_0FFF;
  localparam register_t MASK_ACK_CFG = 32'h0FFF_00FF;
  localparam register_t MASK_NACK_CFG = 32'h0FFF_00FF;
  localparam register_t MASK_FCT_CFG = 32'h0000_0FFF;
  localparam register_t MASK_SLOT_CFG = 32'h0000_0FFF;
  localparam register_t MASK_BCAST_CFG = 32'hFFFF_00FF;
  localparam register_t MASK_LANE_CFG = 32'h0000_001F;
  localparam register_t MASK_VC_CFG = 32'h0000_FF07;
  localparam register_t MASK_VC_THRESHOLD = 32'h0000_FFFF;

  // Smallest ALIGN_INTERVAL that LINK_CFG stores
  // A shorter interval lets a joining lane lock onto the wrong ALIGN pair.
  localparam logic [7:0] ALIGN_INTERVAL_MIN = 8'd40;

  function automatic register_t clamp_link_cfg(register_t value);
    register_t clamped;
    clamped = value;
    if (clamped[15:8] < ALIGN_INTERVAL_MIN) begin
      clamped[15:8] = ALIGN_INTERVAL_MIN;
    end
    return clamped;
  endfunction

  // COMMIT_STATUS codes
  typedef enum logic [1:0] {
    COMMIT_NONE = 2'd0,
    COMMIT_PENDING = 2'd1,
    COMMIT_DONE = 2'd2,
    COMMIT_REFUSED = 2'd3
  } commit_status_e;

  // IRQ_STATUS bits
  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_COMMIT_REFUSED = 1;
  localparam int IRQ_LANE_DISCONNECT = 2;
  localparam int IRQ_LINK_UP = 3;
  localparam int IRQ_LINK_DOWN = 4;
  localparam int IRQ_EDAC_FAIL = 5;
  localparam int IRQ_BABBLE = 6;
  localparam int IRQ_BCAST_DROP = 7;
  localparam int IRQ_BITS = 8;

  // Link events carried to IRQ_STATUS, bits 2 to 7
  localparam int LINK_IRQ_FIRST = IRQ_LANE_DISCONNECT;
  localparam int LINK_IRQ_BITS = IRQ_BITS - LINK_IRQ_FIRST;

  // Link register access, as carried across
  localparam int ACCESS_TAG_BITS = 2;
  localparam int ACCESS_INDEX_BITS = 6;

  typedef struct packed {
    logic [ACCESS_TAG_BITS-1:0]   tag;
    logic [ACCESS_INDEX_BITS-1:0] index;
    logic                         write;
    register_t                    data;
  } access_t;

  typedef struct packed {
    logic [ACCESS_TAG_BITS-1:0] tag;
    register_t                  data;
  } answer_t;

  // User-domain EDAC counts, as carried across
  localparam int EDAC_COUNT_BITS = 8;

  typedef struct packed {
    logic [EDAC_COUNT_BITS-1:0] correct;
    logic [EDAC_COUNT_BITS-1:0] fail;
  } edac_counts_t;

  // Field extraction shared by the shadow capture and the link reset value
  // Registers are passed whole, so bits outside the fields go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic link_cfg_t cfg_global(
      register_t link_cfg, register_t error_cfg, register_t quiet_cfg, register_t ack_cfg,
      register_t nack_cfg, register_t fct_cfg, register_t slot_cfg, register_t bcast_cfg);
    link_cfg_t cfg;
    cfg = '0;
    cfg.master = link_cfg[0];
    cfg.align_interval = link_cfg[15:8];
    cfg.error_window = error_cfg[15:0];
    cfg.error_threshold = error_cfg[23:16];
    cfg.quiet_time = quiet_cfg[11:0];
    cfg.ack_gap = ack_cfg[7:0];
    cfg.ack_timeout = ack_cfg[27:16];
    cfg.nack_repeat = nack_cfg[7:0];
    cfg.recovery_timeout = nack_cfg[27:16];
    cfg.fct_refresh = fct_cfg[11:0];
    cfg.slot_period = slot_cfg[11:0];
    cfg.bcast_reservation = bcast_cfg[7:0];
    cfg.bcast_threshold = bcast_cfg[31:16];
    return cfg;
  endfunction

  function automatic vc_cfg_t cfg_vc(register_t vc_cfg, register_t vc_threshold,
                                     register_t slots_lo, register_t slots_hi);
    vc_cfg_t cfg;
    cfg.priority_level = vc_cfg[2:0];
    cfg.reservation = vc_cfg[15:8];
    cfg.babble_threshold = vc_threshold[15:0];
    cfg.slot_mask = {slots_hi, slots_lo};
    return cfg;
  endfunction

  // Active configuration after a link reset
  function automatic link_cfg_t cfg_reset(int lanes);
    link_cfg_t cfg;
    register_t lane_cfg;
    cfg = cfg_global(
        RESET_LINK_CFG,
        RESET_ERROR_CFG,
        RESET_QUIET_CFG,
        RESET_ACK_CFG,
        RESET_NACK_CFG,
        RESET_FCT_CFG,
        RESET_SLOT_CFG,
        RESET_BCAST_CFG
    );
    for (int l = 0; l < MAX_LANES; l++) begin
      lane_cfg = (l < lanes) ? RESET_LANE_CFG : RESET_LANE_CFG_ABSENT;
      cfg.role[l] = lane_cfg[1:0];
      cfg.dir[l] = lane_cfg[3:2];
      cfg.standby[l] = lane_cfg[4];
    end
    for (int v = 0; v < MAX_VCS; v++) begin
      cfg.vc[v] = cfg_vc(RESET_VC_CFG, RESET_VC_THRESHOLD, RESET_VC_SLOTS, RESET_VC_SLOTS);
    end
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
