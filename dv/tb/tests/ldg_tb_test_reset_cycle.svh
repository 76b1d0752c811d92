// Reset cycle checks

// Entries into reset after a run, per end and domain, and transfers seen at the entry edge
localparam int DOMAIN_USER = 0;
localparam int DOMAIN_LINK = 1;
int reset_entries[ENDS][2];
int entry_transfers[ENDS];

for (genvar e = 0; e < ENDS; e++) begin : gen_reset_cycle
  logic user_port_q = 1'b0;
  logic link_port_q = 1'b0;
  bit user_primed = 1'b0;
  bit link_primed = 1'b0;

  // Check the user domain at every edge of its clock
  always @(posedge user_clk[e]) begin
    logic internal;
    internal = gen_end[e].u_dut.user_rst_n;

    // Enter and leave reset exactly one edge after the port is sampled
    if (user_primed && internal !== user_port_q)
      fail($sformatf("end %s: user logic reset %b at an edge after the port was sampled %b",
                     end_name(e), internal, user_port_q));

    // Close the user ports from the edge at which the logic is in reset
    if (user_primed && !internal) begin
      if (tx_tready[e] != '0 || rx_tvalid[e] != '0 || bc_tx_ready[e] || bc_rx_valid[e])
        fail($sformatf(
             "end %s: user port open while the logic is in reset (tready %b, tvalid %b, broadcast ready %b, valid %b)",
             end_name(e), tx_tready[e], rx_tvalid[e], bc_tx_ready[e], bc_rx_valid[e]));
    end

    // Count an entry that follows a run, and any transfer taken at the edge that samples the port low
    if (user_primed && user_port_q && !user_rst_n[e]) begin
      reset_entries[e][DOMAIN_USER]++;
      if ((tx_tvalid[e] & tx_tready[e]) != '0 || (rx_tvalid[e] & rx_tready[e]) != '0 ||
          (bc_tx_valid[e] && bc_tx_ready[e]) || (bc_rx_valid[e] && bc_rx_ready[e])) begin
        entry_transfers[e]++;
        $display("  end %s: transfer taken at the edge that samples the user reset, link cycle %0d",
                 end_name(e), link_cycle);
      end
    end
    user_primed = 1'b1;
    user_port_q = user_rst_n[e];
  end

  // Check the link domain at every edge of its clock
  always @(posedge link_clk) begin
    logic internal;
    internal = gen_end[e].u_dut.link_rst_n;
    if (link_primed && internal !== link_port_q)
      fail($sformatf("end %s: link logic reset %b at an edge after the port was sampled %b",
                     end_name(e), internal, link_port_q));
    if (link_primed && link_port_q && !link_rst_n[e]) reset_entries[e][DOMAIN_LINK]++;
    link_primed = 1'b1;
    link_port_q = link_rst_n[e];
  end
end

// A single-domain reset test must have reached the checks above
task automatic check_reset_cycles();
  int user_entries;
  int link_entries;
  user_entries = 0;
  link_entries = 0;
  for (int e = 0; e < ENDS; e++) begin
    user_entries += reset_entries[e][DOMAIN_USER];
    link_entries += reset_entries[e][DOMAIN_LINK];
  end
  $display("reset cycles: %0d user and %0d link entries checked, %0d transfers at an entry edge",
           user_entries, link_entries, entry_transfers[END_A] + entry_transfers[END_B]);
  if (test_name == "loss_user_reset" && user_entries == 0)
    fail("no user-domain reset entry was checked");
  if (test_name == "loss_link_reset" && link_entries == 0)
    fail("no link-domain reset entry was checked");
endtask
