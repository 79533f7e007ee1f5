# Blocks that synthesis and layout take on their own

# Each entry is name:file list:constraints, paths from the repository root
ETS_UNITS := \
	ets_rx_frontend:rtl/rx.f:syn/ets_unit_rx.sdc \
	ets_port_cdc:rtl/queue.f:syn/ets_unit_cdc.sdc \
	ets_port_sync:rtl/time.f:syn/ets_unit_cdc.sdc \
	ets_timebase:rtl/time.f:syn/ets_unit_core.sdc \
	ets_port_queue:rtl/queue.f:syn/ets_unit_core.sdc \
	ets_phase:rtl/phase.f:syn/ets_unit_core.sdc \
	ets_gate_engine:rtl/gate.f:syn/ets_unit_core.sdc \
	ets_checker:rtl/checker.f:syn/ets_unit_core.sdc \
	ets_stream_table:rtl/stream.f:syn/ets_unit_stream.sdc \
	ets_xtap:rtl/xtap.f:syn/ets_unit_core.sdc \
	ets_merge:rtl/merge.f:syn/ets_unit_core.sdc \
	ets_stats:rtl/stats.f:syn/ets_unit_core.sdc \
	ets_dma:rtl/dma.f:syn/ets_unit_core.sdc \
	ets_regs:rtl/regs.f:syn/ets_unit_core.sdc
ETS_WHOLE := ets_top:rtl/ets_top.f:syn/ets_top.sdc

# Clocks that each constraints file must define, at the periods of the
# requirements in ps. The synthesis summary and the layout report fail a
# block whose clocks differ from its file's list.
ETS_CORE_PERIOD := 1876
ETS_RX_PERIOD := 6400
ETS_CLOCKS_ets_unit_core := clk=$(ETS_CORE_PERIOD)
ETS_CLOCKS_ets_unit_stream := clk=$(ETS_CORE_PERIOD)
ETS_CLOCKS_ets_unit_rx := clk=$(ETS_RX_PERIOD)
ETS_CLOCKS_ets_unit_cdc := core_clk=$(ETS_CORE_PERIOD) rx_clk=$(ETS_RX_PERIOD)
ets_top_clocks = core_clk=$(ETS_CORE_PERIOD) $(foreach p,$(1),rx_clk_$(p)=$(ETS_RX_PERIOD))
ETS_CLOCKS_ets_top = $(call ets_top_clocks,$(ETS_PORT_INDICES))

# Clocks of a constraints file as name=period,name=period
# $(call ets_clocks,SDC)
ets_comma := ,
ets_empty :=
ets_space := $(ets_empty) $(ets_empty)
ets_clocks = $(subst $(ets_space),$(ets_comma),$(strip $(ETS_CLOCKS_$(basename $(notdir $(1))))))

# Shared wrappers, which a unit's own list may lack
ETS_COMMON_LIST := rtl/common.f

# Macros that the RAM wrappers use, named by their simulation models
ETS_MACRO_LIST := rtl/common_macros.f

# Units whose equivalence is also checked in parts, and their parts
EQ_PARTS_UNITS := ets_xtap ets_checker
EQ_PARTS_ets_xtap := ets_xtap_pair ets_xtap_kept ets_xtap_index ets_xtap_bounds ets_xtap_attach
EQ_PARTS_ets_checker := ets_checker_first ets_checker_stream ets_checker_end
