[tasks]
ports2
ports3

[options]
mode prove
timeout 3000

[engines]
abc pdr

[script]
ports2: read_slang --top ets_merge_pick_formal -G ACTIVE=2 ets_pkg.sv ets_merge_pick.sv ets_merge_pick_formal.sv
ports3: read_slang --top ets_merge_pick_formal -G ACTIVE=3 ets_pkg.sv ets_merge_pick.sv ets_merge_pick_formal.sv
prep -top ets_merge_pick_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/merge/ets_merge_pick.sv
ets_merge_pick_formal.sv
