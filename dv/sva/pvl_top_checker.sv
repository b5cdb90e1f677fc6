// Output stream checkers of the top
`include "pvl_defs.vh"

bind pvl_top pvl_axis_checker #(
    .DATA_W(64),
    .KEEP_W(8),
    .USER_W(`PVL_LLR_TUSER_W)
) u_llr_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_llr_tvalid),
    .tready(m_llr_tready),
    .tdata (m_llr_tdata),
    .tkeep (m_llr_tkeep),
    .tuser (m_llr_tuser),
    .tlast (m_llr_tlast)
);

bind pvl_top pvl_axis_checker #(
    .DATA_W(64),
    .KEEP_W(1),
    .USER_W(`PVL_RPT_TUSER_W)
) u_rpt_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_rpt_tvalid),
    .tready(m_rpt_tready),
    .tdata (m_rpt_tdata),
    .tkeep (1'b1),
    .tuser (m_rpt_tuser),
    .tlast (m_rpt_tlast)
);
