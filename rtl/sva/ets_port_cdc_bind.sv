// Port crossing checker binding

bind ets_port_cdc ets_port_cdc_sva u_sva (
    .rx_clk     (rx_clk),
    .rx_rst_n   (rx_rst_n),
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .start_push (wr.start_push),
    .start_free (wr.start_free),
    .data_push  (wr.data_push),
    .data_free  (wr.data_free),
    .end_push   (wr.end_push),
    .end_free   (wr.end_free),
    .rx_ready   (rx_ready),
    .cfg_update (wr.cfg_update),
    .cfg_applied(wr.cfg_applied),
    .apply_wait (apply_wait_q),
    .ack_request(ack_request_q),
    .core_ready (core_ready),
    .rx_reset   (rd.rx_reset),
    .start_valid(rd.start_valid),
    .data_valid (rd.data_valid),
    .end_valid  (rd.end_valid),
    .cfg_send   (rd.cfg_send),
    .cfg_ack    (rd.cfg_ack)
);
