// Gate engine checker binding

bind ets_gate_engine ets_gate_sva #(
    .TAG_W(TAG_W)
) u_gate_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .now           (time_in.now),
    .step          (time_in.step),
    .first_valid   (gt.first_valid),
    .last_valid    (gt.last_valid),
    .last_ready    (gt.last_ready),
    .last_enter    (last_enter),
    .held_valid    (held_valid),
    .enter_tag     (in_meta[TAG_W-1:0]),
    .result_valid  (gt.result_valid),
    .result_last   (gt.result_last),
    .result_tag    (gt.result_tag),
    .result_kind   (gt.result_kind),
    .result_open   (gt.result_open),
    .result_close  (gt.result_close),
    .search_valid  (search_valid),
    .search_ready  (search_ready),
    .sched_commit  (cfg.sched_commit),
    .sched_status  (cfg.sched_status),
    .sched_event   (cfg.sched_event),
    .view          (gt.view),
    .inflight      (inflight),
    .level_wr_en   (level_wr_en),
    .level_wr_port (level_wr_addr[PAIR_W+GCL_IDX_W-1-:PORT_W]),
    .offset_wr_en  (u_search.placed_wr_en),
    .offset_wr_port(u_search.placed_wr_addr[PAIR_W+GCL_IDX_W-1-:PORT_W]),
    .class_wr_en   (class_wr_en),
    .class_wr_port (class_wr_addr[PAIR_W+CLASS_W-1-:PORT_W]),
    .load_valid    (ph.load_valid),
    .load_port     (ph.load_port)
);
