// ut_dv_top_bind: attaches the bench's port checkers to ut_dma_top: AXI4 rules and
// invariants on the data port and the descriptor port, AXI4-Stream rules on egress and
// ingress (the null close of a drain on egress only; on ingress the beats the bench sends
// off the packed TKEEP form on purpose are announced by its source), the data port's write
// strobe rules, APB4 rules, and completions after egress. Limits from ut_cfg_pkg.
bind ut_dma_top ut_dv_axi_chk #(
    .PORT           ("data"),
    .DW             (ut_cfg_pkg::DATA_W),
    .AW             (ut_cfg_pkg::ADDR_W),
    .MAX_RD_BEATS   (ut_cfg_pkg::BURST_BEATS),
    .MAX_WR_BEATS   (ut_cfg_pkg::BURST_BEATS),
    .MAX_RD_INFLIGHT(ut_cfg_pkg::RD_BURSTS),
    .MAX_WR_INFLIGHT(ut_cfg_pkg::WR_BURSTS),
    .ID_LIMIT       (ut_cfg_pkg::NUM_CH),
    .FIXED_OK       (1'b1),
    .WSTRB_RULES    (1'b1)
) u_dv_data_chk (
    .clk    (clk),
    .rst_n  (core_rst_n),
    .awid   (m_awid),
    .awaddr (m_awaddr),
    .awlen  (m_awlen),
    .awsize (m_awsize),
    .awburst(m_awburst),
    .awvalid(m_awvalid),
    .awready(m_awready),
    .wdata  (m_wdata),
    .wstrb  (m_wstrb),
    .wlast  (m_wlast),
    .wvalid (m_wvalid),
    .wready (m_wready),
    .bvalid (m_bvalid),
    .bready (m_bready),
    .arid   (m_arid),
    .araddr (m_araddr),
    .arlen  (m_arlen),
    .arsize (m_arsize),
    .arburst(m_arburst),
    .arvalid(m_arvalid),
    .arready(m_arready),
    .rvalid (m_rvalid),
    .rready (m_rready),
    .rlast  (m_rlast)
);

bind ut_dma_top ut_dv_axi_chk #(
    .PORT           ("desc"),
    .DW             (ut_cfg_pkg::DESC_PORT_W),
    .AW             (ut_cfg_pkg::ADDR_W),
    .MAX_RD_BEATS   (ut_cfg_pkg::PREFETCH * ut_pkg::DESC_BEATS),
    .MAX_WR_BEATS   (8 * ut_pkg::CPL_REC_BEATS),
    .MAX_RD_INFLIGHT(ut_cfg_pkg::FETCH_INFLIGHT),
    .MAX_WR_INFLIGHT(64),
    .ID_LIMIT       (64),
    .FIXED_OK       (1'b0)
) u_dv_desc_chk (
    .clk    (clk),
    .rst_n  (core_rst_n),
    .awid   (d_awid),
    .awaddr (d_awaddr),
    .awlen  (d_awlen),
    .awsize (d_awsize),
    .awburst(d_awburst),
    .awvalid(d_awvalid),
    .awready(d_awready),
    .wdata  (d_wdata),
    .wstrb  (d_wstrb),
    .wlast  (d_wlast),
    .wvalid (d_wvalid),
    .wready (d_wready),
    .bvalid (d_bvalid),
    .bready (d_bready),
    .arid   (d_arid),
    .araddr (d_araddr),
    .arlen  (d_arlen),
    .arsize (d_arsize),
    .arburst(d_arburst),
    .arvalid(d_arvalid),
    .arready(d_arready),
    .rvalid (d_rvalid),
    .rready (d_rready),
    .rlast  (d_rlast)
);

bind ut_dma_top ut_dv_axis_chk #(
    .PORT      ("egress"),
    .DW        (ut_cfg_pkg::STREAM_W),
    .TIDW      (ut_pkg::CH_W),
    .ID_LIMIT  (ut_cfg_pkg::NUM_CH),
    .NULL_CLOSE(1'b1)
) u_dv_egress_chk (
    .clk   (clk),
    .rst_n (core_rst_n),
    .tdata (eg_tdata),
    .tkeep (eg_tkeep),
    .tlast (eg_tlast),
    .tid   (eg_tid),
    .tvalid(eg_tvalid),
    .tready(eg_tready)
);

bind ut_dma_top ut_dv_axis_chk #(
    .PORT      ("ingress"),
    .DW        (ut_cfg_pkg::STREAM_W),
    .TIDW      (4),
    .ID_LIMIT  (16),
    .SRC_TOKENS(1'b1)
) u_dv_ingress_chk (
    .clk   (clk),
    .rst_n (core_rst_n),
    .tdata (in_tdata),
    .tkeep (in_tkeep),
    .tlast (in_tlast),
    .tid   (in_tdest),
    .tvalid(in_tvalid),
    .tready(in_tready)
);

bind ut_dma_top ut_dv_apb_chk #(
    .AW      (ut_pkg::APB_ADDR_W),
    .MAX_WAIT(64)
) u_dv_apb_chk (
    .pclk   (pclk),
    .presetn(apb_rst_n),
    .psel   (psel),
    .penable(penable),
    .paddr  (paddr),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pready (pready)
);

bind ut_dma_top ut_dv_cpl_chk #(
    .SDW(ut_cfg_pkg::STREAM_W),
    .DDW(ut_cfg_pkg::DESC_PORT_W)
) u_dv_cpl_chk (
    .clk      (clk),
    .rst_n    (core_rst_n),
    .eg_tkeep (eg_tkeep),
    .eg_tvalid(eg_tvalid),
    .eg_tready(eg_tready),
    .d_awvalid(d_awvalid),
    .d_awready(d_awready),
    .d_wdata  (d_wdata),
    .d_wstrb  (d_wstrb),
    .d_wlast  (d_wlast),
    .d_wvalid (d_wvalid),
    .d_wready (d_wready),
    .m_awvalid(m_awvalid)
);
