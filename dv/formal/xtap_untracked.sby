[tasks]
prove

[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang --keep-hierarchy --top ets_xtap_untracked_formal ets_pkg.sv ets_xtap_pkg.sv ets_time_if.sv ets_regwin_if.sv ets_xtap_if.sv ets_xtap_merge_if.sv ets_ram_1r1w.sv ets_xtap_latency.sv ets_xtap_bounds.sv ets_xtap_value.sv ets_xtap_index.sv ets_xtap_kept.sv ets_xtap_attach.sv ets_xtap_pair.sv ets_xtap_regs.sv ets_xtap.sv ets_xtap_untracked_check.sv ets_xtap_untracked_bind.sv ets_xtap_untracked_formal.sv
cutpoint ets_xtap_index* ets_xtap_kept* ets_xtap_attach* ets_xtap_regs* ets_xtap_bounds* ets_xtap_value* ets_xtap_latency* ets_ram_1r1w*
prep -top ets_xtap_untracked_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/xtap/ets_xtap_pkg.sv
../../rtl/if/ets_time_if.sv
../../rtl/if/ets_regwin_if.sv
../../rtl/if/ets_xtap_if.sv
../../rtl/if/ets_xtap_merge_if.sv
../../rtl/common/ets_ram_1r1w.sv
../../rtl/xtap/ets_xtap_latency.sv
../../rtl/xtap/ets_xtap_bounds.sv
../../rtl/xtap/ets_xtap_value.sv
../../rtl/xtap/ets_xtap_index.sv
../../rtl/xtap/ets_xtap_kept.sv
../../rtl/xtap/ets_xtap_attach.sv
../../rtl/xtap/ets_xtap_pair.sv
../../rtl/xtap/ets_xtap_regs.sv
../../rtl/xtap/ets_xtap.sv
ets_xtap_untracked_check.sv
ets_xtap_untracked_bind.sv
ets_xtap_untracked_formal.sv
