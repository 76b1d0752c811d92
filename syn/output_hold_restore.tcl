# Output hold margin restored

# Restore the minimum output delay of the constraints before the routed
# design is written and signed off.
set_output_delay -clock link_io_clk -min 0.2 [get_ports {o_phy_*}]
set_output_delay -clock user_io_clk -min 0.2 [get_ports {o_tx_tready o_rx_* o_bc_* o_apb_* o_irq}]
