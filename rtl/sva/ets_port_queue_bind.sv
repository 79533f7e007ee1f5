// Port queue checker binding

bind ets_port_queue ets_port_queue_sva #(
    .PORT(PORT)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_q         (state),
    .allocate        (allocate),
    .start_pop       (start_popped),
    .start_accept    (start_accept),
    .start_key       (start_key),
    .watermark_q     (watermark),
    .record_count_q  (record_count),
    .open_count_q    (open_count),
    .used_lines_q    (used_lines_q),
    .reserve_q       (reserve),
    .head_slot_q     (head_slot_q),
    .end_slot_q      (end_slot_q),
    .slot_ready_q    (slot_ready_q),
    .header_valid_q  (header_valid_q),
    .hdr_valid_q     (hdr_valid_q),
    .hdr_slot_q      (hdr_slot_q),
    .header_slot_q   (header_slot_q),
    .hdr_write       (cls.hdr_write),
    .hdr_slot        (cls.hdr_slot),
    .abort           (cls.abort),
    .buffer_we       (buffer_we),
    .read_grant      (read_grant),
    .slot_ready_head (slot_ready_q[head_slot_q]),
    .slot_line_head  (slot_line_q[head_slot_q]),
    .slot_lines_head (slot_lines_q[head_slot_q]),
    .head_line       (mrg.head_line),
    .head_lines      (mrg.head_lines),
    .pop_lines_q     (pop_lines_q),
    .pop_twice_q     (pop_twice_q),
    .force_pop       (force_pop),
    .rd_req          (mrg.rd_req),
    .rd_gnt          (mrg.rd_gnt),
    .rd_valid        (mrg.rd_valid),
    .merge_pop       (mrg.pop),
    .head_valid      (mrg.head_valid),
    .head_ready      (mrg.head_ready),
    .head_key        (mrg.head_key),
    .next_valid      (mrg.next_valid),
    .next_key        (mrg.next_key),
    .start_fifo_pop  (rd.start_pop),
    .start_fifo_valid(rd.start_valid),
    .data_fifo_pop   (rd.data_pop),
    .data_fifo_valid (rd.data_valid),
    .end_fifo_pop    (rd.end_pop),
    .end_fifo_valid  (rd.end_valid),
    .cfg_send        (rd.cfg_send),
    .cfg_busy        (rd.cfg_busy)
);

bind ets_port_queue_losses ets_port_queue_losses_sva #(
    .OWED_W(OWED_W),
    .LOST_W(LOST_W)
) u_losses_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .allocate     (allocate),
    .finish_accept(finish_accept),
    .flushed      (flushed),
    .owed_q       (owed_q),
    .lost_q       (lost_q),
    .drop_reset   (drop_reset)
);
