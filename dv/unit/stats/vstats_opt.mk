# Compiler optimization of the statistics testbench build

# Leave the testbench at -O0
OPT_FAST := -O0
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# Optimize the design's eval code and the model. The precompiled header is
# built at -O0, which gcc refuses to mix with -O1, so the design files include
# their headers directly.
Vtb_stats_ets_stats%.o: OPT_FAST := -O1
Vtb_stats_ets_stats%.o: VK_PCH_I_FAST :=
stats_model.o: OPT_FAST := -O1
