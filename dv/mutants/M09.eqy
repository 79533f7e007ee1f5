# Equivalence of mutant M09 with the original cycle-phase divider
#
# Run from the repository root after scripts/mutants_run.sh phase has left
# the surviving copy in build/mutants/M09:
#   eqy -f -j 8 -d build/mutants/eqy_M09 dv/mutants/M09.eqy

[gold]
read_slang rtl/pkg/ets_pkg.sv rtl/classify/ets_phase_divide.sv --top ets_phase_divide
prep -top ets_phase_divide

[gate]
read_slang build/mutants/M09/rtl/pkg/ets_pkg.sv build/mutants/M09/rtl/classify/ets_phase_divide.sv --top ets_phase_divide
prep -top ets_phase_divide

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
