// Ring writer checker binding

bind ets_dma ets_dma_ring_checker u_ring_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .ring_cfg    (cfg.ring),
    .ring_status (cfg.ring_status),
    .awvalid     (m_axi_awvalid),
    .awready     (m_axi_awready),
    .awaddr      (m_axi_awaddr),
    .awlen       (m_axi_awlen),
    .bvalid      (m_axi_bvalid),
    .bready      (m_axi_bready),
    .lost_records(lost_records)
);
