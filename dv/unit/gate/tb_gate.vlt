`verilator_config
// The testbench instantiates the shared interfaces whole, and the gate engine
// and phase unit use only part of each
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
