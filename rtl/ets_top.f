rtl/pkg/ets_pkg.sv
rtl/rx/ets_rx_pkg.sv
rtl/classify/ets_checker_pkg.sv
rtl/xtap/ets_xtap_pkg.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_classify_if.sv
rtl/if/ets_gate_if.sv
rtl/if/ets_merge_port_if.sv
rtl/if/ets_parse_if.sv
rtl/if/ets_phase_if.sv
rtl/if/ets_record_if.sv
rtl/if/ets_rx_rd_if.sv
rtl/if/ets_rx_wr_if.sv
rtl/if/ets_slave_time_if.sv
rtl/if/ets_stats_if.sv
rtl/if/ets_stream_if.sv
rtl/if/ets_regwin_if.sv
rtl/if/ets_xtap_if.sv
rtl/if/ets_xtap_merge_if.sv
rtl/if/ets_time_if.sv
rtl/common/ets_sync_bit.sv
rtl/common/ets_sync_held.sv
rtl/common/ets_reset_sync.sv
rtl/common/ets_reset_tree.sv
rtl/common/ets_cdc_flush.sv
rtl/common/ets_async_fifo.sv
rtl/common/ets_sync_bus.sv
rtl/common/ets_ram_sp.sv
rtl/common/ets_ram_1r1w.sv
rtl/rx/ets_rx_crc_step.sv
rtl/rx/ets_rx_decode.sv
rtl/rx/ets_rx_stamp.sv
rtl/rx/ets_rx_realign.sv
rtl/rx/ets_parser.sv
rtl/rx/ets_rx_capture.sv
rtl/rx/ets_rx_frontend.sv
rtl/time/ets_time_add.sv
rtl/time/ets_time_counter.sv
rtl/time/ets_timebase.sv
rtl/time/ets_sync_slave.sv
rtl/time/ets_sync_loop.sv
rtl/time/ets_port_sync.sv
rtl/queue/ets_port_cdc.sv
rtl/queue/ets_port_queue_keys.sv
rtl/queue/ets_port_queue_payload.sv
rtl/queue/ets_port_queue_control.sv
rtl/queue/ets_port_queue_losses.sv
rtl/queue/ets_port_queue.sv
rtl/classify/ets_phase_seed.sv
rtl/classify/ets_phase_recip.sv
rtl/classify/ets_phase_divide.sv
rtl/classify/ets_phase.sv
rtl/classify/ets_elapsed.sv
rtl/classify/ets_gate_prep.sv
rtl/classify/ets_gate_search.sv
rtl/classify/ets_gate_lead.sv
rtl/classify/ets_gate_schedule.sv
rtl/classify/ets_gate_control.sv
rtl/classify/ets_gate_engine.sv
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
rtl/stream/ets_stream_pkg.sv
rtl/stream/ets_stream_hash.sv
rtl/stream/ets_stream_regwin.sv
rtl/stream/ets_stream_command.sv
rtl/stream/ets_stream_table.sv
rtl/stats/ets_stats_pkg.sv
rtl/stats/ets_stats_queue.sv
rtl/stats/ets_stats_events.sv
rtl/stats/ets_stats_rmw.sv
rtl/stats/ets_stats_window.sv
rtl/stats/ets_stats.sv
rtl/merge/ets_merge_pick.sv
rtl/merge/ets_merge_read.sv
rtl/merge/ets_trigger.sv
rtl/merge/ets_record_fifo.sv
rtl/merge/ets_merge.sv
rtl/dma/ets_dma_ring_losses.sv
rtl/dma/ets_dma_ring_commit.sv
rtl/dma/ets_dma_ring_space.sv
rtl/xtap/ets_xtap_latency.sv
rtl/xtap/ets_xtap_bounds.sv
rtl/xtap/ets_xtap_value.sv
rtl/xtap/ets_xtap_index.sv
rtl/xtap/ets_xtap_kept.sv
rtl/xtap/ets_xtap_attach.sv
rtl/xtap/ets_xtap_pair.sv
rtl/xtap/ets_xtap_regs.sv
rtl/xtap/ets_xtap.sv
rtl/dma/ets_dma_ring.sv
rtl/dma/ets_dma.sv
rtl/regs/ets_regs_map_pkg.sv
rtl/regs/ets_regs_skid.sv
rtl/regs/ets_regs_axil.sv
rtl/regs/ets_regs_file.sv
rtl/regs/ets_regs_window.sv
rtl/regs/ets_regs_irq.sv
rtl/regs/ets_regs.sv
rtl/top/ets_top.sv
