`verilator_config

// The shared package and interfaces carry fields that this unit does not use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ets_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The testbench mixes 32- and 64-bit integers in its arithmetic and
// reads only some fields of the records it decodes
lint_off -rule WIDTHEXPAND -file "*dv/unit/xtap/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/xtap/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/xtap/*"
lint_off -rule BLKSEQ -file "*dv/unit/xtap/*"
lint_off -rule PROCASSINIT -file "*dv/unit/xtap/*"
