rtl/sva/ets_checker_sva.sv
rtl/sva/ets_checker_bind.sv
