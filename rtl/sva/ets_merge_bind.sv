// Merge checker binding

bind ets_merge ets_merge_sva #(
    .CAPTURE_UNITS(CAPTURE_UNITS)
) u_merge_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .cap_valid          (cap_valid),
    .cap_units          (cap_units),
    .cap_data           (cap_data),
    .cap_last           (cap_last),
    .cap_step           (cap_step),
    .step               (time_in.step),
    .step_waiting       (step_waiting),
    .step_reading       (step_reading),
    .step_record_pending(time_in.step_record_pending),
    .busy               (busy),
    .pop                (pop),
    .write_ptr          (16'(u_capture_fifo.write_ptr)),
    .commit_ptr         (16'(u_capture_fifo.commit_ptr)),
    .fetch_ptr          (16'(u_capture_fifo.fetch_ptr)),
    .consume_ptr        (16'(u_capture_fifo.consume_ptr)),
    .window_count       (u_capture_fifo.window_count),
    .cap_space          (cap_space),
    .trig_push          (u_trigger.push),
    .trig_windows_used  (4'(u_trigger.window_used)),
    .trig_hold          (trig_hold),
    .trig_discard       (trig_discard),
    .out_valid          (capture.valid),
    .out_ready          (capture.ready),
    .out_data           (capture.data),
    .out_first          (capture.first),
    .out_last           (capture.last),
    .out_units          (capture.unit_count)
);
