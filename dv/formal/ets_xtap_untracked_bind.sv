// Cross-tap untracked join proof binding

bind ets_xtap ets_xtap_untracked_check u_untracked_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .end_valid          (xtap.end_valid),
    .end_port           (xtap.end_port),
    .pair_untracked     (pair_untracked),
    .pair_untracked_port(pair_untracked_port),
    .untracked          (untracked)
);
