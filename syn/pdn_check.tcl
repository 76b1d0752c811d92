# Ledger-MLI power grid check

# Stop the flow on a supply net that leaves an instance unconnected
foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning -error_file $::env(REPORTS_DIR)/pdn_$net.rpt
}
