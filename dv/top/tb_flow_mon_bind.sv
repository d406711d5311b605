// the packer works on its port registers, so the model is given them
bind ldb_llr_pack tb_flow_mon #(
    .LANES(LANES)
) u_flow_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_eff_llr_en(enable_port),
    .pk_valid_in   (valid_port),
    .pk_format_in  (format_port),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .inc_overflow  (inc_overflow)
);
