# Ledger-MLI timing before placement

# Read the slow corner and the synthesized netlist
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# Leave the reset trees to layout
# The registered resets fan out unbuffered before placement, and layout buffers
# them as trees.
set_false_path -through [get_pins {u_link_reset/o_rst_n u_user_reset/o_rst_n}]

# Report each clock's top paths, then the worst one in full
foreach clock {link_clk user_clk} {
  puts "timing period $clock [get_property [get_clocks $clock] period]"
  puts "timing group $clock"
  report_checks -path_delay max -path_group $clock -group_path_count $::env(TIMING_PATHS) \
    -endpoint_path_count 1 -format summary -no_line_splits -digits 3
  report_checks -path_delay max -path_group $clock -format full -no_line_splits -digits 3
  puts "timing group end"
}
