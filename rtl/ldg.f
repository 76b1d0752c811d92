rtl/ldg_pkg.sv
rtl/ldg_sync.sv
rtl/ldg_cdc_count.sv
rtl/ldg_cdc_bundle.sv
rtl/ldg_async_fifo.sv
rtl/ldg_secded_enc.sv
rtl/ldg_secded_dec.sv
rtl/ldg_ram_1p.sv
rtl/ldg_ram_2p.sv
