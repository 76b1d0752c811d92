# Output hold margin for global-route repair

# Lower the minimum output delay while hold is repaired after global routing.
# The estimated parasitics put the fast-corner clock insertion about 0.5 ns
# later than the routed clock nets give, so output ports repaired to the plain
# margin still miss hold after routing. Internal paths keep HOLD_SLACK_MARGIN,
# because a global margin this large runs the clock-tree repair out of buffers.
set output_min_delay [expr {0.2 - $::env(OUTPUT_HOLD_MARGIN)}]
set_output_delay -clock link_io_clk -min $output_min_delay [get_ports {o_phy_*}]
set_output_delay -clock user_io_clk -min $output_min_delay \
  [get_ports {o_tx_tready o_rx_* o_bc_* o_apb_* o_irq}]
