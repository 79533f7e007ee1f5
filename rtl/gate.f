rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_phase_if.sv
rtl/if/ets_gate_if.sv
rtl/common/ets_ram_1r1w.sv
rtl/classify/ets_elapsed.sv
rtl/classify/ets_gate_prep.sv
rtl/classify/ets_gate_search.sv
rtl/classify/ets_gate_lead.sv
rtl/classify/ets_gate_schedule.sv
rtl/classify/ets_gate_control.sv
rtl/classify/ets_gate_engine.sv
