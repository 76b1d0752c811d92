# Ledger-MLI layout figures

set report [open $::env(REPORTS_DIR)/6_ldg_layout.rpt w]

# Write the worst setup and hold slack of every clock at every corner
foreach corner_name $::env(CORNERS) {
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set path_ends [find_timing_paths -path_delay $delay -scenes $corner_name \
        -path_group $clock_name -group_path_count 1 -endpoint_path_count 1]
      if { [llength $path_ends] == 0 } {
        puts $report "slack $corner_name $clock_name $check none"
      } else {
        set slack [sta::format_time [[lindex $path_ends 0] slack] 3]
        puts $report "slack $corner_name $clock_name $check $slack"
      }
    }
  }
}

# Write the worst slack of every crossing between the link and user clocks
set link_group {link_clk link_io_clk}
set user_group {user_clk user_io_clk}
foreach corner_name $::env(CORNERS) {
  foreach {from_group to_group} [list $link_group $user_group $user_group $link_group] {
    foreach from_clock $from_group {
      foreach to_clock $to_group {
        set path_ends [find_timing_paths -path_delay max -scenes $corner_name \
          -from [get_clocks $from_clock] -to [get_clocks $to_clock] \
          -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
        if { [llength $path_ends] == 0 } {
          puts $report "crossing $corner_name $from_clock $to_clock none"
        } else {
          set slack [sta::format_time [[lindex $path_ends 0] slack] 3]
          set endpoint [get_full_name [[lindex $path_ends 0] pin]]
          puts $report "crossing $corner_name $from_clock $to_clock $slack $endpoint"
        }
      }
    }
  }
}

# Count signal nets that carry no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted_nets
  }
}
puts $report "nets signal $signal_nets"
puts $report "nets unrouted $unrouted_nets"

close $report
