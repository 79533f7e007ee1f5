# Equivalence of mutant M46 with the original one-port RAM wrapper
#
# The mutant changes only the wrapper built with one row of macros
# (ROWS == 1), where DEPTH is at most 256 and the address is at most the
# macro's 8 address bits wide. The proof takes the widest such address
# (DEPTH 256), narrow macros and both registered stages. Every other
# parameter set elaborates the same text in both, or the same shift of an
# address of fewer bits.
#
# Make the mutated copy from the repository root:
#   mkdir -p build/mutants3/M46
#   git archive HEAD | tar -C build/mutants3/M46 -xf -
#   sed -i '59s/ROWS > 1/ROWS >= 1/' build/mutants3/M46/rtl/common/ets_ram_sp.sv
# then run the proof, also from the repository root:
#   eqy -f -j 8 -d build/mutants3/eqy_M46 dv/mutants/M46.eqy

[gold]
read_slang -D ETS_MACROS -G WIDTH=64 -G DEPTH=256 -G INPUT_STAGE=1 -G OUTPUT_STAGE=1 rtl/common/macros/fakeram_256x64.sv rtl/common/macros/fakeram7_256x256.sv rtl/common/ets_ram_sp.sv --top ets_ram_sp
prep -top ets_ram_sp

[gate]
read_slang -D ETS_MACROS -G WIDTH=64 -G DEPTH=256 -G INPUT_STAGE=1 -G OUTPUT_STAGE=1 rtl/common/macros/fakeram_256x64.sv rtl/common/macros/fakeram7_256x256.sv build/mutants3/M46/rtl/common/ets_ram_sp.sv --top ets_ram_sp
prep -top ets_ram_sp

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
