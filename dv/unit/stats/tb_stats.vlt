`verilator_config

// Keep the design in a class of its own, so its files can be optimized apart from the testbench
no_inline -module "ets_stats"
