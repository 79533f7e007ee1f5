// Checker last-bit assertion binding

bind ets_checker ets_checker_last_sva #(
    .PHASE_LATENCY(PHASE_LATENCY)
) u_checker_last_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .end_grant         (end_grant),
    .last_query_valid  (last_query_valid),
    .last_query_elapsed(last_query_elapsed),
    .last_valid        (gt.last_valid),
    .last_remainder    (gt.last_remainder),
    .gate_result_valid (gt.result_valid),
    .gate_result_last  (gt.result_last),
    .gate_result_entry (gt.result_entry),
    .gate_result_kind  (gt.result_kind),
    .gate_result_open  (gt.result_open),
    .gate_result_close (gt.result_close),
    .stats_write       (stats_write),
    .stats_line        (stats_line),
    .hdr_write         (hdr_write),
    .hdr_line          (hdr_line)
);
