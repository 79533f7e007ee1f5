// Reset flush checker binding

bind ets_cdc_flush ets_cdc_flush_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state),
    .req          (req),
    .alive        (alive),
    .ack          (ack),
    .peer_ack_sync(peer_ack_sync),
    .ready        (ready)
);
