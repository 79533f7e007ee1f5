// Checker assertion binding

bind ets_checker ets_checker_sva #(
    .PHASE_LATENCY(PHASE_LATENCY),
    .GATE_LATENCY (GATE_LATENCY)
) u_checker_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .start_valid       (start_valid),
    .start_is_tick     (start_is_tick),
    .start_key         (start_key),
    .end_valid         (end_valid),
    .end_slot          (end_slot),
    .start_take        (start_take),
    .end_take          (end_take),
    .hold              (hold),
    .hold_from         (hold_from),
    .context_room      (context_room),
    .head_ready        (head_ready),
    .head              (head),
    .context_used      (context_used),
    .hdr_write         (hdr_write),
    .hdr_slot          (hdr_slot),
    .violation         (violation),
    .alarm             (alarm),
    .alarm_clear       (cfg.alarm_clear),
    .phase_query_valid (ph.query_valid),
    .phase_query_tag   (ph.query_tag),
    .phase_result_valid(ph.result_valid),
    .phase_result_tag  (ph.result_tag),
    .first_valid       (gt.first_valid),
    .first_tag         (gt.first_tag),
    .last_valid        (gt.last_valid),
    .gate_result_valid (gt.result_valid),
    .gate_result_last  (gt.result_last),
    .gate_result_tag   (gt.result_tag)
);
