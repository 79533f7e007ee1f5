rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_merge_port_if.sv
rtl/if/ets_record_if.sv
rtl/if/ets_xtap_merge_if.sv
rtl/common/ets_ram_sp.sv
rtl/merge/ets_merge_pick.sv
rtl/merge/ets_merge_read.sv
rtl/merge/ets_trigger.sv
rtl/merge/ets_record_fifo.sv
rtl/merge/ets_merge.sv
rtl/sva/ets_merge_sva.sv
rtl/sva/ets_merge_bind.sv
rtl/sva/ets_merge_pick_sva.sv
rtl/sva/ets_record_fifo_sva.sv
rtl/sva/ets_merge_pick_bind.sv
rtl/sva/ets_record_fifo_bind.sv
dv/unit/merge/tb_merge.sv
