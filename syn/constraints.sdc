# Ledger-MLI timing constraints

# Clocks
set link_period 12.8
set user_period 10.4
create_clock -name link_clk -period $link_period [get_ports i_link_clk]
create_clock -name user_clk -period $user_period [get_ports i_user_clk]

# Virtual I/O clocks
# The devices on the other side of the ports launch and capture from their own
# clock trees, which are taken to be 1.0 ns deep at every corner. Port delays
# are measured from these clocks rather than from the ideal edge, so the 0.2 ns
# minimum input delay is not met with hold buffers against this block's own
# insertion delay. Source latency is used because network latency on a virtual
# clock is dropped once the clock tree is built.
set io_insertion 1.0
create_clock -name link_io_clk -period $link_period
create_clock -name user_io_clk -period $user_period
set_clock_latency -source $io_insertion [get_clocks {link_io_clk user_io_clk}]

# Clock crossings
# The link and user clocks are unrelated, so every path between the two
# domains is bounded by the user period, the shorter one, with clock latency
# left out. A Gray count (ldg_cdc_count, the pointers and read state of
# ldg_async_fifo) can step once per source cycle, so all its bits must land
# within that time. The flop arrays read across (broadcast FIFO entries, the
# transmit buffer's last flags, the held drop counts) must settle before the
# count that qualifies them has passed its synchronizer.
set crossing_bound $user_period
set link_clocks [get_clocks {link_clk link_io_clk}]
set user_clocks [get_clocks {user_clk user_io_clk}]
set_max_delay -ignore_clock_latency -from $link_clocks -to $user_clocks $crossing_bound
set_max_delay -ignore_clock_latency -from $user_clocks -to $link_clocks $crossing_bound

# The pair from link_clk to user_io_clk times o_bc_rx_channel and o_bc_rx_data,
# which the broadcast FIFO's read mux drives from link-clock entries. Their
# bound is the same, less the user output delay.

# Unrelated clocks have no hold relation. A synchronizer's first stage may
# catch either value, and a flop array is read only after the count that
# qualifies it has been synchronized.
set_false_path -hold -from $link_clocks -to $user_clocks
set_false_path -hold -from $user_clocks -to $link_clocks

# Link-side ports
set link_inputs [get_ports {i_phy_rx_* i_link_rst_n}]
set link_outputs [get_ports {o_phy_*}]
set_input_delay -clock link_io_clk -max [expr 0.4 * $link_period] $link_inputs
set_input_delay -clock link_io_clk -min 0.2 $link_inputs
set_output_delay -clock link_io_clk -max [expr 0.4 * $link_period] $link_outputs
set_output_delay -clock link_io_clk -min 0.2 $link_outputs

# User-side ports
set user_inputs [get_ports {i_tx_* i_rx_tready i_bc_* i_apb_* i_user_rst_n}]
set user_outputs [get_ports {o_tx_tready o_rx_* o_bc_* o_apb_* o_irq}]
set_input_delay -clock user_io_clk -max [expr 0.4 * $user_period] $user_inputs
set_input_delay -clock user_io_clk -min 0.2 $user_inputs
set_output_delay -clock user_io_clk -max [expr 0.4 * $user_period] $user_outputs
set_output_delay -clock user_io_clk -min 0.2 $user_outputs

set_load 0.01 [all_outputs]
