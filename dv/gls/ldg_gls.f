dv/gls/ldg_gls_tb.sv
dv/gls/ldg_gls_end.sv
dv/gls/ldg_gls_line.sv
