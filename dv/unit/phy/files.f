dv/unit/phy/ldg_phy_lane_check.sv
dv/unit/phy/ldg_phy_test.sv
