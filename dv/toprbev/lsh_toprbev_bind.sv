// =============================================================================
// lsh_toprbev_bind.sv : binds the rebuild event module into lsh_top
// =============================================================================

bind lsh_top lsh_toprbev u_toprbev (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .m_axis_rcmd_tid           (m_axis_rcmd_tid),
    .m_axis_rcmd_tvalid        (m_axis_rcmd_tvalid),
    .m_axis_rcmd_tready        (m_axis_rcmd_tready),
    .m_axi_awaddr              (m_axi_awaddr),
    .m_axi_awlen               (m_axi_awlen),
    .m_axi_awvalid             (m_axi_awvalid),
    .m_axi_awready             (m_axi_awready),
    .m_axi_wdata               (m_axi_wdata),
    .m_axi_wvalid              (m_axi_wvalid),
    .m_axi_wready              (m_axi_wready),
    .output_retry_verdict_valid(output_retry_verdict_valid),
    .output_retry_verdict      (output_retry_verdict)
);
