# Compiler optimization of the Verilator top-level build

# Leave the testbench, its classes and the tests at -O0
OPT_FAST := -O0
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# Optimize the design's eval code and the reference model. The precompiled
# header is built at -O0, which gcc refuses to mix with -O1, so the design
# files include their headers directly.
VTOP_DESIGN_OPT ?= -O1
Vtb_top_ets_%.o: OPT_FAST := $(VTOP_DESIGN_OPT)
Vtb_top_ets_%.o: VK_PCH_I_FAST :=
Vtb_top_ets_tb_%.o: OPT_FAST := -O0
Vtb_top_ets_tb_%.o: VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h.fast$(CFG_GCH_IF_CLANG)
ets_model%.o: OPT_FAST := -O1
