`verilator_config
// The unit testbenches drive only the time fields of the shared register
// and merge interfaces; the other fields belong to other units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_cfg_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/ets_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_merge_port_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/ets_merge_port_if.sv"
// The package is shared by every unit, so most of its names are unused here.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ets_pkg.sv"
// Only the testbench sets a time unit, for its fractional clock periods.
lint_off -rule TIMESCALEMOD
// Pulses at random phases use delays computed at run time.
lint_off -rule ZERODLY -file "*dv/unit/time/*"
// The synchronizer testbench has no user of the seconds pulse.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_time_if.sv"
// Testbench helpers take int port indices and keep values only for reports.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/time/tb_*"
