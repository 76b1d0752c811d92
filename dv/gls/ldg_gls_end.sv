// Netlist test end: one ldg_top with its APB host, traffic and checks

module ldg_gls_end #(
    parameter int LANES = 1,
    parameter int VCS = 1,
    parameter int RX_FRAMES = 16,
    parameter int TX_FRAMES = 4,
    parameter int END_ID = 0,
    parameter int FAR_ID = 1,
    parameter int SEED = 1,
    parameter int PACKETS = 24,
    parameter int MAX_LENGTH = 160,
    parameter int GAP_PERCENT = 20,
    parameter int READY_PERCENT = 60
) (
    input logic i_link_clk,
    input logic i_link_rst_n,
    input logic i_user_clk,
    input logic i_user_rst_n,

    output wire [LANES*32-1:0] o_phy_tx_data,
    output wire [ LANES*4-1:0] o_phy_tx_k,
    output wire [   LANES-1:0] o_phy_tx_quiet,
    output wire [   LANES-1:0] o_phy_pd,
    input  wire [LANES*32-1:0] i_phy_rx_data,
    input  wire [ LANES*4-1:0] i_phy_rx_k,
    input  wire [ LANES*4-1:0] i_phy_rx_cv,
    input  wire [   LANES-1:0] i_phy_rx_lol,

    input logic i_traffic
);

  localparam int BEAT_BYTES = 4 * LANES;
  localparam int BEAT_BITS = 8 * BEAT_BYTES;
  localparam int FRAME_WORDS = ((32 * LANES < 64 ? 32 * LANES : 64) / LANES) * LANES;
  localparam int MAX_REPORTS = 20;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_LINK_CFG = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_COMMIT_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_LINK_STATUS = 12'h100;
  localparam logic [11:0] REG_LANE_STATE = 12'h104;
  localparam logic [11:0] REG_RX_ERROR = 12'h180;
  localparam logic [11:0] REG_LANE_DISCONNECT = 12'h1A0;
  localparam logic [11:0] REG_RETRY = 12'h1C0;
  localparam logic [11:0] REG_BABBLE = 12'h1E4;

  localparam logic [31:0] ID_VALUE = 32'h4C44_4701;
  localparam logic [31:0] IRQ_COMMIT_DONE = 32'h01;
  localparam logic [31:0] IRQ_LINK_UP = 32'h08;
  localparam logic [1:0] COMMIT_PENDING = 2'd1;
  localparam logic [1:0] COMMIT_DONE = 2'd2;
  localparam logic [2:0] LANE_ACTIVE = 3'd5;
  localparam int LINK_UP_BIT = 24;

  // Port signals
  logic [VCS-1:0] tx_tvalid;
  wire [VCS-1:0] tx_tready;
  logic [VCS*BEAT_BITS-1:0] tx_tdata;
  logic [VCS*BEAT_BYTES-1:0] tx_tkeep;
  logic [VCS-1:0] tx_tlast;
  logic [VCS-1:0] tx_tuser;
  wire [VCS-1:0] rx_tvalid;
  logic [VCS-1:0] rx_tready;
  wire [VCS*BEAT_BITS-1:0] rx_tdata;
  wire [VCS*BEAT_BYTES-1:0] rx_tkeep;
  wire [VCS-1:0] rx_tlast;
  wire [VCS-1:0] rx_tuser;
  wire bc_tx_ready;
  wire bc_rx_valid;
  wire [7:0] bc_rx_channel;
  wire [63:0] bc_rx_data;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  wire apb_pready;
  wire [31:0] apb_prdata;
  wire apb_pslverr;
  wire irq;

  // Test state
  int errors = 0;
  int delivered = 0;
  int unsigned random_state[2];
  int unsigned sent_packet[VCS];
  int sent_offset[VCS];
  logic [VCS-1:0] sent_taken;
  int unsigned got_packet[VCS];
  int got_offset[VCS];
  int link_reset_edges = 0;
  int user_reset_edges = 0;
  bit link_released = 1'b0;
  bit user_released = 1'b0;

  initial begin
    random_state[0] = SEED * 32'h9E37_79B9 + 2 * END_ID + 1;
    random_state[1] = SEED * 32'h9E37_79B9 + 2 * END_ID + 2;
    tx_tvalid = '0;
    tx_tdata = '0;
    tx_tkeep = '0;
    tx_tlast = '0;
    tx_tuser = '0;
    rx_tready = '0;
    sent_taken = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    for (int v = 0; v < VCS; v++) begin
      sent_packet[v] = 0;
      sent_offset[v] = 0;
      got_packet[v]  = 0;
      got_offset[v]  = 0;
    end
  end

  // A netlist has its parameters built in and takes none
`ifdef LDG_GLS_NETLIST
  ldg_top u_top (
`else
  ldg_top #(
      .LANES(LANES),
      .VCS(VCS),
      .RX_FRAMES(RX_FRAMES),
      .TX_FRAMES(TX_FRAMES)
  ) u_top (
`endif
      .i_link_clk     (i_link_clk),
      .i_link_rst_n   (i_link_rst_n),
      .i_user_clk     (i_user_clk),
      .i_user_rst_n   (i_user_rst_n),
      .o_phy_tx_data  (o_phy_tx_data),
      .o_phy_tx_k     (o_phy_tx_k),
      .o_phy_tx_quiet (o_phy_tx_quiet),
      .o_phy_pd       (o_phy_pd),
      .i_phy_rx_data  (i_phy_rx_data),
      .i_phy_rx_k     (i_phy_rx_k),
      .i_phy_rx_cv    (i_phy_rx_cv),
      .i_phy_rx_lol   (i_phy_rx_lol),
      .i_tx_tvalid    (tx_tvalid),
      .o_tx_tready    (tx_tready),
      .i_tx_tdata     (tx_tdata),
      .i_tx_tkeep     (tx_tkeep),
      .i_tx_tlast     (tx_tlast),
      .i_tx_tuser     (tx_tuser),
      .o_rx_tvalid    (rx_tvalid),
      .i_rx_tready    (rx_tready),
      .o_rx_tdata     (rx_tdata),
      .o_rx_tkeep     (rx_tkeep),
      .o_rx_tlast     (rx_tlast),
      .o_rx_tuser     (rx_tuser),
      .i_bc_tx_valid  (1'b0),
      .o_bc_tx_ready  (bc_tx_ready),
      .i_bc_tx_channel(8'd0),
      .i_bc_tx_data   (64'd0),
      .o_bc_rx_valid  (bc_rx_valid),
      .i_bc_rx_ready  (1'b1),
      .o_bc_rx_channel(bc_rx_channel),
      .o_bc_rx_data   (bc_rx_data),
      .i_apb_psel     (apb_psel),
      .i_apb_penable  (apb_penable),
      .i_apb_pwrite   (apb_pwrite),
      .i_apb_paddr    (apb_paddr),
      .i_apb_pwdata   (apb_pwdata),
      .i_apb_pstrb    (4'hF),
      .i_apb_pprot    (3'd0),
      .o_apb_pready   (apb_pready),
      .o_apb_prdata   (apb_prdata),
      .o_apb_pslverr  (apb_pslverr),
      .o_irq          (irq)
  );

  function automatic string end_name();
    return END_ID == 0 ? "A" : "B";
  endfunction

  function automatic void error(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR end %s at %0t: %s", end_name(), $time, message);
  endfunction

  // Draw from a xorshift generator, one for the sources and one for the sinks
  function automatic int unsigned draw(input int generator, input int unsigned range);
    random_state[generator] ^= random_state[generator] << 13;
    random_state[generator] ^= random_state[generator] >> 17;
    random_state[generator] ^= random_state[generator] << 5;
    return random_state[generator] % range;
  endfunction

  // Derive lengths and payload from the packet number, so the far end needs no copy
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x ^= x >> 16;
    x *= 32'h7FEB_352D;
    x ^= x >> 15;
    x *= 32'h846C_A68B;
    x ^= x >> 16;
    return x;
  endfunction

  function automatic int packet_length(input int source, input int vc, input int packet);
    return 1 + int'(mix({8'(SEED), 4'(source), 4'(vc), 16'(packet)}) % MAX_LENGTH);
  endfunction

  function automatic logic [7:0] payload_byte(input int source, input int vc, input int packet,
                                              input int index);
    logic [31:0] hash;
    hash = mix(mix({8'(SEED), 4'(source), 4'(vc), 16'(packet)}) ^ 32'(index));
    return hash[7:0];
  endfunction

  function automatic logic [BEAT_BYTES-1:0] keep_mask(input int bytes);
    logic [BEAT_BYTES-1:0] mask;
    mask = '0;
    for (int b = 0; b < BEAT_BYTES; b++) mask[b] = b < bytes;
    return mask;
  endfunction

  // Transmit sources, one packet stream per VC
  task automatic present_beat(input int vc);
    int length;
    int offset;
    length = packet_length(END_ID, vc, sent_packet[vc]);
    offset = sent_offset[vc];
    for (int b = 0; b < BEAT_BYTES; b++)
      tx_tdata[vc*BEAT_BITS+8*b+:8] = (offset + b < length) ?
          payload_byte(END_ID, vc, sent_packet[vc], offset + b) : 8'h00;
    tx_tlast[vc] = offset + BEAT_BYTES >= length;
    tx_tkeep[vc*BEAT_BYTES+:BEAT_BYTES] = tx_tlast[vc] ? keep_mask(length - offset) : '1;
    tx_tuser[vc] = 1'b0;
    tx_tvalid[vc] = 1'b1;
  endtask

  always @(negedge i_user_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (sent_taken[v]) begin
        if (tx_tlast[v]) begin
          sent_packet[v]++;
          sent_offset[v] = 0;
        end else begin
          sent_offset[v] += BEAT_BYTES;
        end
        tx_tvalid[v] = 1'b0;
      end
      if (!tx_tvalid[v] && i_traffic && sent_packet[v] < PACKETS && draw(0, 100) >= GAP_PERCENT)
        present_beat(v);
    end
    #1;
    for (int v = 0; v < VCS; v++) sent_taken[v] = tx_tvalid[v] && tx_tready[v] === 1'b1;
  end

  // Receive sinks with random backpressure
  task automatic take_beat(input int vc);
    int   length;
    int   offset;
    int   packet;
    logic last;
    packet = int'(got_packet[vc]);
    offset = got_offset[vc];
    if (packet >= PACKETS) begin
      error($sformatf("vc %0d: beat after the last of %0d packets", vc, PACKETS));
      return;
    end
    length = packet_length(FAR_ID, vc, packet);
    last   = offset + BEAT_BYTES >= length;
    if (rx_tlast[vc] !== last)
      error($sformatf(
            "vc %0d packet %0d byte %0d: tlast %b, expected %b (length %0d)",
            vc,
            packet,
            offset,
            rx_tlast[vc],
            last,
            length
            ));
    if (rx_tkeep[vc*BEAT_BYTES+:BEAT_BYTES] !== (last ? keep_mask(length - offset) : '1))
      error($sformatf(
            "vc %0d packet %0d byte %0d: tkeep %b",
            vc,
            packet,
            offset,
            rx_tkeep[vc*BEAT_BYTES+:BEAT_BYTES]
            ));
    if (last && rx_tuser[vc] !== 1'b0)
      error($sformatf("vc %0d packet %0d: tuser %b on the last beat", vc, packet, rx_tuser[vc]));
    for (int b = 0; b < BEAT_BYTES && offset + b < length; b++)
      if (rx_tdata[vc*BEAT_BITS+8*b+:8] !== payload_byte(FAR_ID, vc, packet, offset + b))
        error($sformatf(
              "vc %0d packet %0d byte %0d: 0x%02x, expected 0x%02x",
              vc,
              packet,
              offset + b,
              rx_tdata[vc*BEAT_BITS+8*b+:8],
              payload_byte(
                  FAR_ID, vc, packet, offset + b
              )
              ));
    if (rx_tlast[vc] === 1'b1 || last) begin
      got_packet[vc]++;
      got_offset[vc] = 0;
      delivered++;
    end else begin
      got_offset[vc] += BEAT_BYTES;
    end
  endtask

  always @(negedge i_user_clk) begin
    for (int v = 0; v < VCS; v++) rx_tready[v] = draw(1, 100) < READY_PERCENT;
    #1;
    for (int v = 0; v < VCS; v++) if (rx_tready[v] && rx_tvalid[v] === 1'b1) take_beat(v);
    if (bc_rx_valid === 1'b1) error("broadcast message received, none was sent");
  end

  // Count edges in reset, and note the release
  always @(posedge i_link_clk) begin
    if (i_link_rst_n === 1'b0) link_reset_edges++;
    else if (link_reset_edges > 0) link_released = 1'b1;
  end

  always @(posedge i_user_clk) begin
    if (i_user_rst_n === 1'b0) user_reset_edges++;
    else if (user_reset_edges > 0) user_released = 1'b1;
  end

  // Control outputs, each with a tally of the checks it failed
  typedef enum int {
    OUT_PHY_TX_K,
    OUT_PHY_TX_QUIET,
    OUT_PHY_PD,
    OUT_PHY_TX_DATA,
    OUT_TX_TREADY,
    OUT_RX_TVALID,
    OUT_RX_TLAST,
    OUT_RX_TKEEP,
    OUT_RX_TUSER,
    OUT_RX_IDLE_FLAGS,
    OUT_BC_TX_READY,
    OUT_BC_RX_VALID,
    OUT_APB_PREADY,
    OUT_APB_PSLVERR,
    OUT_IRQ,
    OUT_PORTS_CLOSED,
    OUT_COUNT
  } output_e;

  int  x_count[OUT_COUNT];
  time x_first[OUT_COUNT];
  time x_last [OUT_COUNT];

  initial for (int i = 0; i < OUT_COUNT; i++) x_count[i] = 0;

  function automatic string output_name(input int index);
    case (index)
      OUT_PHY_TX_K: return "o_phy_tx_k";
      OUT_PHY_TX_QUIET: return "o_phy_tx_quiet";
      OUT_PHY_PD: return "o_phy_pd";
      OUT_PHY_TX_DATA: return "o_phy_tx_data while sending";
      OUT_TX_TREADY: return "o_tx_tready";
      OUT_RX_TVALID: return "o_rx_tvalid";
      OUT_RX_TLAST: return "o_rx_tlast";
      OUT_RX_TKEEP: return "o_rx_tkeep";
      OUT_RX_TUSER: return "o_rx_tuser";
      OUT_RX_IDLE_FLAGS: return "rx flags while not valid";
      OUT_BC_TX_READY: return "o_bc_tx_ready";
      OUT_BC_RX_VALID: return "o_bc_rx_valid";
      OUT_APB_PREADY: return "o_apb_pready";
      OUT_APB_PSLVERR: return "o_apb_pslverr";
      OUT_IRQ: return "o_irq";
      default: return "user ports closed in reset";
    endcase
  endfunction

  function automatic void check_output(input int index, input bit bad);
    if (!bad) return;
    if (x_count[index] == 0) begin
      x_first[index] = $time;
      error($sformatf("%s unknown or wrong", output_name(index)));
    end
    x_count[index]++;
    x_last[index] = $time;
  endfunction

  // Control outputs must be known from the fourth edge of a reset on, the
  // shortest reset allowed. The PHY data bus is data, and must only be known
  // while its lane sends.
  always @(negedge i_link_clk) begin
    #1;
    if (link_released || link_reset_edges >= 4) begin
      check_output(OUT_PHY_TX_K, $isunknown(o_phy_tx_k));
      check_output(OUT_PHY_TX_QUIET, $isunknown(o_phy_tx_quiet));
      check_output(OUT_PHY_PD, $isunknown(o_phy_pd));
      for (int l = 0; l < LANES; l++)
      check_output(OUT_PHY_TX_DATA,
                   o_phy_tx_quiet[l] === 1'b0 && o_phy_pd[l] === 1'b0 && $isunknown(
                   o_phy_tx_data[32*l+:32]));
    end
  end

  // Receive data, broadcast channel and data, and prdata are data, qualified
  // by their valid or pready. The user ports are closed from the first edge of
  // the user reset.
  always @(negedge i_user_clk) begin
    #1;
    if (user_released || user_reset_edges >= 4) begin
      check_output(OUT_TX_TREADY, $isunknown(tx_tready));
      check_output(OUT_RX_TVALID, $isunknown(rx_tvalid));
      check_output(OUT_RX_TLAST, $isunknown(rx_tlast));
      check_output(OUT_RX_TKEEP, $isunknown(rx_tkeep));
      check_output(OUT_RX_TUSER, $isunknown(rx_tuser));
      for (int v = 0; v < VCS; v++)
      check_output(OUT_RX_IDLE_FLAGS,
                   rx_tvalid[v] === 1'b0 &&
                     (rx_tlast[v] !== 1'b0 || rx_tuser[v] !== 1'b0 ||
                      rx_tkeep[v*BEAT_BYTES+:BEAT_BYTES] !== '1));
      check_output(OUT_BC_TX_READY, $isunknown(bc_tx_ready));
      check_output(OUT_BC_RX_VALID, $isunknown(bc_rx_valid));
      check_output(OUT_APB_PREADY, $isunknown(apb_pready));
      check_output(OUT_APB_PSLVERR, $isunknown(apb_pslverr));
      check_output(OUT_IRQ, $isunknown(irq));
    end
    if (!user_released && user_reset_edges >= 1)
      check_output(
          OUT_PORTS_CLOSED,
          tx_tready !== '0 || rx_tvalid !== '0 || bc_tx_ready !== 1'b0 || bc_rx_valid !== 1'b0);
  end

  // Print the tally of the control outputs
  task automatic report_outputs();
    string result;
    for (int i = 0; i < OUT_COUNT; i++) begin
      result = "ok";
      if (x_count[i] > 0)
        result = $sformatf("failed %0d checks from %0t to %0t", x_count[i], x_first[i], x_last[i]);
      $display("end %s: %-28s %s", end_name(), output_name(i), result);
    end
  endtask

  // APB transfer: setup cycle, then access cycles until pready
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waits;
    @(negedge i_user_clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = wdata;
    @(negedge i_user_clk);
    apb_penable = 1'b1;
    #1;
    waits = 0;
    while (apb_pready !== 1'b1 && waits < 200) begin
      @(negedge i_user_clk);
      #1;
      waits++;
    end
    rdata = apb_prdata;
    if (apb_pready !== 1'b1)
      error($sformatf("APB 0x%03x: no pready in %0d cycles", address, waits));
    else if (apb_pslverr !== 1'b0) error($sformatf("APB 0x%03x: pslverr %b", address, apb_pslverr));
    else if (!write && $isunknown(rdata)) error($sformatf("APB 0x%03x read %h", address, rdata));
    @(negedge i_user_clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] ignored;
    apb_access(1'b1, address, value, ignored);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] value);
    apb_access(1'b0, address, '0, value);
  endtask

  task automatic expect_read(input logic [11:0] address, input string name,
                             input logic [31:0] expected);
    logic [31:0] value;
    apb_read(address, value);
    if (value !== expected)
      error($sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, address, value, expected));
  endtask

  // Check the identity, set the master bit and interrupts, and commit
  task automatic configure(input bit master);
    logic [31:0] build;
    build = 32'(LANES) | 32'(VCS) << 4 | 32'(RX_FRAMES) << 8 | 32'(TX_FRAMES) << 16 |
        32'(FRAME_WORDS) << 24;
    expect_read(REG_ID, "ID", ID_VALUE);
    expect_read(REG_BUILD, "BUILD", build);
    apb_write(REG_LINK_CFG, 32'h0000_4000 | 32'(master));
    apb_write(REG_IRQ_ENABLE, IRQ_COMMIT_DONE | IRQ_LINK_UP);
    apb_write(REG_COMMIT, 32'd1);
    $display("end %s: ID and BUILD read, master %0d, commit written", end_name(), master);
  endtask

  // Poll LINK_STATUS until the link is up
  task automatic wait_link_up(input int max_polls);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      repeat (16) @(negedge i_user_clk);
      apb_read(REG_LINK_STATUS, status);
      polls++;
    end while (status[LINK_UP_BIT] !== 1'b1 && polls < max_polls);
    if (status[LINK_UP_BIT] !== 1'b1) error($sformatf("link not up, LINK_STATUS 0x%08x", status));
    else $display("end %s: link up at %0t", end_name(), $time);
  endtask

  task automatic wait_commit(input int max_polls);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_COMMIT_STATUS, status);
      polls++;
    end while (status[1:0] === COMMIT_PENDING && polls < max_polls);
    if (status[1:0] !== COMMIT_DONE) error($sformatf("COMMIT_STATUS %0d, expected done", status));
    else $display("end %s: commit done", end_name());
  endtask

  // Commit done and link up raise the interrupt, and clearing both lowers it
  task automatic check_interrupt();
    if (irq !== 1'b1) error($sformatf("o_irq %b with commit done and link up enabled", irq));
    expect_read(REG_IRQ_STATUS, "IRQ_STATUS", IRQ_COMMIT_DONE | IRQ_LINK_UP);
    apb_write(REG_IRQ_STATUS, IRQ_COMMIT_DONE | IRQ_LINK_UP);
    expect_read(REG_IRQ_STATUS, "IRQ_STATUS after clear", 32'd0);
    if (irq !== 1'b0) error($sformatf("o_irq %b after IRQ_STATUS was cleared", irq));
  endtask

  task automatic check_lanes();
    logic [31:0] map;
    logic [31:0] states;
    map = 32'((1 << LANES) - 1);
    states = '0;
    for (int l = 0; l < LANES; l++) states[3*l+:3] = LANE_ACTIVE;
    expect_read(REG_LINK_STATUS, "LINK_STATUS", 32'(1) << LINK_UP_BIT | map << 16 | map << 8 | map);
    expect_read(REG_LANE_STATE, "LANE_STATE", states);
  endtask

  // Every statistics counter reads zero after a clean run
  task automatic check_counters();
    for (int l = 0; l < LANES; l++) begin
      expect_read(REG_RX_ERROR + 12'(4 * l), $sformatf("RX_ERROR[%0d]", l), 32'd0);
      expect_read(REG_LANE_DISCONNECT + 12'(4 * l), $sformatf("LANE_DISCONNECT[%0d]", l), 32'd0);
    end
    for (int a = int'(REG_RETRY); a <= int'(REG_BABBLE); a += 4)
      expect_read(12'(a), $sformatf("counter 0x%03x", a), 32'd0);
    $display("end %s: statistics read", end_name());
  endtask

endmodule
