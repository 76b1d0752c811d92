rtl/ldg_pkg.sv
rtl/ldg_lane.sv
rtl/ldg_lane_rx.sv
dv/unit/lane/ldg_lane_tb_channel.sv
dv/unit/lane/ldg_lane_tb_source.sv
dv/unit/lane/ldg_lane_tb_monitor.sv
dv/unit/lane/ldg_lane_tb.sv
