// Async FIFO checker binding

bind ets_async_fifo ets_async_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .STAGES(STAGES)
) u_sva (
    .wr_clk   (wr_clk),
    .wr_rst_n (wr_rst_n),
    .wr_push  (wr_push),
    .wr_data  (wr_data),
    .wr_free  (wr_free),
    .wr_ready (wr_ready),
    .wr_clear (wr_clear),
    .wr_accept(wr_accept),
    .wr_gray  (wr_gray),
    .rd_clk   (rd_clk),
    .rd_rst_n (rd_rst_n),
    .rd_valid (rd_valid),
    .rd_data  (rd_data),
    .rd_pop   (rd_pop),
    .rd_ready (rd_ready),
    .rd_clear (rd_clear),
    .rd_accept(rd_accept),
    .rd_gray  (rd_gray),
    .rd_peer_gray(rd_peer_gray),
    .rd_ack(rd_ack),
    .rd_draining(rd_draining),
    .rd_drain_final(rd_drain_final)
);
