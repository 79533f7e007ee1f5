# Proof that mutant M34 cannot change the cross-tap index
#
# M34 sets valid_2 in the reset branch, so it differs from the original only
# in the cycle after a reset cycle, and valid_2 is read only where it gates
# hit into hit_3. The proof shows hit is all zero in that cycle, so hit_3 and
# everything after it are the same in both.
#
# Make the checked copy from the repository root:
#   mkdir -p build/mutants_sby
#   sed '/^endmodule/e cat dv/mutants/M34_reset_check.svh' rtl/xtap/ets_xtap_index.sv \
#     > build/mutants_sby/ets_xtap_index.sv
# then run the proof, also from the repository root:
#   sby -f -d build/mutants_sby/M34 dv/mutants/M34.sby

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang ets_pkg.sv ets_xtap_pkg.sv ets_ram_1r1w.sv ets_xtap_index.sv --top ets_xtap_index
prep -top ets_xtap_index
# Drop the pick tree after stage 3, which the property does not read and
# whose array loop the solver back end takes for a combinational loop
delete o:match_* o:free_*
opt_clean -purge

[files]
rtl/pkg/ets_pkg.sv
rtl/xtap/ets_xtap_pkg.sv
rtl/common/ets_ram_1r1w.sv
build/mutants_sby/ets_xtap_index.sv
