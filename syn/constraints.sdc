# Ledger-MLI timing constraints

# Clocks
set link_period 12.8
set user_period 10.4
create_clock -name link_clk -period $link_period [get_ports i_link_clk]
create_clock -name user_clk -period $user_period [get_ports i_user_clk]

# Unrelated domains meet only in the buffer crossings and synchronizers
set_clock_groups -asynchronous -group {link_clk} -group {user_clk}

# Link-side ports
set link_inputs [get_ports {i_phy_rx_* i_link_rst_n}]
set link_outputs [get_ports {o_phy_*}]
set_input_delay -clock link_clk -max [expr 0.4 * $link_period] $link_inputs
set_input_delay -clock link_clk -min 0.2 $link_inputs
set_output_delay -clock link_clk -max [expr 0.4 * $link_period] $link_outputs
set_output_delay -clock link_clk -min 0.2 $link_outputs

# User-side ports
set user_inputs [get_ports {i_tx_* i_rx_tready i_bc_* i_apb_* i_user_rst_n}]
set user_outputs [get_ports {o_tx_tready o_rx_* o_bc_* o_apb_* o_irq}]
set_input_delay -clock user_clk -max [expr 0.4 * $user_period] $user_inputs
set_input_delay -clock user_clk -min 0.2 $user_inputs
set_output_delay -clock user_clk -max [expr 0.4 * $user_period] $user_outputs
set_output_delay -clock user_clk -min 0.2 $user_outputs

set_load 0.01 [all_outputs]
