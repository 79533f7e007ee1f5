// Statistics checker binding

bind ets_stats ets_stats_sva #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FILL_W     (FILL_W)
) u_stats_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .phase            (phase),
    .push             (st.update_valid),
    .pop              (frame_go),
    .head_valid       (head_valid),
    .used             (queue_used),
    .frame_go         (frame_go),
    .sweep_go         (sweep_go),
    .drain_go         (drain_go),
    .head_old         (head_old),
    .head_port        (head.port),
    .old_pending      (old_pending),
    .old_ports        (old_ports),
    .drain_old        (offer_epoch != epoch),
    .port_valid       (port_valid),
    .class_valid      (class_valid),
    .stream_valid     (stream_valid),
    .snapshot_request (snapshot_request),
    .busy             (busy),
    .epoch            (epoch),
    .snapshot_done    (snapshot_done),
    .fetch_request    (fetch_request),
    .fetching         (fetching),
    .ring_lost        (st.ring_lost),
    .queue_drops_valid(st.queue_drops_valid),
    .queue_part       (queue_part),
    .update_drops     (st.update_drops),
    .update_port      (st.update_port)
);

bind ets_stats_events ets_stats_events_sva #(
    .ACC_W(ACC_W)
) u_events_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .epoch     (epoch),
    .bank      (bank),
    .offer_port(offer_port),
    .offer_take(offer_take),
    .count     (count),
    .event_add (event_add)
);
