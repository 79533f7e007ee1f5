rtl/sva/ets_checker_sva.sv
rtl/sva/ets_checker_last_sva.sv
rtl/sva/ets_checker_bind.sv
rtl/sva/ets_checker_last_bind.sv
