`verilator_config

// Port A of a two-port macro only writes, so its read data is left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/ldg_ram_2p.sv" -match "*A_DOUT*"

// The simulation models keep every macro pin, also the timing and BIST pins
// that they don't model
lint_off -rule UNUSEDSIGNAL -file "*rtl/sram_models/*"

// The package holds constants for every unit, and a lint run of one unit
// uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/ldg_pkg.sv"

// The lane receivers measure the far end's ALIGN interval, so the lane set's
// receive interval outputs are left open in the top level
lint_off -rule PINCONNECTEMPTY -file "*rtl/ldg_top.sv" -match "*o_rx_*"
