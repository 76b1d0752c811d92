// Ledger-MLI top-level testbench

module ldg_tb_top
  import ldg_tb_pkg::*;
  import ldg_tb_8b10b_pkg::*;
#(
    parameter int LANES = 1,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 16,
    parameter int TX_FRAMES = 4
);

  localparam int AB = 0;
  localparam int BA = 1;
  localparam int LIMIT_WORDS = (32 * LANES < 64) ? 32 * LANES : 64;
  localparam int FRAME_WORDS = LIMIT_WORDS - (LIMIT_WORDS % LANES);
  localparam int FRAME_ROWS = FRAME_WORDS / LANES;
  localparam int UNIT_ROWS = (64 + LANES - 1) / LANES;
  localparam int RX_REGION_ROWS = RX_FRAMES * UNIT_ROWS;
  localparam int MAX_SKEW = (LANES > 1) ? 16 : 0;
  localparam int ALIGN_INTERVAL = 64;
  localparam int ERROR_WINDOW = 16384;
  localparam int ERROR_THRESHOLD = 8;
  localparam int ACK_TIMEOUT = 512;
  localparam realtime USER_PERIOD = 10.4167ns;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_LINK_CFG = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_COMMIT_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_ERROR_CFG = 12'h01C;
  localparam logic [11:0] REG_LANE_CFG = 12'h040;
  localparam logic [11:0] REG_VC_CFG = 12'h080;
  localparam logic [11:0] REG_LINK_STATUS = 12'h100;
  localparam logic [11:0] REG_LANE_STATE = 12'h104;
  localparam logic [11:0] REG_ISOLATION = 12'h108;
  localparam logic [11:0] REG_LANE_INTERVAL = 12'h110;
  localparam logic [11:0] REG_RX_ERROR = 12'h180;
  localparam logic [11:0] REG_LANE_DISCONNECT = 12'h1A0;
  localparam logic [11:0] REG_RETRY = 12'h1C0;
  localparam logic [11:0] REG_CRC8_ERR = 12'h1C4;
  localparam logic [11:0] REG_CRC16_ERR = 12'h1C8;
  localparam logic [11:0] REG_EDAC_CORRECT = 12'h1CC;
  localparam logic [11:0] REG_EDAC_FAIL = 12'h1D0;
  localparam logic [11:0] REG_DROP_TX_RESET = 12'h1D4;
  localparam logic [11:0] REG_DROP_RX_RESET = 12'h1D8;
  localparam logic [11:0] REG_DROP_CONTINUATION = 12'h1DC;
  localparam logic [11:0] REG_BCAST_DROP = 12'h1E0;
  localparam logic [11:0] REG_BABBLE = 12'h1E4;

  localparam int LANE_STATE_ACTIVE = 5;

  // Clocks: one link clock, a user clock per end with its own phase
  logic link_clk = 1'b0;
  logic [ENDS-1:0] user_clk = '0;

  always #6.4ns link_clk = ~link_clk;

  initial begin
    #1.3ns;
    forever #(USER_PERIOD / 2) user_clk[END_A] = ~user_clk[END_A];
  end

  initial begin
    #4.1ns;
    forever #(USER_PERIOD / 2) user_clk[END_B] = ~user_clk[END_B];
  end

  logic [ENDS-1:0] link_rst_n = '0;
  logic [ENDS-1:0] user_rst_n = '0;

  // PHY side
  wire [LANES-1:0][31:0] phy_tx_data[ENDS];
  wire [LANES-1:0][3:0] phy_tx_k[ENDS];
  wire [LANES-1:0] phy_tx_quiet[ENDS];
  wire [LANES-1:0] phy_pd[ENDS];
  wire [LANES-1:0][31:0] phy_rx_data[ENDS];
  wire [LANES-1:0][3:0] phy_rx_k[ENDS];
  wire [LANES-1:0][3:0] phy_rx_cv[ENDS];
  wire [LANES-1:0] phy_rx_lol[ENDS];

  // Data words sent, descrambled
  logic [LANES-1:0][31:0] phy_tx_plain[ENDS];
  scramble_state_t phy_tx_scramble[ENDS][LANES];

  always_comb begin
    for (int e = 0; e < ENDS; e++)
    for (int l = 0; l < LANES; l++)
    phy_tx_plain[e][l] = descramble(phy_tx_data[e][l], phy_tx_k[e][l], phy_tx_scramble[e][l]);
  end

  always @(posedge link_clk) begin
    for (int e = 0; e < ENDS; e++)
    for (int l = 0; l < LANES; l++)
    if (phy_tx_quiet[e][l] === 1'b0 && phy_pd[e][l] === 1'b0)
      phy_tx_scramble[e][l] <= scramble_take(
          phy_tx_scramble[e][l], l, phy_tx_data[e][l], phy_tx_k[e][l]
      );
  end

  // User side
  wire [VCS-1:0] tx_tvalid[ENDS];
  wire [VCS-1:0] tx_tready[ENDS];
  wire [VCS-1:0][32*LANES-1:0] tx_tdata[ENDS];
  wire [VCS-1:0][4*LANES-1:0] tx_tkeep[ENDS];
  wire [VCS-1:0] tx_tlast[ENDS];
  wire [VCS-1:0] tx_tuser[ENDS];
  wire [VCS-1:0] rx_tvalid[ENDS];
  wire [VCS-1:0] rx_tready[ENDS];
  wire [VCS-1:0][32*LANES-1:0] rx_tdata[ENDS];
  wire [VCS-1:0][4*LANES-1:0] rx_tkeep[ENDS];
  wire [VCS-1:0] rx_tlast[ENDS];
  wire [VCS-1:0] rx_tuser[ENDS];
  wire bc_tx_valid[ENDS];
  wire bc_tx_ready[ENDS];
  wire [7:0] bc_tx_channel[ENDS];
  wire [63:0] bc_tx_data[ENDS];
  wire bc_rx_valid[ENDS];
  wire bc_rx_ready[ENDS];
  wire [7:0] bc_rx_channel[ENDS];
  wire [63:0] bc_rx_data[ENDS];
  wire apb_psel[ENDS];
  wire apb_penable[ENDS];
  wire apb_pwrite[ENDS];
  wire [11:0] apb_paddr[ENDS];
  wire [31:0] apb_pwdata[ENDS];
  wire [3:0] apb_pstrb[ENDS];
  wire [2:0] apb_pprot[ENDS];
  wire apb_pready[ENDS];
  wire [31:0] apb_prdata[ENDS];
  wire apb_pslverr[ENDS];
  wire irq[ENDS];

  bit monitor_enable = 1'b0;

  // Two devices, each with its traffic, broadcast, APB and monitor
  for (genvar e = 0; e < ENDS; e++) begin : gen_end
    ldg_top #(
        .LANES(LANES),
        .VCS(VCS),
        .RX_FRAMES(RX_FRAMES),
        .TX_FRAMES(TX_FRAMES)
    ) u_dut (
        .i_link_clk(link_clk),
        .i_link_rst_n(link_rst_n[e]),
        .i_user_clk(user_clk[e]),
        .i_user_rst_n(user_rst_n[e]),
        .o_phy_tx_data(phy_tx_data[e]),
        .o_phy_tx_k(phy_tx_k[e]),
        .o_phy_tx_quiet(phy_tx_quiet[e]),
        .o_phy_pd(phy_pd[e]),
        .i_phy_rx_data(phy_rx_data[e]),
        .i_phy_rx_k(phy_rx_k[e]),
        .i_phy_rx_cv(phy_rx_cv[e]),
        .i_phy_rx_lol(phy_rx_lol[e]),
        .i_tx_tvalid(tx_tvalid[e]),
        .o_tx_tready(tx_tready[e]),
        .i_tx_tdata(tx_tdata[e]),
        .i_tx_tkeep(tx_tkeep[e]),
        .i_tx_tlast(tx_tlast[e]),
        .i_tx_tuser(tx_tuser[e]),
        .o_rx_tvalid(rx_tvalid[e]),
        .i_rx_tready(rx_tready[e]),
        .o_rx_tdata(rx_tdata[e]),
        .o_rx_tkeep(rx_tkeep[e]),
        .o_rx_tlast(rx_tlast[e]),
        .o_rx_tuser(rx_tuser[e]),
        .i_bc_tx_valid(bc_tx_valid[e]),
        .o_bc_tx_ready(bc_tx_ready[e]),
        .i_bc_tx_channel(bc_tx_channel[e]),
        .i_bc_tx_data(bc_tx_data[e]),
        .o_bc_rx_valid(bc_rx_valid[e]),
        .i_bc_rx_ready(bc_rx_ready[e]),
        .o_bc_rx_channel(bc_rx_channel[e]),
        .o_bc_rx_data(bc_rx_data[e]),
        .i_apb_psel(apb_psel[e]),
        .i_apb_penable(apb_penable[e]),
        .i_apb_pwrite(apb_pwrite[e]),
        .i_apb_paddr(apb_paddr[e]),
        .i_apb_pwdata(apb_pwdata[e]),
        .i_apb_pstrb(apb_pstrb[e]),
        .i_apb_pprot(apb_pprot[e]),
        .o_apb_pready(apb_pready[e]),
        .o_apb_prdata(apb_prdata[e]),
        .o_apb_pslverr(apb_pslverr[e]),
        .o_irq(irq[e])
    );

    for (genvar v = 0; v < VCS; v++) begin : gen_vc
      ldg_tb_axi_source #(
          .LANES (LANES),
          .END_ID(e),
          .VC    (v)
      ) u_source (
          .i_clk(user_clk[e]),
          .o_tvalid(tx_tvalid[e][v]),
          .i_tready(tx_tready[e][v]),
          .o_tdata(tx_tdata[e][v]),
          .o_tkeep(tx_tkeep[e][v]),
          .o_tlast(tx_tlast[e][v]),
          .o_tuser(tx_tuser[e][v])
      );

      ldg_tb_axi_sink #(
          .LANES (LANES),
          .END_ID(e),
          .VC    (v)
      ) u_sink (
          .i_clk(user_clk[e]),
          .i_tvalid(rx_tvalid[e][v]),
          .o_tready(rx_tready[e][v]),
          .i_tdata(rx_tdata[e][v]),
          .i_tkeep(rx_tkeep[e][v]),
          .i_tlast(rx_tlast[e][v]),
          .i_tuser(rx_tuser[e][v])
      );
    end

    ldg_tb_bcast #(
        .END_ID(e)
    ) u_bcast (
        .i_clk(user_clk[e]),
        .o_tx_valid(bc_tx_valid[e]),
        .i_tx_ready(bc_tx_ready[e]),
        .o_tx_channel(bc_tx_channel[e]),
        .o_tx_data(bc_tx_data[e]),
        .i_rx_valid(bc_rx_valid[e]),
        .o_rx_ready(bc_rx_ready[e]),
        .i_rx_channel(bc_rx_channel[e]),
        .i_rx_data(bc_rx_data[e])
    );

    ldg_tb_apb_host #(
        .END_ID(e)
    ) u_apb (
        .i_clk(user_clk[e]),
        .o_psel(apb_psel[e]),
        .o_penable(apb_penable[e]),
        .o_pwrite(apb_pwrite[e]),
        .o_paddr(apb_paddr[e]),
        .o_pwdata(apb_pwdata[e]),
        .o_pstrb(apb_pstrb[e]),
        .o_pprot(apb_pprot[e]),
        .i_pready(apb_pready[e]),
        .i_prdata(apb_prdata[e]),
        .i_pslverr(apb_pslverr[e])
    );

    ldg_tb_link_monitor #(
        .LANES (LANES),
        .END_ID(e)
    ) u_monitor (
        .i_clk(link_clk),
        .i_tx_data(phy_tx_data[e]),
        .i_tx_k(phy_tx_k[e]),
        .i_tx_quiet(phy_tx_quiet[e]),
        .i_pd(phy_pd[e]),
        .i_enable(monitor_enable)
    );

    // Check the transmit credit against the far end's receive region
    ldg_tb_credit_check #(
        .VCS(VCS),
        .REGION_ROWS(RX_REGION_ROWS)
    ) u_credit_check (
        .i_clk(u_dut.u_link_tx.u_credit.i_clk),
        .i_rst_n(u_dut.u_link_tx.u_credit.i_rst_n),
        .i_link_reset(u_dut.u_link_tx.u_credit.i_link_reset),
        .i_reserve_valid(u_dut.u_link_tx.u_credit.i_reserve_valid),
        .i_reserve_vc(u_dut.u_link_tx.u_credit.i_reserve_vc),
        .i_reserve_rows(u_dut.u_link_tx.u_credit.i_reserve_rows),
        .i_refund_valid(u_dut.u_link_tx.u_credit.i_refund_valid),
        .i_refund_vc(u_dut.u_link_tx.u_credit.i_refund_vc),
        .i_refund_rows(u_dut.u_link_tx.u_credit.i_refund_rows),
        .i_limit(u_dut.u_link_tx.u_credit.limit_r),
        .i_charged(u_dut.u_link_tx.u_credit.charged_r)
    );
  end

  // Channel, A is end 0 and B is end 1
  ldg_tb_link_channel #(
      .LANES(LANES),
      .LATENCY(CHANNEL_LATENCY),
      .MAX_SKEW(MAX_SKEW)
  ) u_link (
      .i_clk(link_clk),
      .i_a_tx_data(phy_tx_data[END_A]),
      .i_a_tx_k(phy_tx_k[END_A]),
      .i_a_tx_quiet(phy_tx_quiet[END_A]),
      .i_a_pd(phy_pd[END_A]),
      .o_a_rx_data(phy_rx_data[END_A]),
      .o_a_rx_k(phy_rx_k[END_A]),
      .o_a_rx_cv(phy_rx_cv[END_A]),
      .o_a_rx_lol(phy_rx_lol[END_A]),
      .i_b_tx_data(phy_tx_data[END_B]),
      .i_b_tx_k(phy_tx_k[END_B]),
      .i_b_tx_quiet(phy_tx_quiet[END_B]),
      .i_b_pd(phy_pd[END_B]),
      .o_b_rx_data(phy_rx_data[END_B]),
      .o_b_rx_k(phy_rx_k[END_B]),
      .o_b_rx_cv(phy_rx_cv[END_B]),
      .o_b_rx_lol(phy_rx_lol[END_B])
  );

  // Test plan cover points
  ldg_tb_cover #(
      .LANES(LANES),
      .VCS(VCS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_cover (
      .i_link_clk(link_clk),
      .i_user_clk(user_clk),
      .i_link_rst_n(link_rst_n),
      .i_user_rst_n(user_rst_n),
      .i_enable(monitor_enable),
      .i_phy_tx_data(phy_tx_data),
      .i_phy_tx_k(phy_tx_k),
      .i_phy_tx_quiet(phy_tx_quiet),
      .i_phy_pd(phy_pd),
      .i_tx_tvalid(tx_tvalid),
      .i_tx_tready(tx_tready),
      .i_tx_tkeep(tx_tkeep),
      .i_tx_tlast(tx_tlast),
      .i_rx_tvalid(rx_tvalid),
      .i_rx_tready(rx_tready),
      .i_rx_tkeep(rx_tkeep),
      .i_rx_tlast(rx_tlast),
      .i_rx_tuser(rx_tuser),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pready(apb_pready),
      .i_apb_prdata(apb_prdata),
      .i_apb_pslverr(apb_pslverr)
  );

  // ALIGN interval that each lane-set tag names
  int tag_interval[16];

  ldg_tb_lset_tags #(
      .ENDS (ENDS),
      .LANES(LANES)
  ) u_lset_tags (
      .i_clk(link_clk),
      .i_link_rst_n(link_rst_n),
      .i_tx_data(phy_tx_data),
      .i_tx_k(phy_tx_k),
      .i_tx_quiet(phy_tx_quiet),
      .i_pd(phy_pd),
      .o_interval(tag_interval)
  );

  // Reference lane-error counts, indexed [direction][lane], with the ALIGN interval of each
  // sender taken by tag. Tests keep the interval they expect each end on in interval_of.
  bit check_enable[2][LANES];
  int align_interval = ALIGN_INTERVAL;
  int align_interval_at[ENDS] = '{-1, -1};
  int interval_of[ENDS];
  always_comb begin
    for (int e = 0; e < ENDS; e++)
      interval_of[e] = (align_interval_at[e] >= 0) ? align_interval_at[e] : align_interval;
  end
  int lane_errors[2][LANES];
  bit lane_lol_seen[2][LANES];
  realtime lane_lol_time[2][LANES];

  for (genvar l = 0; l < LANES; l++) begin : gen_check
    ldg_tb_lane_check u_at_b (
        .i_clk(link_clk),
        .i_enable(check_enable[AB][l]),
        .i_deskewed_with_others(LANES > 1),
        .i_tag_interval(tag_interval),
        .i_rotation(u_link.gen_lane[l].u_a_to_b.rotation),
        .i_rx_data(phy_rx_data[END_B][l]),
        .i_rx_k(phy_rx_k[END_B][l]),
        .i_rx_cv(phy_rx_cv[END_B][l]),
        .i_rx_lol(phy_rx_lol[END_B][l])
    );

    ldg_tb_lane_check u_at_a (
        .i_clk(link_clk),
        .i_enable(check_enable[BA][l]),
        .i_deskewed_with_others(LANES > 1),
        .i_tag_interval(tag_interval),
        .i_rotation(u_link.gen_lane[l].u_b_to_a.rotation),
        .i_rx_data(phy_rx_data[END_A][l]),
        .i_rx_k(phy_rx_k[END_A][l]),
        .i_rx_cv(phy_rx_cv[END_A][l]),
        .i_rx_lol(phy_rx_lol[END_A][l])
    );

    always @(negedge link_clk) begin
      lane_errors[AB][l]   = u_at_b.errors;
      lane_errors[BA][l]   = u_at_a.errors;
      lane_lol_seen[AB][l] = u_at_b.lol_seen;
      lane_lol_seen[BA][l] = u_at_a.lol_seen;
      lane_lol_time[AB][l] = u_at_b.lol_time;
      lane_lol_time[BA][l] = u_at_a.lol_time;
    end
  end

  // Cycle watchdog over AXI progress, and a hard cycle limit
  longint unsigned link_cycle = 0;
  longint unsigned cycle_limit = 4_000_000;
  int watchdog_cycles = 30000;
  bit watchdog_armed = 1'b0;

  always @(posedge link_clk) begin
    link_cycle++;
    if (watchdog_armed && link_cycles(progress_time, $realtime) > watchdog_cycles)
      fail($sformatf(
           "watchdog: no AXI transfer for %0d link cycles, %0d packets outstanding",
           watchdog_cycles,
           env.sb.outstanding()
           ));
    if (link_cycle > cycle_limit) fail($sformatf("cycle limit of %0d reached", cycle_limit));
  end

  // Lane-error baseline taken at the last counter clear
  int lane_error_base[2][LANES];

  function automatic realtime now();
    return $realtime;
  endfunction

  // Steps shared by the tests. They are class methods because Verilator
  // copies a module task into every process at every call site, and one copy
  // of each step keeps the C++ of the testbench small.
  class bench_c;

    task automatic run_link(input int cycles);
      repeat (cycles) @(posedge link_clk);
    endtask

    // Queue one APB transfer for an end's host and wait for it
    task automatic apb_transfer(input int end_id, input bit write, input logic [11:0] address,
                                input logic [31:0] wdata, output logic [31:0] rdata,
                                output bit slverr);
      apb_request_c request;
      request = new(write, address, wdata);
      env.apb_requests[end_id].push_back(request);
      while (!request.done) @(posedge link_clk);
      rdata  = request.rdata;
      slverr = request.slverr;
    endtask

    task automatic apb_write(input int end_id, input logic [11:0] address,
                             input logic [31:0] data);
      logic [31:0] unused;
      bit slverr;
      apb_transfer(end_id, 1'b1, address, data, unused, slverr);
      if (slverr)
        fail($sformatf("end %s APB write of 0x%03x returned pslverr", end_name(end_id), address));
    endtask

    task automatic apb_read(input int end_id, input logic [11:0] address,
                            output logic [31:0] data);
      bit slverr;
      apb_transfer(end_id, 1'b0, address, '0, data, slverr);
      if (slverr)
        fail($sformatf("end %s APB read of 0x%03x returned pslverr", end_name(end_id), address));
    endtask

    // Synchronous resets, each held for the given cycles of its own clock
    task automatic assert_link_reset(input int end_id);
      @(posedge link_clk);
      link_rst_n[end_id] <= 1'b0;
    endtask

    task automatic release_link_reset(input int end_id, input int cycles);
      repeat (cycles) @(posedge link_clk);
      link_rst_n[end_id] <= 1'b1;
    endtask

    task automatic wait_user_clock(input int end_id);
      if (end_id == END_A) @(posedge user_clk[END_A]);
      else @(posedge user_clk[END_B]);
    endtask

    task automatic assert_user_reset(input int end_id);
      wait_user_clock(end_id);
      user_rst_n[end_id] <= 1'b0;
    endtask

    task automatic release_user_reset(input int end_id, input int cycles);
      repeat (cycles) wait_user_clock(end_id);
      user_rst_n[end_id] <= 1'b1;
    endtask

    // Read lane states of one end
    task automatic lane_states(input int end_id, output int states[TB_MAX_LANES]);
      logic [31:0] value;
      apb_read(end_id, REG_LANE_STATE, value);
      for (int l = 0; l < TB_MAX_LANES; l++) states[l] = int'(value[3*l+:3]);
    endtask

    task automatic all_lanes_active(input int end_id, output bit active);
      int states[TB_MAX_LANES];
      logic [31:0] status;
      lane_states(end_id, states);
      apb_read(end_id, REG_LINK_STATUS, status);
      active = status[24];
      for (int l = 0; l < LANES; l++) if (states[l] != LANE_STATE_ACTIVE) active = 1'b0;
    endtask

    // Wait until both ends report every lane ACTIVE and the link up
    task automatic wait_link_up(input int max_cycles, output longint cycles_taken);
      realtime start;
      bit up_a;
      bit up_b;
      start = now();
      forever begin
        all_lanes_active(END_A, up_a);
        all_lanes_active(END_B, up_b);
        if (up_a && up_b) break;
        if (link_cycles(start, now()) > max_cycles) begin
          report_link_state();
          fail($sformatf("link not up within %0d link cycles", max_cycles));
          break;
        end
        run_link(20);
      end
      cycles_taken = link_cycles(start, now());
    endtask

    task automatic report_link_state();
      int states[TB_MAX_LANES];
      logic [31:0] status;
      for (int e = 0; e < ENDS; e++) begin
        lane_states(e, states);
        apb_read(e, REG_LINK_STATUS, status);
        $display("  end %s: LINK_STATUS %08x, lane states %0d %0d %0d %0d %0d %0d %0d %0d",
                 end_name(e), status, states[0], states[1], states[2], states[3], states[4],
                 states[5], states[6], states[7]);
      end
    endtask

    function automatic void enable_checks(input bit on);
      for (int d = 0; d < 2; d++) for (int l = 0; l < LANES; l++) check_enable[d][l] = on;
    endfunction

    // Reset both ends, bring the link up and start counting lane errors
    task automatic bring_up();
      longint cycles_taken;
      fork
        release_link_reset(END_A, 8);
        release_link_reset(END_B, 8);
        release_user_reset(END_A, 8);
        release_user_reset(END_B, 8);
      join
      monitor_enable = 1'b1;
      env.running = 1'b1;
      wait_link_up(20000, cycles_taken);
      $display("link up at both ends %0d link cycles after reset", cycles_taken);
      enable_checks(1'b1);
    endtask

    // Statistics, read as one batch of APB requests
    task automatic read_counters(input int end_id, output counters_t counters);
      apb_request_c requests[$];
      env.post_counter_reads(end_id, requests);
      while (!requests[requests.size()-1].done) @(posedge link_clk);
      counters = env.counters_from(end_id, requests);
    endtask

    task automatic clear_counters(input int end_id);
      apb_request_c requests[$];
      env.post_counter_clears(end_id, requests);
      while (!requests[requests.size()-1].done) @(posedge link_clk);
    endtask

    task automatic clear_all_counters();
      clear_counters(END_A);
      clear_counters(END_B);
      for (int d = 0; d < 2; d++)
        for (int l = 0; l < LANES; l++) lane_error_base[d][l] = lane_errors[d][l];
    endtask

    // Compare one end's counters: RX_ERROR with the reference, the rest as expected
    task automatic check_counters(input int end_id, input expected_t expected,
                                  output counters_t c);
      int direction;
      int reference [TB_MAX_LANES];
      direction = (end_id == END_B) ? AB : BA;
      read_counters(end_id, c);
      for (int l = 0; l < TB_MAX_LANES; l++)
        reference[l] = l < LANES ? lane_errors[direction][l] - lane_error_base[direction][l] : 0;
      env.compare_counters(end_id, LANES, c, expected, reference);
    endtask

    // Traffic control
    function automatic void set_traffic(input int source_end, input int packets);
      for (int v = 0; v < TB_MAX_VCS; v++)
        env.cfg.packets[source_end][v] = v < VCS ? packets : 0;
    endfunction

    // Stop every unlimited stream after the packet it is sending
    task automatic stop_traffic();
      for (int e = 0; e < ENDS; e++)
        for (int v = 0; v < VCS; v++)
          if (env.cfg.packets[e][v] < 0) env.cfg.packets[e][v] = env.sb.accepted[e][v];
      run_link(4);
      for (int e = 0; e < ENDS; e++)
        for (int v = 0; v < VCS; v++)
          if (env.cfg.packets[e][v] < env.sb.accepted[e][v])
            env.cfg.packets[e][v] = env.sb.accepted[e][v];
    endtask

    function automatic bit sources_done();
      for (int e = 0; e < ENDS; e++) begin
        for (int v = 0; v < VCS; v++)
        if (env.cfg.packets[e][v] < 0 || env.sb.accepted[e][v] < env.cfg.packets[e][v])
          return 1'b0;
        if (env.sb.bc_sent[e] < env.cfg.bc_messages[e]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Wait until every packet is accepted and delivered, under the watchdog
    task automatic wait_delivered(input string what);
      realtime start;
      start = now();
      note_progress();
      watchdog_armed = 1'b1;
      while (!sources_done() || env.sb.outstanding() > 0) run_link(16);
      watchdog_armed = 1'b0;
      $display("%s: all %0d + %0d packets delivered after %0d link cycles", what,
               env.sb.delivered_total(END_A), env.sb.delivered_total(END_B),
               link_cycles(start, now()));
    endtask

    // Give the far end time to return every credit, then check it is all back
    task automatic check_credit_returned();
      int credit;
      run_link(1200);
      for (int e = 0; e < ENDS; e++) begin
        for (int v = 0; v < VCS; v++) begin
          credit = (env.link.latest_limit[1-e][v] - env.link.charged[e][v] + CREDIT_MODULO) %
              CREDIT_MODULO;
          if (env.sb.accepted[e][v] > 0)
            env.expect_equal($sformatf("credit of end %s vc %0d after the run", end_name(e), v),
                             credit, RX_REGION_ROWS - 1);
        end
      end
      env.report_mismatches("credit");
    endtask

    function automatic void print_traffic(input realtime start);
      longint cycles;
      cycles = link_cycles(start, now());
      for (int e = 0; e < ENDS; e++) begin
        $display(
            "  %s to %s: %0d packets, %0d bytes, %0d new frames, %0d replayed, %0d abandoned, %0d broadcast frames, %0d ACK, %0d NACK, %0d FCT words sent back",
            end_name(e), end_name(1 - e), env.sb.delivered_total(e), env.sb.bytes_delivered[e],
            env.link.new_frames[e], env.link.replayed_frames[e], env.link.abandoned[e],
            env.link.bc_frames[e], env.link.acks[1-e], env.link.nacks[1-e], env.link.fcts[1-e]);
        if (cycles > 0)
          $display("  %s to %s payload: %0.1f%% of the line rate over %0d link cycles",
                   end_name(e), end_name(1 - e),
                   100.0 * real'(env.sb.bytes_delivered[e]) / (real'(cycles) * 4.0 * LANES),
                   cycles);
      end
    endfunction

  endclass

  bench_c bench = new;

  // Wrappers with the names the tests call
  task automatic run_link(input int cycles);
    bench.run_link(cycles);
  endtask

  task automatic apb_transfer(input int end_id, input bit write, input logic [11:0] address,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output bit slverr);
    bench.apb_transfer(end_id, write, address, wdata, rdata, slverr);
  endtask

  task automatic apb_write(input int end_id, input logic [11:0] address, input logic [31:0] data);
    bench.apb_write(end_id, address, data);
  endtask

  task automatic apb_read(input int end_id, input logic [11:0] address, output logic [31:0] data);
    bench.apb_read(end_id, address, data);
  endtask

  task automatic assert_link_reset(input int end_id);
    bench.assert_link_reset(end_id);
  endtask

  task automatic release_link_reset(input int end_id, input int cycles);
    bench.release_link_reset(end_id, cycles);
  endtask

  task automatic assert_user_reset(input int end_id);
    bench.assert_user_reset(end_id);
  endtask

  task automatic release_user_reset(input int end_id, input int cycles);
    bench.release_user_reset(end_id, cycles);
  endtask

  task automatic lane_states(input int end_id, output int states[TB_MAX_LANES]);
    bench.lane_states(end_id, states);
  endtask

  task automatic all_lanes_active(input int end_id, output bit active);
    bench.all_lanes_active(end_id, active);
  endtask

  task automatic wait_link_up(input int max_cycles, output longint cycles_taken);
    bench.wait_link_up(max_cycles, cycles_taken);
  endtask

  task automatic report_link_state();
    bench.report_link_state();
  endtask

  task automatic enable_checks(input bit on);
    bench.enable_checks(on);
  endtask

  task automatic bring_up();
    bench.bring_up();
  endtask

  task automatic read_counters(input int end_id, output counters_t counters);
    bench.read_counters(end_id, counters);
  endtask

  task automatic clear_counters(input int end_id);
    bench.clear_counters(end_id);
  endtask

  function automatic void print_counters(input int end_id, input counters_t counters);
    env.print_counters(end_id, LANES, counters);
  endfunction

  function automatic void expect_equal(input string name, input longint seen,
                                       input longint expected);
    env.expect_equal(name, seen, expected);
  endfunction

  function automatic void expect_range(input string name, input longint seen, input longint low,
                                       input longint high);
    env.expect_range(name, seen, low, high);
  endfunction

  function automatic void report_mismatches(input string what);
    env.report_mismatches(what);
  endfunction

  task automatic clear_all_counters();
    bench.clear_all_counters();
  endtask

  task automatic check_counters(input int end_id, input expected_t expected, output counters_t c);
    bench.check_counters(end_id, expected, c);
  endtask

  task automatic set_traffic(input int source_end, input int packets);
    bench.set_traffic(source_end, packets);
  endtask

  task automatic stop_traffic();
    bench.stop_traffic();
  endtask

  function automatic bit sources_done();
    return bench.sources_done();
  endfunction

  task automatic wait_delivered(input string what);
    bench.wait_delivered(what);
  endtask

  task automatic check_credit_returned();
    bench.check_credit_returned();
  endtask

  // Broadcast messages lost at the receiving end, after the run
  function automatic int bc_lost(input int source_end);
    return env.sb.bc_skipped[source_end] + env.sb.bc_expected[source_end].size();
  endfunction

  function automatic void print_traffic(input realtime start);
    bench.print_traffic(start);
  endfunction

  `include "ldg_tb_steps.svh"
  `include "ldg_tb_test_traffic.svh"
  `include "ldg_tb_test_retry.svh"
  `include "ldg_tb_test_lane.svh"
  `include "ldg_tb_test_regs.svh"
  `include "ldg_tb_test_mlane.svh"
  `include "ldg_tb_test_loss.svh"
  `include "ldg_tb_test_qos.svh"
  `include "ldg_tb_test_scramble.svh"
  `include "ldg_tb_test_deskew.svh"
  `include "ldg_tb_test_reset_cycle.svh"
  `include "ldg_tb_test_burst_recovery.svh"
  `include "ldg_tb_test_align.svh"
  `include "ldg_tb_test_replay_rules.svh"
  `include "ldg_tb_test_first_open.svh"

  // Select and run the test
  string test_name;
  string test_names[$];
  bit test_started = 1'b0;

  initial begin
    int unsigned seed;
    real clock_correction;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CLOCK_CORRECTION=%f", clock_correction)) clock_correction = 0.05;
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));

    // For diagnosis only: see what the ports do past a failing design assertion
    if ($test$plusargs("NO_RTL_ASSERT")) begin
      $display("design assertions switched off");
      $assertoff;
    end
    u_link.set_seed(seed * 32'h2F1B_4C8D + 32'h1234_5678);
    env = new(LANES, VCS, FRAME_WORDS, RX_REGION_ROWS);
    env.cfg.seed = seed;
    void'($value$plusargs("TRACE_FROM=%d", env.link.trace_from));
    void'($value$plusargs("TRACE_TO=%d", env.link.trace_to));
    $display("test %s, seed %0d: LANES %0d, VCS %0d, RX_FRAMES %0d, TX_FRAMES %0d, FRAME_WORDS %0d",
             test_name, seed, LANES, VCS, RX_FRAMES, TX_FRAMES, FRAME_WORDS);
    @(posedge link_clk);
    u_link.set_clock_correction(clock_correction);
    $display("channel: %0d cycles latency, skew up to %0d words, clock correction %0.2f per pair",
             CHANNEL_LATENCY, MAX_SKEW, clock_correction);
    if (!(test_name inside {test_names})) fail($sformatf("unknown test %s", test_name));
    test_started = 1'b1;
  end

  // Hold the design's assertions off until every domain has left its first reset, or has been
  // held in it for 16 cycles of its clock. The flops start from random values, and a Gray count
  // crossing was seen to move by several bits in the fourth link cycle of a held reset.
  initial begin
    $assertoff;
    fork
      for (int n = 0; n < 16 && link_rst_n !== '1; n++) @(posedge link_clk);
      for (int n = 0; n < 16 && user_rst_n[END_A] !== 1'b1; n++) @(posedge user_clk[END_A]);
      for (int n = 0; n < 16 && user_rst_n[END_B] !== 1'b1; n++) @(posedge user_clk[END_B]);
    join
    @(posedge link_clk);
    if (!$test$plusargs("NO_RTL_ASSERT")) $asserton;
  end

  task automatic finish_test();
    check_reset_cycles();
    if (!failed) $display("TEST PASSED");
    $finish;
  endtask

  // Run each test from a process of its own. Verilator inlines every task
  // into the process that calls it, and one process holding every test took
  // it minutes to convert and gcc minutes to compile.
`define LDG_TB_TEST(NAME) \
  initial begin \
    test_names.push_back(`"NAME`"); \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_``NAME(); \
      finish_test(); \
    end \
  end

  `LDG_TB_TEST(clean)
  `LDG_TB_TEST(lengths)
  `LDG_TB_TEST(single_errors)
  `LDG_TB_TEST(bursts)
  `LDG_TB_TEST(nack_hit)
  `LDG_TB_TEST(seq_wrap)
  `LDG_TB_TEST(burst_lengths)
  `LDG_TB_TEST(ack_timeout)
  `LDG_TB_TEST(ack_window)
  `LDG_TB_TEST(takeover_retry)
  `LDG_TB_TEST(recovery_hits)
  `LDG_TB_TEST(reinit)
  `LDG_TB_TEST(standby)
  `LDG_TB_TEST(recovery_time)
  `LDG_TB_TEST(apb_smoke)
  `LDG_TB_TEST(credit_stall)
  `LDG_TB_TEST(mlane_stripe)
  `LDG_TB_TEST(mlane_throughput)
  `LDG_TB_TEST(mlane_hot_spare)
  `LDG_TB_TEST(mlane_degrade)
  `LDG_TB_TEST(mlane_cold_spare)
  `LDG_TB_TEST(mlane_one_way)
  `LDG_TB_TEST(mlane_lset_damage)
  `LDG_TB_TEST(mlane_fail_in_change)
  `LDG_TB_TEST(mlane_manual_both)
  `LDG_TB_TEST(mlane_equal_masters)
  `LDG_TB_TEST(mlane_rejoin)
  `LDG_TB_TEST(mlane_limit_stall)
  `LDG_TB_TEST(mlane_join_switch)
  `LDG_TB_TEST(mlane_takeover)
  `LDG_TB_TEST(mlane_stuck_ack)
  `include "ldg_tb_test_takeover2.svh"
  `LDG_TB_TEST(loss_edac_correct)
  `LDG_TB_TEST(loss_edac_fail)
  `LDG_TB_TEST(loss_rx_stall)
  `LDG_TB_TEST(loss_link_reset)
  `LDG_TB_TEST(loss_user_reset)
  `LDG_TB_TEST(loss_far_reset)
  `LDG_TB_TEST(loss_error_end)
  `LDG_TB_TEST(loss_double_reset)
  `LDG_TB_TEST(loss_link_user_reset)
  `LDG_TB_TEST(qos_throughput)
  `LDG_TB_TEST(qos_babble)
  `LDG_TB_TEST(qos_live)
  `LDG_TB_TEST(qos_shares)
  `LDG_TB_TEST(qos_reconfig)
  `LDG_TB_TEST(qos_bcast)
  `LDG_TB_TEST(qos_stats)
  `LDG_TB_TEST(scramble_constant)
  `LDG_TB_TEST(scramble_stuck_idle)
  `LDG_TB_TEST(align_damage)
  `LDG_TB_TEST(align_interval)
  `LDG_TB_TEST(align_lengthen)
  `LDG_TB_TEST(align_missing)
  `LDG_TB_TEST(mlane_pair_burst)
  `LDG_TB_TEST(mlane_spare_lag)
  `LDG_TB_TEST(recovery_bursts)
  `LDG_TB_TEST(recovery_switch_pair)
  `LDG_TB_TEST(sof_hidden)
  `LDG_TB_TEST(replay_acked)
  `LDG_TB_TEST(replay_held)
  `LDG_TB_TEST(recovery_switch_slip)
  `LDG_TB_TEST(first_open)

`undef LDG_TB_TEST

endmodule
