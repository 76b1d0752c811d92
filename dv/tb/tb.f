dv/tb/ldg_tb_8b10b_pkg.sv
dv/tb/ldg_tb_phy_channel.sv
dv/tb/ldg_tb_link_channel.sv
