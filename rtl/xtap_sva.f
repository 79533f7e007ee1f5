rtl/sva/ets_xtap_sva.sv
rtl/sva/ets_xtap_grant_sva.sv
rtl/sva/ets_xtap_bind.sv
