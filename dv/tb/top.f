+incdir+dv/tb
+incdir+dv/tb/tests
dv/tb/ldg_tb_8b10b_pkg.sv
dv/tb/ldg_tb_phy_channel.sv
dv/tb/ldg_tb_link_channel.sv
dv/tb/ldg_tb_pkg.sv
dv/tb/ldg_tb_qos_pkg.sv
dv/tb/ldg_tb_axi_source.sv
dv/tb/ldg_tb_axi_sink.sv
dv/tb/ldg_tb_bcast.sv
dv/tb/ldg_tb_apb_host.sv
dv/tb/ldg_tb_link_monitor.sv
dv/tb/ldg_tb_lset_tags.sv
dv/tb/ldg_tb_lane_check.sv
dv/tb/ldg_tb_cover.sv
dv/tb/ldg_tb_credit_check.sv
dv/tb/ldg_tb_top.sv
