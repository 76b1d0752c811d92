# Ledger-MLI SRAM macro positions, LANES=1, VCS=1

# Place a row of macros along the bottom edge, pins facing up
# The macros bring every signal pin out on one edge. Facing two of them at each other leaves
# their pins in one halo channel, which the router cannot escape, so every macro faces the core.
place_macro -macro_name {u_vc_rx_buf/u_ram/g_macro.g_row\[0\].g_column\[1\].g_shape.u_macro} \
  -location {40.5 42.68} -orientation MX
place_macro -macro_name {u_vc_rx_buf/u_ram/g_macro.g_row\[0\].g_column\[0\].g_shape.u_macro} \
  -location {766.0 42.68} -orientation MX
place_macro -macro_name {u_vc_tx_buf/u_ram/g_macro.g_row\[0\].g_column\[0\].g_shape.u_macro} \
  -location {1491.5 42.68} -orientation MX

# Place a row along the top edge, pins facing down
place_macro -macro_name {u_retry_buf/u_ram/g_macro.g_row\[0\].g_column\[0\].g_shape.u_macro} \
  -location {40.5 2030.2} -orientation R0
place_macro -macro_name {u_vc_tx_buf/u_ram/g_macro.g_row\[0\].g_column\[1\].g_shape.u_macro} \
  -location {1491.5 2084.57} -orientation R0
