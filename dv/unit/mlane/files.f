dv/unit/mlane/ldg_mlane_test.sv
