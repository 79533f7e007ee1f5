// Receive checks bound into the front end

bind ets_rx_frontend ets_rx_frontend_sva #(
    .START_FREE_W($clog2(ets_pkg::START_FIFO_DEPTH) + 1),
    .DATA_FREE_W ($clog2(ets_pkg::DATA_FIFO_DEPTH) + 1),
    .END_FREE_W  ($clog2(ets_pkg::END_FIFO_DEPTH) + 1),
    .DATA_PEND_W ($clog2(ets_pkg::DATA_FIFO_DEPTH) + 2),
    .START_PEND_W($clog2(ets_pkg::START_FIFO_DEPTH) + 2)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_valid        (rx_valid),
    .ready           (wr.ready),
    .start_push      (wr.start_push),
    .start           (wr.start),
    .start_free      (wr.start_free),
    .data_push       (wr.data_push),
    .data_free       (wr.data_free),
    .end_push        (wr.end_push),
    .end_desc        (wr.end_desc),
    .end_word        (end_word),
    .end_free        (wr.end_free),
    .accept          (accept),
    .token_push      (item_push && !wr.start.is_key),
    .tick_push       (tick_push_q),
    .realign_overflow(realign_overflow),
    .data_pending    (data_pending_q),
    .start_pending   (start_pending_q),
    .cfg_update      (wr.cfg_update),
    .cfg_pending     (cfg_pending_q),
    .cfg_applied     (wr.cfg_applied)
);
