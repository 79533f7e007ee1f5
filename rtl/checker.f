rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_classify_if.sv
rtl/if/ets_phase_if.sv
rtl/if/ets_gate_if.sv
rtl/if/ets_stream_if.sv
rtl/if/ets_stats_if.sv
rtl/if/ets_xtap_if.sv
rtl/classify/ets_checker_pkg.sv
rtl/xtap/ets_xtap_pkg.sv
rtl/common/ets_ram_1r1w.sv
rtl/classify/ets_elapsed.sv
rtl/classify/ets_checker_add.sv
rtl/classify/ets_checker_shift.sv
rtl/classify/ets_checker_distance.sv
rtl/classify/ets_checker_skid.sv
rtl/classify/ets_checker_inbox.sv
rtl/classify/ets_checker_arbiter.sv
rtl/classify/ets_checker_context.sv
rtl/classify/ets_checker_first.sv
rtl/classify/ets_checker_end.sv
rtl/classify/ets_checker_xtap.sv
rtl/classify/ets_checker_last.sv
rtl/classify/ets_checker_alarm.sv
rtl/classify/ets_checker_stream.sv
rtl/classify/ets_checker_stats.sv
rtl/classify/ets_checker_bank.sv
rtl/classify/ets_checker_switch.sv
rtl/classify/ets_checker.sv
