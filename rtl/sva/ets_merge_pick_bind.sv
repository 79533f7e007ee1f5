// Merge pick checker binding

bind ets_merge_pick ets_merge_pick_sva u_pick_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state),
    .watermark   (watermark),
    .head_valid  (head_valid),
    .head_key    (head_key),
    .head_ready  (head_ready),
    .next_valid  (next_valid),
    .next_key    (next_key),
    .pick_ready  (pick_ready),
    .pick_valid  (pick_valid),
    .pick_step   (pick_step),
    .pick_port   (pick_port),
    .step_waiting(step_waiting),
    .busy        (busy)
);
