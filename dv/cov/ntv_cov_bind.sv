// Cover point binds
bind ntv_top ntv_cov_points u_cov_points (
    .clk(clk),
    .rst_n(rst_n),
    .sync(sync),
    .motion(motion_dbf),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid)
);

bind ntv_dbf_bs ntv_cov_bs u_cov_bs (
    .clk(clk),
    .start(start),
    .bs_left(bs_left),
    .bs_v(bs_v),
    .bs_top(bs_top),
    .bs_h(bs_h)
);
