// Cross-tap assertion binding

bind ets_xtap_pair ets_xtap_sva u_xtap_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .insert        (insert),
    .head_pos      (head_pos),
    .tail_pos      (tail_pos),
    .live          (live),
    .pending_count (pending_count),
    .occupied      (occupied),
    .match         (match),
    .match_index   (find_4.cand_index),
    .match_loc     (find_4.cand_loc),
    .expire        (expire),
    .expire_loc    (head_entry.loc),
    .commit        (valid_4),
    .insert_epoch  (op_4.epoch),
    .insert_ts     (op_4.ts),
    .emit_overflow (emit_overflow),
    .emit_skipped  (emit_skipped),
    .timeout_valid (timeout_valid),
    .timeout_take  (timeout_take),
    .kept_count    (kept_count),
    .verdict       (verdict),
    .result_valid  (result_valid),
    .result_kind   (result_kind),
    .taken         (valid_0),
    .taken_port    (end_port),
    .untracked     (untracked),
    .untracked_port(untracked_port)
);

bind ets_xtap ets_xtap_grant_sva u_xtap_grant_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .end_valid          (xtap.end_valid),
    .end_port           (xtap.end_port),
    .end_block          (xtap.end_block),
    .partners           (xtap.partners),
    .record_valid       (mrg.record_valid),
    .record_ready       (mrg.record_ready),
    .record_line        (mrg.record_line),
    .pair_untracked     (pair_untracked),
    .pair_untracked_port(pair_untracked_port),
    .untracked          (untracked)
);
