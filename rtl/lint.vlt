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

// The checker presents a last-bit lookup at the same distance from its take
// as a first-bit lookup and takes one request a cycle, so the two never meet
// and a last-bit lookup never waits. The checker therefore has no use for
// last_ready, and its bound module asserts that last_ready is high whenever
// a last-bit lookup is presented.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_gate_if.sv" -match "*last_ready*"

// Names that are common C++ words draw a warning; the name abort is
// part of the classify interface and has no C++ meaning here
lint_off -rule SYMRSVDWORD -file "*rtl/if/ets_classify_if.sv" -match "*abort*"

// Units decode whole words of their register window
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_regwin_if.sv" -match "*write_addr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_regwin_if.sv" -match "*read_addr*"

