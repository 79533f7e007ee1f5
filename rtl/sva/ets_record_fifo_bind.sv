// Record FIFO checker binding

bind ets_record_fifo ets_record_fifo_sva #(
    .DEPTH_UNITS(DEPTH_UNITS)
) u_record_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .space      (space),
    .taken      (taken),
    .discarded  (discarded),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_first  (out.first),
    .out_word0  (out.data[63:0]),
    .spare_valid(spare_valid)
);
