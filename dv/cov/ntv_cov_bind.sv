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

bind ntv_top ntv_cov_groups u_cov_groups (
    .clk  (clk),
    .rst_n(rst_n),
    .sync (sync),
    .recbc(recbc)
);

bind ntv_mbsyn_mbfsm ntv_cov_mb_errors u_cov_mb_errors (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .fail(fail),
    .value_bad(value_bad),
    .overrun(overrun),
    .watchdog_expired(watchdog_expired),
    .intra_bad(intra_bad),
    .cabac_mode(cabac_mode),
    .field_pic(field_pic),
    .mbaff(mbaff)
);

bind ntv_nal_slice ntv_cov_slice_errors u_cov_slice_errors (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .rd_err(rd_err),
    .weights_bad(weights_bad),
    .act_done(act_done),
    .act_fail(act_fail),
    .act_unsupported(act_unsupported),
    .evt_valid(evt_valid),
    .evt_ready(evt_ready),
    .evt_bad(evt_bad)
);
