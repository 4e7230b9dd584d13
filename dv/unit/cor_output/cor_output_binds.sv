// Correction output unit test binds

bind bol_cor_output bol_axis_chk #(
    .DATA_W(BOL_AXIS_W),
    .USER_W(BOL_COR_USER_W),
    .SOURCE_IS_DUT(1'b1)
) u_cor_axis_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tdata(m_axis_cor_tdata),
    .tlast(m_axis_cor_tlast),
    .tuser(m_axis_cor_tuser),
    .tvalid(m_axis_cor_tvalid),
    .tready(m_axis_cor_tready)
);
