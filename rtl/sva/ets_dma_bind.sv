// DMA checker binding

bind ets_dma ets_dma_sva u_dma_sva (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .viol_outstanding(5'(viol_outstanding)),
    .capture_held(u_capture_ring.in_valid),
    .capture_spare(u_capture_ring.spare_valid),
    .violation_held(u_violation_ring.in_valid),
    .violation_spare(u_violation_ring.spare_valid),
    .write_held(w_held),
    .timer_fire({u_violation_ring.u_commit.timer_fire_q, u_capture_ring.u_commit.timer_fire_q}),
    .commit_timer({u_violation_ring.u_commit.commit_timer, u_capture_ring.u_commit.commit_timer}),
    .coalesce_timer({u_violation_ring.cfg_q.coalesce_timer, u_capture_ring.cfg_q.coalesce_timer})
);
