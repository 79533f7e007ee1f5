rtl/pkg/ets_pkg.sv
rtl/if/ets_phase_if.sv
rtl/classify/ets_phase_seed.sv
rtl/classify/ets_phase_recip.sv
rtl/classify/ets_phase_divide.sv
rtl/classify/ets_phase.sv
