# Extra make rules for the top-level testbench build

# Compile the testbench module without optimization and without the
# precompiled header, which was built with it. Its test program is one
# coroutine of several megabytes that gcc takes many minutes to optimize,
# while the design's own classes keep the default optimization.
Vldg_tb_top___024root%.o: OPT_FAST := -O0
Vldg_tb_top___024root%.o: VK_PCH_I_FAST :=
