-f rtl/phase.f
rtl/sva/ets_phase_sva.sv
rtl/sva/ets_phase_bind.sv
dv/unit/phase/tb_phase.sv
