# Extra make rules of the top-level testbench

# Compile the files that hold only test processes without optimization. gcc
# takes more than twice as long on their coroutines at -Os, and they spend
# their time waiting on events. They use the precompiled header of the slow
# files, as gcc refuses one built with other optimization flags.
LDG_TEST_PROCESSES := $(shell grep -l '^VlCoroutine .*_eval_initial__' $(VM_PREFIX)_ldg_tb_top__[0-9]*.cpp 2> /dev/null | xargs -r grep -L '^void .*___\(nba\|act\|ico\)_')

ifneq ($(LDG_TEST_PROCESSES),)
$(LDG_TEST_PROCESSES:.cpp=.o): OPT_FAST = $(OPT_SLOW)
$(LDG_TEST_PROCESSES:.cpp=.o): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(LDG_TEST_PROCESSES:.cpp=.o): $(VK_PCH_H).slow.gch
endif
