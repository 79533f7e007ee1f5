// Statistics table checker binding

bind ets_stats_rmw ets_stats_rmw_sva #(
    .ROWS    (ROWS),
    .FIELDS  (FIELDS),
    .FIELD_W (FIELD_W),
    .STEP_W  (STEP_W),
    .TAGS    (TAGS),
    .SATURATE(SATURATE)
) u_rmw_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (phase),
    .req_valid   (req_valid),
    .req_index   (req_index),
    .req_epoch   (req_epoch),
    .req_clear   (req_clear),
    .req_step    (req_step),
    .req_group   (req_group),
    .copy_in     (copy_in),
    .fetch_valid (fetch_valid),
    .fetch_index (fetch_index),
    .valid_3     (valid_3),
    .near_3      (near_3),
    .far_3       (far_3),
    .group_copy  (group_copy),
    .valid_4     (valid_4),
    .result_row  (result_row),
    .copy_4      (copy_4),
    .copy_index_4(copy_index_4),
    .copy_data_4 (copy_data_4),
    .fetch_data  (fetch_data)
);
