-f rtl/gate.f
rtl/classify/ets_phase_seed.sv
rtl/classify/ets_phase_recip.sv
rtl/classify/ets_phase_divide.sv
rtl/classify/ets_phase.sv
rtl/sva/ets_gate_sva.sv
rtl/sva/ets_gate_bind.sv
rtl/sva/ets_phase_sva.sv
rtl/sva/ets_phase_bind.sv
dv/unit/gate/tb_gate.sv
