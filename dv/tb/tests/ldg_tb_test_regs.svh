// Register tests

// Identity, reset values, shadow registers and an unchanged commit
typedef struct {
  logic [11:0] address;
  logic [31:0] reset_value;
  logic [31:0] mask;
  logic [31:0] pattern;
} register_t;

task automatic test_apb_smoke();
  register_t registers[$];
  logic [31:0] value;
  logic [31:0] build;
  logic [31:0] lane_mask;
  logic [11:0] unused_addresses[5] = '{12'h038, 12'h0F0, 12'h114, 12'h1F0, 12'hFFC};
  realtime start;
  test_rng = new(env.cfg.seed, 32'h40A);
  bring_up();

  // Shadow registers: address, reset value, defined bits, a legal test pattern
  registers.push_back('{REG_LINK_CFG, 32'h0000_4000, 32'h0000_FF01, 32'h0000_3001});
  registers.push_back('{REG_IRQ_ENABLE, 32'h0, 32'h0000_00FF, 32'h0000_00A5});
  registers.push_back('{REG_ERROR_CFG, 32'h0008_4000, 32'h00FF_FFFF, 32'h0005_1234});
  registers.push_back('{12'h020, 32'd128, 32'h0000_0FFF, 32'h0000_0ABC});
  registers.push_back('{12'h024, 32'h0200_0008, 32'h0FFF_00FF, 32'h0123_0045});
  registers.push_back('{12'h028, 32'h0100_0020, 32'h0FFF_00FF, 32'h0321_0054});
  registers.push_back('{12'h02C, 32'd256, 32'h0000_0FFF, 32'h0000_0567});
  registers.push_back('{12'h030, 32'd64, 32'h0000_0FFF, 32'h0000_0765});
  registers.push_back('{12'h034, 32'h0000_0010, 32'hFFFF_00FF, 32'h1234_0056});
  for (int l = 0; l < TB_MAX_LANES; l++)
    registers.push_back('{REG_LANE_CFG + 12'(4 * l), l < LANES ? 32'h0 : 32'h3, 32'h1F, 32'h15});
  for (int v = 0; v < VCS; v++) begin
    registers.push_back('{REG_VC_CFG + 12'(16 * v), 32'h0000_4000, 32'h0000_FF07, 32'h0000_3305});
    registers.push_back('{REG_VC_CFG + 12'(16 * v + 4), 32'h0, 32'h0000_FFFF, 32'h0000_BEEF});
    registers.push_back('{REG_VC_CFG + 12'(16 * v + 8), 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h1357_9BDF
                        });
    registers.push_back('{REG_VC_CFG + 12'(16 * v + 12), 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h2468_ACE0
                        });
  end
  lane_mask = 32'((1 << LANES) - 1);
  build = {1'b0, 7'(FRAME_WORDS), 4'h0, 4'(TX_FRAMES), 3'h0, 5'(RX_FRAMES), 4'(VCS), 4'(LANES)};

  for (int e = 0; e < ENDS; e++) begin
    $display("phase: end %s identity and reset values", end_name(e));
    apb_read(e, REG_ID, value);
    expect_equal($sformatf("end %s ID", end_name(e)), value, 32'h4C44_4701);
    apb_read(e, REG_BUILD, value);
    expect_equal($sformatf("end %s BUILD", end_name(e)), value, build);
    foreach (registers[i]) begin
      apb_read(e, registers[i].address, value);
      expect_equal($sformatf("end %s reset value of 0x%03x", end_name(e), registers[i].address),
                   value & registers[i].mask, registers[i].reset_value);
    end
    apb_read(e, REG_COMMIT_STATUS, value);
    expect_equal($sformatf("end %s COMMIT_STATUS", end_name(e)), value, 0);
    apb_read(e, REG_ISOLATION, value);
    expect_equal($sformatf("end %s ISOLATION", end_name(e)), value, 0);
    apb_read(e, REG_IRQ_STATUS, value);
    $display("  end %s IRQ_STATUS after link up %02x", end_name(e), value);
    expect_equal($sformatf("end %s IRQ_STATUS other than link up", end_name(e)), value & 32'hF7, 0);
    expect_equal($sformatf("end %s IRQ_STATUS link up", end_name(e)), value[3], 1);
    apb_write(e, REG_IRQ_STATUS, 32'hFF);
    apb_read(e, REG_IRQ_STATUS, value);
    expect_equal($sformatf("end %s IRQ_STATUS after writing ones", end_name(e)), value, 0);
    apb_read(e, REG_LINK_STATUS, value);
    expect_equal($sformatf("end %s LINK_STATUS", end_name(e)), value, {
                 7'd0, 1'b1, lane_mask[7:0], lane_mask[7:0], lane_mask[7:0]});
    apb_read(e, REG_LANE_STATE, value);
    for (int l = 0; l < LANES; l++)
    expect_equal($sformatf("end %s LANE_STATE lane %0d", end_name(e), l), value[3*l+:3],
                 LANE_STATE_ACTIVE);
    for (logic [11:0] address = REG_RX_ERROR; address <= REG_BABBLE; address += 4) begin
      apb_read(e, address, value);
      expect_equal($sformatf("end %s counter 0x%03x", end_name(e), address), value, 0);
    end

    // Check that LANE_INTERVAL holds the reset table's interval and ignores writes
    apb_read(e, REG_LANE_INTERVAL, value);
    expect_equal($sformatf("end %s LANE_INTERVAL", end_name(e)), value, 64);
    apb_write(e, REG_LANE_INTERVAL, 32'hFFFF_FFFF);
    apb_read(e, REG_LANE_INTERVAL, value);
    expect_equal($sformatf("end %s LANE_INTERVAL after a write", end_name(e)), value, 64);

    // Unmapped addresses read zero and ignore writes
    foreach (unused_addresses[i]) begin
      apb_write(e, unused_addresses[i], 32'hFFFF_FFFF);
      apb_read(e, unused_addresses[i], value);
      expect_equal($sformatf("end %s unmapped 0x%03x", end_name(e), unused_addresses[i]), value, 0);
    end

    // Shadows read back, then get their reset values again
    $display("phase: end %s shadow registers", end_name(e));
    foreach (registers[i]) apb_write(e, registers[i].address, registers[i].pattern);
    foreach (registers[i]) begin
      apb_read(e, registers[i].address, value);
      expect_equal($sformatf("end %s read back 0x%03x", end_name(e), registers[i].address),
                   value & registers[i].mask, registers[i].pattern & registers[i].mask);
    end
    foreach (registers[i]) apb_write(e, registers[i].address, registers[i].reset_value);

    // An unchanged commit completes as done
    $display("phase: end %s commit with unchanged lanes", end_name(e));
    apb_write(e, REG_COMMIT, 1);
    start = now();
    do begin
      apb_read(e, REG_COMMIT_STATUS, value);
      if (value[1:0] != 2'd1) break;
      run_link(10);
    end while (link_cycles(
        start, now()
    ) < 5000);
    $display("  end %s COMMIT_STATUS %0d after %0d link cycles", end_name(e), value[1:0],
             link_cycles(start, now()));
    expect_equal($sformatf("end %s COMMIT_STATUS after commit", end_name(e)), value, 2);
    apb_read(e, REG_IRQ_STATUS, value);
    expect_equal($sformatf("end %s IRQ_STATUS commit done", end_name(e)), value[0], 1);
    apb_write(e, REG_IRQ_STATUS, 32'h1);
    apb_read(e, REG_IRQ_STATUS, value);
    expect_equal($sformatf("end %s IRQ_STATUS commit done after clear", end_name(e)), value[0], 0);
  end
  report_mismatches("registers");

  // The link still carries traffic after the commits
  start = now();
  set_traffic(END_A, 20);
  set_traffic(END_B, 20);
  wait_delivered("apb smoke");
  print_traffic(start);
  check_both(clean_expectation(), clean_expectation());
endtask
