// Port synchronizer checker binding

bind ets_port_sync ets_port_sync_sva u_port_sync_sva (
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .rx_clk        (rx_clk),
    .rx_rst_n      (rx_rst_n),
    .core_send     (core_send),
    .core_adjust   (core_msg.adjust),
    .core_busy     (core_busy),
    .locked        (locked),
    .synced        (synced),
    .tracking_lost (u_loop.tracking_lost),
    .track         (u_loop.t1_valid),
    .integral      (u_loop.integral),
    .integral_step (u_loop.t1_integral_step),
    .rx_valid      (rx_valid),
    .rx_adjust     (rx_msg.adjust),
    .adjust_busy   (u_slave.adjust_busy),
    .slave_epoch   (u_slave.epoch),
    .slave_sec     (u_slave.sec),
    .slave_ns      (u_slave.ns),
    .slave_frac    (u_slave.frac),
    .slave_load    (u_slave.load),
    .slave_load_sec(u_slave.load_sec)
);
