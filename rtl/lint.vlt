// Lint waivers for the shipped builds, each with its reason

`verilator_config

// The shared package names every width of the block, and a build or unit
// uses only some of them
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ets_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/ets_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/stats/ets_stats_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/stats/ets_stats_pkg.sv"

// The classifier relies on the fixed latencies of the phase unit, the
// gate engine and the stream table; their result valid, tag and slot outputs are read only by
// the bound checker modules, which are not part of the shipped build
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_phase_if.sv" -match "*result_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_phase_if.sv" -match "*result_tag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_gate_if.sv" -match "*result_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_gate_if.sv" -match "*result_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_gate_if.sv" -match "*result_tag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_stream_if.sv" -match "*result_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_stream_if.sv" -match "*result_tag*"

// The checker takes the windows at a schedule switch from the gate
// engine's per-class switch windows and issues no last-bit lookup, so the
// background slot's ready has no reader (listed as a known issue)
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_gate_if.sv" -match "*last_ready*"

// Names that are common C++ words draw a warning; the name abort is
// part of the classify interface and has no C++ meaning here
lint_off -rule SYMRSVDWORD -file "*rtl/if/ets_classify_if.sv" -match "*abort*"

// Units decode whole words of their register window
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_regwin_if.sv" -match "*write_addr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_regwin_if.sv" -match "*read_addr*"

