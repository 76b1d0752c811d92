// Management unit test

`timescale 1ps / 1ps

module tb_mgmt
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 16,
    parameter int TX_FRAMES = 4
);

  localparam int USER_HALF = 5208;
  localparam int LINK_HALF = 6400;
  localparam int CYCLE_LIMIT = 400000;
  localparam int APB_LIMIT = 200;
  localparam int LINK_TIMEOUT = 64;
  localparam int COUNTERS = 26;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  typedef enum {
    RO,
    RW,
    W1C,
    WO
  } access_e;

  typedef struct {
    logic [11:0] address;
    string name;
    access_e access;
    logic [31:0] reset;
    logic [31:0] writable;
  } register_t;

  logic user_clk = 1'b0;
  logic link_clk = 1'b0;
  logic user_rst_n;
  logic link_rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic [1:0] user_edac_correct;
  logic [1:0] user_edac_fail;
  link_cfg_t cfg;
  logic cfg_commit;
  logic lanes_done;
  logic lanes_refused;
  link_events_t events;
  logic bc_drop;
  logic [LANES-1:0][2:0] lane_state;
  logic [LANES-1:0][1:0] table_role;
  logic [LANES-1:0][1:0] table_dir;
  logic [7:0] table_interval;
  logic [LANES-1:0] lane_active;
  logic [LANES-1:0] tx_map;
  logic [LANES-1:0] rx_map;
  logic link_up;
  logic [VCS-1:0] isolated;
  logic bc_isolated;

  ldg_mgmt #(
      .LANES(LANES),
      .VCS(VCS),
      .RX_FRAMES(RX_FRAMES),
      .TX_FRAMES(TX_FRAMES)
  ) u_dut (
      .i_user_clk(user_clk),
      .i_user_rst_n(user_rst_n),
      .i_link_clk(link_clk),
      .i_link_rst_n(link_rst_n),
      .i_apb_psel(psel),
      .i_apb_penable(penable),
      .i_apb_pwrite(pwrite),
      .i_apb_paddr(paddr),
      .i_apb_pwdata(pwdata),
      .i_apb_pstrb(pstrb),
      .i_apb_pprot(pprot),
      .o_apb_pready(pready),
      .o_apb_prdata(prdata),
      .o_apb_pslverr(pslverr),
      .o_irq(irq),
      .i_user_edac_correct(user_edac_correct),
      .i_user_edac_fail(user_edac_fail),
      .o_cfg(cfg),
      .o_cfg_commit(cfg_commit),
      .i_lanes_done(lanes_done),
      .i_lanes_refused(lanes_refused),
      .i_events(events),
      .i_bc_drop(bc_drop),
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

  always #(USER_HALF) user_clk = !user_clk;

  // Start the link clock at an odd phase; a test can stop it
  bit link_clock_on = 1'b1;

  initial begin
    #(1733);
    forever begin
      #(LINK_HALF);
      if (link_clock_on) link_clk = !link_clk;
    end
  end

  register_t registers[$];
  int user_cycles;
  int link_cycles;
  int commit_pulses;
  int clear_pulses[MAX_VCS+1];
  int checks;

  // Link-side stimulus and statistics model
  bit events_on;
  int event_percent;
  longint model_count[COUNTERS];
  longint user_correct_total;
  longint user_fail_total;
  bit user_edac_on;
  bit hold_event;
  int hold_counter;
  bit hold_seen_access;

  // Lane-set stand-in
  int lanes_delay;
  bit lanes_refuse;
  bit lanes_answer_on;
  int lanes_answers;
  bit apb_start_now;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (user cycle %0d, link cycle %0d)", reason, user_cycles, link_cycles);
    $fatal(1, reason);
  endtask

  function automatic void expect_equal(logic [31:0] actual, logic [31:0] expected, string what);
    checks++;
    if (actual !== expected) begin
      $display("TEST FAILED: %s read 0x%08h, expected 0x%08h", what, actual, expected);
      $fatal(1, what);
    end
  endfunction

  // Register table from the specification
  function automatic void add(logic [11:0] address, string name, access_e access,
                              logic [31:0] reset, logic [31:0] writable);
    registers.push_back('{address, name, access, reset, writable});
  endfunction

  function automatic logic [31:0] build_value();
    int frame = (32 * LANES < 64) ? 32 * LANES : 64;
    frame -= frame % LANES;
    return (32'(frame) << 24) | (32'(TX_FRAMES) << 16) | (32'(RX_FRAMES) << 8) |
        (32'(VCS) << 4) | 32'(LANES);
  endfunction

  function automatic void build_table();
    add(12'h000, "ID", RO, 32'h4C44_4701, 0);
    add(12'h004, "BUILD", RO, build_value(), 0);
    add(12'h008, "LINK_CFG", RW, 32'h0000_4000, 32'h0000_FF01);
    add(12'h00C, "COMMIT", WO, 0, 0);
    add(12'h010, "COMMIT_STATUS", RO, 0, 0);
    add(12'h014, "IRQ_STATUS", W1C, 0, 32'hFF);
    add(12'h018, "IRQ_ENABLE", RW, 0, 32'hFF);
    add(12'h01C, "ERROR_CFG", RW, 32'h0008_4000, 32'h00FF_FFFF);
    add(12'h020, "QUIET_CFG", RW, 128, 32'hFFF);
    add(12'h024, "ACK_CFG", RW, 32'h0200_0008, 32'h0FFF_00FF);
    add(12'h028, "NACK_CFG", RW, 32'h0100_0020, 32'h0FFF_00FF);
    add(12'h02C, "FCT_CFG", RW, 256, 32'hFFF);
    add(12'h030, "SLOT_CFG", RW, 64, 32'hFFF);
    add(12'h034, "BCAST_CFG", RW, 32'h0000_0010, 32'hFFFF_00FF);
    for (int l = 0; l < MAX_LANES; l++) begin
      add(12'(12'h040 + 4 * l), $sformatf("LANE_CFG[%0d]", l), RW, l < LANES ? 0 : 32'h3, 32'h1F);
    end
    for (int v = 0; v < VCS; v++) begin
      add(12'(12'h080 + 16 * v), $sformatf("VC_CFG[%0d]", v), RW, 32'h4000, 32'hFF07);
      add(12'(12'h084 + 16 * v), $sformatf("VC_THRESHOLD[%0d]", v), RW, 0, 32'hFFFF);
      add(12'(12'h088 + 16 * v), $sformatf("VC_SLOTS_LO[%0d]", v), RW, '1, '1);
      add(12'(12'h08C + 16 * v), $sformatf("VC_SLOTS_HI[%0d]", v), RW, '1, '1);
    end
    add(12'h100, "LINK_STATUS", RO, 0, 0);
    add(12'h104, "LANE_STATE", RO, 0, 0);
    add(12'h108, "ISOLATION", W1C, 0, 0);
    add(12'h10C, "LANE_TABLE", RO, lane_table('0, '0), 0);
    add(12'h110, "LANE_INTERVAL", RO, 64, 0);
    for (int c = 0; c < COUNTERS; c++) begin
      if (c < 16 && (c % 8) >= LANES) continue;
      add(counter_address(c), counter_name(c), WO, 0, 0);
    end
  endfunction

  // Lanes of the build in the low nibbles, 0x3 above them
  function automatic logic [31:0] lane_table(logic [LANES-1:0][1:0] roles,
                                             logic [LANES-1:0][1:0] dirs);
    logic [31:0] value = '1;
    for (int l = 0; l < MAX_LANES; l++) value[4*l+:4] = 4'h3;
    for (int l = 0; l < LANES; l++) value[4*l+:4] = {dirs[l], roles[l]};
    return value;
  endfunction

  function automatic logic [11:0] counter_address(int c);
    return 12'(12'h180 + 4 * c);
  endfunction

  function automatic string counter_name(int c);
    string names[10] = '{
        "RETRY",
        "CRC8_ERR",
        "CRC16_ERR",
        "EDAC_CORRECT",
        "EDAC_FAIL",
        "DROP_TX_RESET",
        "DROP_RX_RESET",
        "DROP_CONTINUATION",
        "BCAST_DROP",
        "BABBLE"
    };
    if (c < 8) return $sformatf("RX_ERROR[%0d]", c);
    if (c < 16) return $sformatf("LANE_DISCONNECT[%0d]", c - 8);
    return names[c-16];
  endfunction

  // Expected link configuration from register values, per the register table
  function automatic link_cfg_t cfg_from(logic [31:0] values[logic [11:0]]);
    link_cfg_t expected = '0;
    expected.master = values[12'h008][0];
    expected.align_interval = values[12'h008][15:8];
    expected.error_window = values[12'h01C][15:0];
    expected.error_threshold = values[12'h01C][23:16];
    expected.quiet_time = values[12'h020][11:0];
    expected.ack_gap = values[12'h024][7:0];
    expected.ack_timeout = values[12'h024][27:16];
    expected.nack_repeat = values[12'h028][7:0];
    expected.recovery_timeout = values[12'h028][27:16];
    expected.fct_refresh = values[12'h02C][11:0];
    expected.slot_period = values[12'h030][11:0];
    expected.bcast_reservation = values[12'h034][7:0];
    expected.bcast_threshold = values[12'h034][31:16];
    for (int l = 0; l < MAX_LANES; l++) begin
      logic [31:0] lane = values[12'(12'h040+4*l)];
      expected.role[l] = lane[1:0];
      expected.dir[l] = lane[3:2];
      expected.standby[l] = lane[4];
    end
    for (int v = 0; v < MAX_VCS; v++) begin
      logic [31:0] vc_cfg = 32'h4000;
      logic [31:0] threshold = 0;
      logic [31:0] slots_lo = '1;
      logic [31:0] slots_hi = '1;
      if (v < VCS) begin
        vc_cfg = values[12'(12'h080+16*v)];
        threshold = values[12'(12'h084+16*v)];
        slots_lo = values[12'(12'h088+16*v)];
        slots_hi = values[12'(12'h08C+16*v)];
      end
      expected.vc[v].priority_level = vc_cfg[2:0];
      expected.vc[v].reservation = vc_cfg[15:8];
      expected.vc[v].babble_threshold = threshold[15:0];
      expected.vc[v].slot_mask = {slots_hi, slots_lo};
    end
    return expected;
  endfunction

  // Value a register holds after a write, per the register table
  function automatic logic [31:0] stored(logic [11:0] address, logic [31:0] value,
                                         logic [31:0] writable);
    logic [31:0] result = value & writable;
    if (address == 12'h008 && result[15:8] < 8'd40) result[15:8] = 8'd40;
    return result;
  endfunction

  function automatic void reset_values(ref logic [31:0] values[logic [11:0]]);
    values.delete();
    foreach (registers[i]) begin
      if (registers[i].access == RW) values[registers[i].address] = registers[i].reset;
    end
  endfunction

  // Cycle counters and watchdog
  always @(posedge user_clk) begin
    user_cycles++;
    if (user_cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

  // APB host
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output bit error, output int waits);
    if (apb_start_now) begin
      apb_start_now = 1'b0;
    end else begin
      @(posedge user_clk);
      #1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
    @(posedge user_clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge user_clk);
      if (pready) break;
      waits++;
      if (waits > APB_LIMIT) fail($sformatf("APB access to 0x%03h never completed", address));
    end
    read_data = prdata;
    error = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    int waits;
    apb(1'b0, address, 32'($urandom), data, error, waits);
    if (error) fail($sformatf("read of 0x%03h ended with pslverr", address));
    if (address < 12'h100 && waits != 0) fail($sformatf("user register 0x%03h waited", address));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    bit error;
    int waits;
    apb(1'b1, address, data, ignored, error, waits);
    if (error) fail($sformatf("write of 0x%03h ended with pslverr", address));
    if (address < 12'h100 && waits != 0) fail($sformatf("user register 0x%03h waited", address));
  endtask

  task automatic check_read(input logic [11:0] address, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    apb_read(address, data);
    expect_equal(data, expected, what);
  endtask

  // Link side: events, status and the statistics model
  function automatic longint saturate(longint value);
    return value > COUNT_MAX ? COUNT_MAX : value;
  endfunction

  function automatic void count_events();
    for (int l = 0; l < LANES; l++) begin
      model_count[l]   = saturate(model_count[l] + events.rx_error[l]);
      model_count[8+l] = saturate(model_count[8+l] + events.lane_disconnect[l]);
    end
    model_count[16] = saturate(model_count[16] + events.retry);
    model_count[17] = saturate(model_count[17] + events.crc8_error);
    model_count[18] = saturate(model_count[18] + events.crc16_error);
    model_count[19] = saturate(model_count[19] + events.edac_correct);
    model_count[20] = saturate(model_count[20] + events.edac_fail);
    model_count[21] = saturate(model_count[21] + events.drop_tx_reset);
    model_count[22] = saturate(model_count[22] + events.drop_rx_reset);
    model_count[23] = saturate(model_count[23] + events.drop_continuation);
    model_count[24] = saturate(model_count[24] + bc_drop);
    model_count[25] = saturate(
        model_count[25] + events.bcast_isolated + $countones(events.babble_isolated[VCS-1:0]));
  endfunction

  function automatic void random_events();
    events  = '0;
    bc_drop = 1'b0;
    if (!events_on) return;
    for (int l = 0; l < LANES; l++) begin
      events.rx_error[l] = $urandom_range(99) < event_percent;
      events.lane_disconnect[l] = $urandom_range(99) < event_percent / 4;
    end
    events.retry = $urandom_range(99) < event_percent;
    events.crc8_error = ($urandom_range(99) < event_percent) ? 4'($urandom) : 4'd0;
    events.crc16_error = $urandom_range(99) < event_percent;
    events.edac_correct = ($urandom_range(99) < event_percent) ? 2'($urandom_range(3)) : 2'd0;
    events.edac_fail = ($urandom_range(99) < event_percent) ? 2'($urandom_range(2)) : 2'd0;
    events.drop_tx_reset = $urandom_range(99) < event_percent;
    events.drop_rx_reset = $urandom_range(99) < event_percent;
    events.drop_continuation = $urandom_range(99) < event_percent;
    for (int v = 0; v < VCS; v++) events.babble_isolated[v] = $urandom_range(99) < event_percent;
    events.bcast_isolated = $urandom_range(99) < event_percent;
    bc_drop = $urandom_range(99) < event_percent;
  endfunction

  always @(posedge link_clk) begin
    link_cycles++;
    if (!link_rst_n) begin
      for (int c = 0; c < COUNTERS; c++) model_count[c] = 0;
      user_correct_total = 0;
      user_fail_total = 0;
    end else begin
      count_events();
    end
    if (cfg_commit) commit_pulses++;
    for (int v = 0; v < VCS; v++) if (cfg.clear_isolation[v]) clear_pulses[v]++;
    if (cfg.clear_bcast_isolation) clear_pulses[MAX_VCS]++;
    for (int v = VCS; v < MAX_VCS; v++) begin
      if (cfg.clear_isolation[v]) fail("clear pulse for a VC outside the build");
    end

    // Clear-with-event probe: the access is performed at the edge after its valid
    if (hold_event && u_dut.link_access_valid) hold_seen_access = 1'b1;

    // Lane-set stand-in answers every commit, at once when the lanes stay
    if (cfg_commit) begin
      automatic int delay = lanes_answer_on ? lanes_delay : 1;
      automatic bit refuse = lanes_answer_on && lanes_refuse;
      fork
        begin
          repeat (delay) @(posedge link_clk);
          #1;
          lanes_done = !refuse;
          lanes_refused = refuse;
          @(posedge link_clk);
          #1;
          lanes_done = 1'b0;
          lanes_refused = 1'b0;
          lanes_answers++;
        end
      join_none
    end

    #1;
    random_events();
    if (hold_event) begin
      if (hold_seen_access) begin
        hold_event = 1'b0;
      end else begin
        events = '0;
        case (hold_counter)
          16: events.retry = 1'b1;
          17: events.crc8_error = 4'd3;
          default: events.rx_error[0] = 1'b1;
        endcase
      end
    end
  end

  // User-domain EDAC counts
  always @(posedge user_clk) begin
    if (user_rst_n) begin
      user_correct_total += user_edac_correct;
      user_fail_total += user_edac_fail;
    end
    #1;
    user_edac_correct = user_edac_on ? 2'($urandom_range(3)) : 2'd0;
    user_edac_fail = (user_edac_on && $urandom_range(9) == 0) ? 2'($urandom_range(2)) : 2'd0;
  end

  task automatic quiet_link();
    events_on = 1'b0;
    user_edac_on = 1'b0;
    repeat (40) @(posedge user_clk);
  endtask

  task automatic check_counters(string when);
    logic [31:0] data;
    for (int c = 0; c < COUNTERS; c++) begin
      longint expected = model_count[c];
      if (c < 16 && (c % 8) >= LANES) continue;
      if (c == 19) expected = saturate(expected + user_correct_total);
      if (c == 20) expected = saturate(expected + user_fail_total);
      apb_read(counter_address(c), data);
      expect_equal(data, 32'(expected), $sformatf("%s %s", counter_name(c), when));
    end
  endtask

  task automatic clear_counters();
    for (int c = 0; c < COUNTERS; c++) begin
      apb_write(counter_address(c), 32'($urandom));
      model_count[c] = 0;
    end
    user_correct_total = 0;
    user_fail_total = 0;
  endtask

  task automatic wait_commit(output logic [31:0] status);
    int polls = 0;
    do begin
      apb_read(12'h010, status);
      polls++;
      if (polls > 500) fail("commit never completed");
    end while (status == 1);
  endtask

  task automatic user_reset();
    @(posedge user_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    user_rst_n = 1'b0;
    repeat (5) @(posedge user_clk);
    #1;
    user_rst_n = 1'b1;
  endtask

  task automatic link_reset_hold(bit hold);
    @(posedge link_clk);
    #1;
    link_rst_n = 1'b0;
    if (!hold) begin
      repeat (5) @(posedge link_clk);
      #1;
      link_rst_n = 1'b1;
    end
  endtask

  // Every register's reset value and access type
  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] value;
    $display("mgmt: reset values and access types of %0d registers", registers.size());
    foreach (registers[i]) begin
      check_read(registers[i].address, registers[i].reset, {registers[i].name, " reset"});
    end
    foreach (registers[i]) begin
      register_t r = registers[i];
      if (r.address == 12'h00C) continue;
      value = 32'($urandom);
      apb_write(r.address, value);
      case (r.access)
        RW: check_read(r.address, stored(r.address, value, r.writable), {r.name, " after write"});
        W1C, RO: check_read(r.address, r.reset, {r.name, " after write"});
        WO: check_read(r.address, 32'h0, {r.name, " after write"});
        default: ;
      endcase
    end
    check_read(12'h00C, 0, "COMMIT");
    if (commit_pulses != 0) fail("a shadow write reached the link side");

    // Addresses with no register
    foreach (registers[i]) begin
      if (registers[i].access == RW) apb_write(registers[i].address, '1);
    end
    for (int a = 0; a < 4096; a += 4) begin
      bit found = 1'b0;
      foreach (registers[i]) if (registers[i].address == 12'(a)) found = 1'b1;
      if (found) continue;
      if ((a % 64) != 60 && !(a >= 12'h038 && a < 12'h040) && !(a >= 12'h100 && a < 12'h200))
        continue;
      apb_write(12'(a), '1);
      apb_read(12'(a), data);
      expect_equal(data, 0, $sformatf("empty address 0x%03h", a));
    end
    user_reset();
  endtask

  // ALIGN_INTERVAL is clamped to 40 in LINK_CFG and on the link side
  task automatic test_align_interval();
    logic [31:0] status;
    logic [7:0] written[9] = '{8'd0, 8'd1, 8'd16, 8'd33, 8'd39, 8'd40, 8'd41, 8'd64, 8'd255};
    $display("mgmt: ALIGN_INTERVAL minimum");
    lanes_answer_on = 1'b0;
    foreach (written[i]) begin
      logic [7:0] expected = (written[i] < 8'd40) ? 8'd40 : written[i];
      logic master = 1'($urandom);
      apb_write(12'h008, {16'($urandom), written[i], 7'($urandom), master});
      check_read(12'h008, {16'h0, expected, 7'h0, master},
                 $sformatf("LINK_CFG after writing ALIGN_INTERVAL %0d", written[i]));
      apb_write(12'h00C, 32'h1);
      wait_commit(status);
      expect_equal(status, 32'h2, "COMMIT_STATUS after an ALIGN_INTERVAL commit");
      expect_equal(32'(cfg.align_interval), 32'(expected),
                   $sformatf("link-side ALIGN_INTERVAL after writing %0d", written[i]));
    end
    apb_write(12'h008, 32'h0000_4000);
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    apb_write(12'h014, 32'hFF);
  endtask

  // Commit round trip, lane answers and the rules for meeting requests
  task automatic test_commit();
    logic [31:0] values[logic [11:0]];
    logic [31:0] captured[logic [11:0]];
    logic [31:0] status;
    link_cfg_t cfg_before;
    link_cfg_t reset_cfg;
    int pulses;
    $display("mgmt: commit round trip");
    reset_values(values);
    reset_cfg = cfg_from(values);
    if (cfg !== reset_cfg) fail("link configuration out of reset differs from register resets");

    for (int round = 0; round < 12; round++) begin
      bit change_lanes = (round % 3) != 0;
      bit refuse = (round % 3) == 2;

      // Random shadow values; lanes change only in some rounds
      cfg_before = cfg;
      foreach (values[address]) begin
        logic [31:0] value;
        if (address == 12'h018) continue;
        if (address >= 12'h040 && address < 12'h060) begin
          if (!change_lanes) continue;
          value = 32'($urandom) & 32'h1F;
          value[3:2] = 2'($urandom_range(2));
        end else begin
          value = 32'($urandom);
          foreach (registers[i])
          if (registers[i].address == address) value = stored(address, value, registers[i].writable);
        end
        values[address] = value;
        apb_write(address, value);
      end
      if (change_lanes) begin
        // Make sure a lane within the build really changes
        values[12'h040] = {27'b0, ~cfg.standby[0], 2'(cfg.dir[0]), 2'(cfg.role[0] + 2'd1)};
        apb_write(12'h040, values[12'h040]);
      end
      if (cfg !== cfg_before) fail("shadow writes changed the active configuration");
      lanes_delay = $urandom_range(200, 10);
      lanes_refuse = refuse;
      lanes_answer_on = change_lanes;
      pulses = commit_pulses;

      apb_write(12'h00C, 32'h1);
      check_read(12'h010, 32'h1, "COMMIT_STATUS after COMMIT");

      // A COMMIT while pending is ignored and shadow writes are allowed
      captured = values;
      if (change_lanes) begin
        apb_write(12'h00C, 32'h1);
        apb_write(12'h02C, 32'h0000_0ABC);
        values[12'h02C] = 32'h0000_0ABC;
      end
      wait_commit(status);
      if (change_lanes) begin
        expect_equal(status, refuse ? 32'd3 : 32'd2, "COMMIT_STATUS after lane answer");
      end else begin
        expect_equal(status, 32'd2, "COMMIT_STATUS without lane change");
      end
      if (commit_pulses != pulses + 1) fail("o_cfg_commit did not pulse exactly once");
      if (cfg !== cfg_from(captured)) fail("active configuration differs from the COMMIT capture");
      check_read(12'h014, change_lanes && refuse ? 32'h2 : 32'h1, "IRQ_STATUS after commit");
      apb_write(12'h014, 32'h3);
      check_read(12'h014, 32'h0, "IRQ_STATUS after clear");
      if (round == 0) $display("mgmt: commit status %0d, configuration matches", status);
    end

    // The late shadow write goes with the next commit
    lanes_refuse = 1'b0;
    lanes_answer_on = 1'b0;
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    if (cfg !== cfg_from(values)) fail("second commit lost a shadow written while pending");
    apb_write(12'h014, 32'h3);
    $display("mgmt: %0d commits applied", commit_pulses);
  endtask

  // Link registers with wait states
  task automatic test_link_registers();
    logic [31:0] data;
    bit error;
    int waits;
    int most = 0;
    int fewest = 1000;
    $display("mgmt: link-register reads with wait states");
    for (int i = 0; i < 40; i++) begin
      logic [31:0] expected;
      @(posedge link_clk);
      #1;
      lane_active = LANES'($urandom);
      tx_map = LANES'($urandom);
      rx_map = LANES'($urandom);
      link_up = $urandom_range(1);
      for (int l = 0; l < LANES; l++) lane_state[l] = 3'($urandom_range(6));
      table_role = (2 * LANES)'($urandom);
      table_dir = (2 * LANES)'($urandom);
      table_interval = 8'($urandom_range(255, 40));
      isolated = VCS'($urandom);
      bc_isolated = $urandom_range(1);
      expected = 0;
      expected[LANES-1:0] = lane_active;
      expected[8+:LANES] = tx_map;
      expected[16+:LANES] = rx_map;
      expected[24] = link_up;
      apb(1'b0, 12'h100, 0, data, error, waits);
      if (error) fail("LINK_STATUS read failed");
      expect_equal(data, expected, "LINK_STATUS");
      most = waits > most ? waits : most;
      fewest = waits < fewest ? waits : fewest;
      expected = 0;
      for (int l = 0; l < LANES; l++) expected[3*l+:3] = lane_state[l];
      check_read(12'h104, expected, "LANE_STATE");
      expected = 0;
      expected[VCS-1:0] = isolated;
      expected[8] = bc_isolated;
      check_read(12'h108, expected, "ISOLATION");
      check_read(12'h10C, lane_table(table_role, table_dir), "LANE_TABLE");
      check_read(12'h110, {24'h0, table_interval}, "LANE_INTERVAL");
    end
    $display("mgmt: link reads took %0d to %0d wait states", fewest, most);
    if (fewest < 1 || most >= LINK_TIMEOUT) fail("link-register wait states out of range");

    // ISOLATION is write-one-to-clear with one-cycle pulses
    for (int v = 0; v <= MAX_VCS; v++) clear_pulses[v] = 0;
    apb_write(12'h108, 32'h1FF);
    apb_write(12'h108, 32'h001);
    repeat (10) @(posedge link_clk);
    for (int v = 0; v < VCS; v++) begin
      if (clear_pulses[v] != (v == 0 ? 2 : 1)) fail($sformatf("VC %0d clear pulses wrong", v));
    end
    if (clear_pulses[MAX_VCS] != 1) fail("broadcast clear pulse wrong");
  endtask

  // Statistics: counting, clear, clear with an event, saturation
  task automatic test_counters();
    $display("mgmt: statistics counters");
    clear_counters();
    for (int round = 0; round < 4; round++) begin
      events_on = 1'b1;
      user_edac_on = 1'b1;
      event_percent = 10 + 20 * round;
      repeat (400 + $urandom_range(400)) @(posedge link_clk);
      quiet_link();
      check_counters($sformatf("after round %0d", round));
    end
    clear_counters();
    check_counters("after clear");

    // An event in the clearing cycle counts after the clear
    foreach (model_count[c]) begin
      logic [31:0] data;
      logic [31:0] expected;
      if (c != 0 && c != 16 && c != 17) continue;
      hold_counter = c;
      hold_seen_access = 1'b0;
      hold_event = 1'b1;
      repeat (20) @(posedge link_clk);
      apb_write(counter_address(c), 32'h0);
      repeat (10) @(posedge link_clk);
      if (hold_event) fail("clear never reached the link side");
      expected = (c == 17) ? 32'd3 : 32'd1;
      apb_read(counter_address(c), data);
      expect_equal(data, expected, {counter_name(c), " cleared in the cycle of an event"});
      model_count[c] = 0;
      apb_write(counter_address(c), 32'h0);
    end

    // Saturation, starting just below the top
    for (int c = 16; c < COUNTERS; c++) begin
      @(negedge link_clk);
      u_dut.u_link.count_r[c] = 32'hFFFF_FFF0;
      model_count[c] = 64'hFFFF_FFF0;
    end
    events_on = 1'b1;
    user_edac_on = 1'b1;
    event_percent = 80;
    repeat (100) @(posedge link_clk);
    quiet_link();
    check_counters("at saturation");
    for (int c = 16; c < COUNTERS; c++) begin
      if (c != 19 && c != 20 && model_count[c] != COUNT_MAX) fail("saturation not reached");
    end
    clear_counters();
    $display("mgmt: counters checked, saturation held at 0xFFFFFFFF");
  endtask

  // pslverr while the link side is held in reset
  task automatic test_link_reset_error();
    logic [31:0] data;
    logic [31:0] status;
    bit error;
    int waits;
    $display("mgmt: link side held in reset");
    link_reset_hold(1'b1);
    apb(1'b0, 12'h100, 0, data, error, waits);
    if (!error || data != 0) fail("read in link reset did not fail with zero");
    if (waits != LINK_TIMEOUT) fail($sformatf("error after %0d wait states, not 64", waits));
    apb(1'b1, 12'h1C0, 0, data, error, waits);
    if (!error) fail("write in link reset did not fail");
    check_read(12'h000, 32'h4C44_4701, "ID during link reset");

    // A commit while the link side is in reset is refused
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    expect_equal(status, 32'd3, "COMMIT_STATUS with the link in reset");
    apb_write(12'h014, 32'hFF);
    $display("mgmt: link reset access ended with pslverr after %0d wait states", waits);

    // An access in the first cycle after the reset ends
    @(posedge user_clk);
    #1;
    link_rst_n = 1'b1;
    apb_start_now = 1'b1;
    apb(1'b0, 12'h1C0, 0, data, error, waits);
    if (error) fail("first link access after link reset failed");
    expect_equal(data, 0, "RETRY after link reset");
  endtask

  // An answer that arrives after its access timed out is not taken by the next one
  task automatic test_late_answer();
    logic [31:0] data;
    logic [31:0] expected;
    bit error;
    int waits;
    $display("mgmt: late answer after a stopped link clock");
    @(posedge link_clk);
    #1;
    lane_active = '1;
    link_up = 1'b1;
    for (int l = 0; l < LANES; l++) lane_state[l] = 3'd2;
    fork
      begin
        repeat (2) @(posedge user_clk);
        link_clock_on = 1'b0;
      end
    join_none
    apb(1'b0, 12'h100, 0, data, error, waits);
    if (!error) fail("read with the link clock stopped did not time out");
    link_clock_on = 1'b1;
    expected = 0;
    for (int l = 0; l < LANES; l++) expected[3*l+:3] = lane_state[l];
    apb(1'b0, 12'h104, 0, data, error, waits);
    if (error) fail("read after the clock restarted failed");
    expect_equal(data, expected, "LANE_STATE read after a late LINK_STATUS answer");
    $display("mgmt: late answer ignored, next read took %0d wait states", waits);
    link_up = 1'b0;
    repeat (40) @(posedge user_clk);
    apb_write(12'h014, 32'hFF);
  endtask

  // IRQ set, clear and enable
  task automatic test_irq();
    logic [31:0] data;
    $display("mgmt: interrupt");
    @(posedge link_clk);
    #1;
    link_up = 1'b0;
    repeat (40) @(posedge user_clk);
    apb_write(12'h014, 32'hFF);
    apb_write(12'h018, 32'h0);
    for (int bit_index = 2; bit_index < 8; bit_index++) begin
      // Raise one event on the link side
      @(posedge link_clk);
      #1;
      case (bit_index)
        2: force events.lane_disconnect[0] = 1'b1;
        3: link_up = 1'b1;
        4: link_up = 1'b0;
        5: force events.edac_fail = 2'd1;
        6: force events.bcast_isolated = 1'b1;
        default: force bc_drop = 1'b1;
      endcase
      @(posedge link_clk);
      #1;
      release events.lane_disconnect[0];
      release events.edac_fail;
      release events.bcast_isolated;
      release bc_drop;
      repeat (30) @(posedge user_clk);
      check_read(12'h014, 32'(1 << bit_index), $sformatf("IRQ_STATUS bit %0d", bit_index));
      if (irq) fail("irq raised while disabled");
      apb_write(12'h018, 32'(1 << bit_index));
      @(posedge user_clk);
      if (!irq) fail("irq not raised when enabled");
      apb_write(12'h018, 32'(~(1 << bit_index)));
      @(posedge user_clk);
      if (irq) fail("irq raised by a disabled bit");
      apb_write(12'h018, 32'hFF);
      apb_write(12'h014, 32'(1 << bit_index));
      @(posedge user_clk);
      if (irq) fail("irq still raised after the clear");
      check_read(12'h014, 32'h0, "IRQ_STATUS after W1C");
      apb_write(12'h018, 32'h0);
    end

    // User-domain EDAC failure, and a clear in the cycle of a new event
    @(posedge user_clk);
    #1;
    force user_edac_fail = 2'd1;
    @(posedge user_clk);
    #1;
    release user_edac_fail;
    check_read(12'h014, 32'h20, "IRQ_STATUS from a user-domain EDAC failure");
    apb_write(12'h018, 32'h20);
    @(posedge user_clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h014;
    pwdata = 32'hFF;
    @(posedge user_clk);
    #1;
    penable = 1'b1;
    force user_edac_fail = 2'd2;
    @(posedge user_clk);
    if (!pready) fail("IRQ_STATUS write waited");
    #1;
    release user_edac_fail;
    psel = 1'b0;
    penable = 1'b0;
    check_read(12'h014, 32'h20, "IRQ_STATUS cleared in the cycle of a new event");
    if (!irq) fail("irq dropped by a clear that met a new event");
    apb_write(12'h014, 32'hFF);
    apb_write(12'h018, 32'h0);
    apb_read(12'h1D0, data);
    apb_write(12'h1D0, 0);
    user_fail_total = 0;
    model_count[20] = 0;
  endtask

  // User-domain reset alone, in mid-traffic
  task automatic test_user_reset();
    logic [31:0] values[logic [11:0]];
    logic [31:0] status;
    logic [31:0] data;
    link_cfg_t active;
    int pulses;
    $display("mgmt: user-domain reset alone");
    reset_values(values);
    values[12'h030] = 32'h0000_0123;
    values[12'h080] = 32'h0000_2205;
    foreach (values[address]) if (address != 12'h018) apb_write(address, values[address]);
    lanes_answer_on = 1'b0;
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    active = cfg;
    if (active !== cfg_from(values)) fail("commit before the user reset not applied");
    apb_write(12'h030, 32'h0000_0456);
    apb_write(12'h018, 32'h0000_00FF);
    events_on = 1'b1;
    event_percent = 20;
    pulses = commit_pulses;

    // Reset in the middle of a link access
    fork
      begin
        logic [31:0] ignored;
        bit error;
        int waits;
        apb(1'b0, 12'h1C4, 0, ignored, error, waits);
      end
      begin
        repeat (4) @(posedge user_clk);
      end
    join_any
    disable fork;
    user_reset();

    // An access in the first cycle after the reset ends
    apb_start_now = 1'b1;
    check_read(12'h000, 32'h4C44_4701, "ID in the first cycle after user reset");

    // Link events keep arriving, so IRQ_STATUS may hold link bits only
    apb_read(12'h014, data);
    if (data & 32'hFFFF_FF03) fail($sformatf("IRQ_STATUS 0x%08h after user reset", data));
    foreach (registers[i]) begin
      if (registers[i].address < 12'h100 && registers[i].address != 12'h014) begin
        check_read(registers[i].address, registers[i].reset, {registers[i].name, " after user reset"
                   });
      end
    end
    if (cfg !== active) fail("user reset changed the active configuration");
    if (commit_pulses != pulses) fail("user reset produced a commit");
    quiet_link();
    apb_write(12'h014, 32'hFF);
    check_counters("after user reset");

    // Commits work again
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    expect_equal(status, 32'd2, "COMMIT_STATUS after user reset");
    reset_values(values);
    if (cfg !== cfg_from(values)) fail("commit after user reset not applied");
    apb_write(12'h014, 32'hFF);
    apb_read(12'h100, data);
  endtask

  // Link-domain reset alone, in mid-traffic
  task automatic test_link_reset();
    logic [31:0] values[logic [11:0]];
    logic [31:0] status;
    link_cfg_t reset_cfg;
    int pulses;
    $display("mgmt: link-domain reset alone");
    reset_values(values);
    reset_cfg = cfg_from(values);
    values[12'h034] = 32'h0020_0033;
    values[12'h044] = 32'h0000_0015;
    values[12'h088] = 32'h0000_FFFF;
    apb_write(12'h034, values[12'h034]);
    apb_write(12'h044, values[12'h044]);
    apb_write(12'h088, values[12'h088]);
    lanes_refuse = 1'b0;
    lanes_delay = 20;
    lanes_answer_on = LANES > 1;
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    if (cfg !== cfg_from(values)) fail("commit before the link reset not applied");
    apb_write(12'h018, 32'h0000_00FF);
    apb_write(12'h014, 32'hFF);
    events_on = 1'b1;
    event_percent = 20;
    repeat (200) @(posedge link_clk);
    pulses = commit_pulses;
    link_reset_hold(1'b0);
    repeat (2) @(posedge link_clk);
    if (cfg !== reset_cfg) fail("link reset did not restore the reset configuration");
    if (commit_pulses != pulses) fail("link reset produced a commit");

    // Statistics restart; shadows are untouched
    quiet_link();
    check_counters("after link reset");
    check_read(12'h034, values[12'h034], "BCAST_CFG after link reset");
    check_read(12'h044, values[12'h044], "LANE_CFG[1] after link reset");
    check_read(12'h010, 32'd2, "COMMIT_STATUS after link reset");
    apb_write(12'h00C, 32'h1);
    wait_commit(status);
    if (cfg !== cfg_from(values)) fail("commit after the link reset not applied");
    apb_write(12'h014, 32'hFF);
    clear_counters();
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("mgmt: LANES=%0d VCS=%0d RX_FRAMES=%0d TX_FRAMES=%0d seed=%0d", LANES, VCS, RX_FRAMES,
             TX_FRAMES, seed);
    build_table();
    user_rst_n = 1'b0;
    link_rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    user_edac_correct = '0;
    user_edac_fail = '0;
    lanes_done = 1'b0;
    lanes_refused = 1'b0;
    events = '0;
    bc_drop = 1'b0;
    lane_state = '0;
    table_role = '0;
    table_dir = '0;
    table_interval = 8'd64;
    lane_active = '0;
    tx_map = '0;
    rx_map = '0;
    link_up = 1'b0;
    isolated = '0;
    bc_isolated = 1'b0;
    events_on = 1'b0;
    user_edac_on = 1'b0;
    hold_event = 1'b0;
    lanes_delay = 20;
    lanes_refuse = 1'b0;
    lanes_answer_on = 1'b0;
    apb_start_now = 1'b0;
    repeat (8) @(posedge link_clk);
    link_rst_n = 1'b1;
    user_rst_n = 1'b1;

    test_registers();
    test_commit();
    test_align_interval();
    test_link_registers();
    test_counters();
    test_irq();
    test_link_reset_error();
    test_late_answer();
    test_user_reset();
    test_link_reset();

    $display("mgmt: %0d register checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
