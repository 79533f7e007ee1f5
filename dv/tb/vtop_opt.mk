# Compiler optimization of the Verilator top-level build

# Compile the design's eval code at -O1, with the precompiled header, which is
# built at the same level. Constructors and initial values run once and stay
# at -O0.
OPT_FAST := -O1
OPT_SLOW := -O0
OPT_GLOBAL := -O2

# The scheduler, the testbench classes and interfaces, the rest of the
# testbench module and the runtime library run on every clock edge. With
# them at -O0 (the runtime library at -O1) they took about 70 % of a run,
# mostly in calls to small library templates that -O2 inlines. They include
# their headers directly.
VTOP_TESTBENCH_OBJECTS := Vtb_top.o Vtb_top__%.o Vtb_top_std%.o Vtb_top_ets_tb_%.o Vtb_top_tb_top__%.o
$(VTOP_TESTBENCH_OBJECTS): private OPT_FAST := -O2
$(VTOP_TESTBENCH_OBJECTS): private VK_PCH_I_FAST :=

# The file that holds the testbench module's tests is one coroutine of over
# 20 MB, which takes gcc 9 to 15 minutes even at -O0, so it stays there.
Vtb_top_tb_top__0.o: private OPT_FAST := -O0
Vtb_top_tb_top__0.o: private VK_PCH_I_FAST :=
