bind ldb_llr_pack tb_flow_mon #(
    .LANES(LANES)
) u_flow_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_eff_llr_en(cfg_eff_llr_en),
    .pk_valid_in   (pk_valid_in),
    .pk_format_in  (pk_format_in),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .inc_overflow  (inc_overflow)
);
