// Sync bus checker binding

bind ets_sync_bus ets_sync_bus_sva #(
    .WIDTH(WIDTH)
) u_sva (
    .src_clk    (src_clk),
    .src_rst_n  (src_rst_n),
    .src_send   (src_send),
    .src_busy   (src_busy),
    .src_done   (src_done),
    .src_ready  (src_ready),
    .src_hold   (src_hold),
    .dst_clk    (dst_clk),
    .dst_rst_n  (dst_rst_n),
    .dst_valid  (dst_valid),
    .dst_capture(dst_capture),
    .dst_data   (dst_data),
    .dst_ready  (dst_ready)
);
