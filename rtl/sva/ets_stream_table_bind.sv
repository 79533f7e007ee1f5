// Stream table assertion binding

bind ets_stream_table ets_stream_table_sva #(
    .TAG_W  (TAG_W),
    .INDEX_W(INDEX_W)
) u_stream_table_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(lookup.lookup_valid),
    .lookup_tag  (lookup.lookup_tag),
    .result_valid(lookup.result_valid),
    .result_tag  (lookup.result_tag),
    .cmd_valid   (cmd_valid),
    .cmd_op      (cmd_op),
    .busy        (busy),
    .done        (done),
    .done_status (done_status),
    .read_valid  (s2_valid),
    .slot_writes (slot_writes),
    .sweep_active(sweep_active),
    .sweep_write (sweep_write),
    .sweep_index (sweep_index),
    .write_grant (write_grant),
    .write_slot  (write_slot),
    .write_index (write_index),
    .write_valid (write_entry.valid),
    .write_key   (write_entry.key)
);
