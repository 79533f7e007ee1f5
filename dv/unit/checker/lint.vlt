`verilator_config

// The shared package and interfaces carry fields that this unit does not use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ets_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/xtap/ets_xtap_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule SYMRSVDWORD -file "*rtl/if/ets_classify_if.sv"

// The testbench mixes 32- and 64-bit integers in its arithmetic, and its
// models update their own state with blocking assignments in clocked blocks
lint_off -rule WIDTHEXPAND -file "*dv/unit/checker/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/checker/*"
lint_off -rule BLKSEQ -file "*dv/unit/checker/*"
lint_off -rule PROCASSINIT -file "*dv/unit/checker/*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/checker/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/checker/*"
