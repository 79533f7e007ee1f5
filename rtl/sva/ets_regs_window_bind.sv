// Register window checker binding

bind ets_regs_window ets_regs_window_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .read_fire     (read_fire),
    .read_in_window(read_in_window),
    .late_pending  (late_pending),
    .write_pulses  ({stats_win.write, xtap_win.write, stream_win.write}),
    .read_pulses   ({stats_win.read, xtap_win.read, stream_win.read})
);
