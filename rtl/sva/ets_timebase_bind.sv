// Time base checker binding

bind ets_timebase ets_timebase_sva u_timebase_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .tb_step       (cfg.tb_step),
    .tb_step_done  (cfg.tb_step_done),
    .tb_step_status(cfg.tb_step_status),
    .step          (master.step),
    .second        (master.second),
    .epoch         (epoch),
    .sec           (sec),
    .ns            (ns),
    .frac          (frac),
    .incr          (incr),
    .step_active   (step_active),
    .any_behind    (any_behind),
    .pps_rise      (pps_rise),
    .pps_event     (pps_event),
    .load          (load),
    .load_sec      (load_sec)
);
