# Equivalence of mutant M46 with the original one-port RAM wrapper, wide macro
#
# The one-row wrappers of the full-size design are built on the wide macro.
# This run takes the violation FIFO's set (256 bits by 128 words, no
# registered stages), beside the narrow set of M46.eqy.
#
# Make the mutated copy from the repository root:
#   mkdir -p build/mutants3/M46
#   git archive HEAD | tar -C build/mutants3/M46 -xf -
#   sed -i '59s/ROWS > 1/ROWS >= 1/' build/mutants3/M46/rtl/common/ets_ram_sp.sv
# then run the proof, also from the repository root:
#   eqy -f -j 8 -d build/mutants3/eqy_M46_wide dv/mutants/M46_wide.eqy

[gold]
read_slang -D ETS_MACROS -G WIDTH=256 -G DEPTH=128 -G INPUT_STAGE=0 -G OUTPUT_STAGE=0 rtl/common/macros/fakeram_256x64.sv rtl/common/macros/fakeram7_256x256.sv rtl/common/ets_ram_sp.sv --top ets_ram_sp
prep -top ets_ram_sp

[gate]
read_slang -D ETS_MACROS -G WIDTH=256 -G DEPTH=128 -G INPUT_STAGE=0 -G OUTPUT_STAGE=0 rtl/common/macros/fakeram_256x64.sv rtl/common/macros/fakeram7_256x256.sv build/mutants3/M46/rtl/common/ets_ram_sp.sv --top ets_ram_sp
prep -top ets_ram_sp

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
