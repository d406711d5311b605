// The netlist is synthesized at LANES = 16, and its unit boundaries are the ports of
// the block instances, so the monitors take the words from there.
bind ldb_top tb_top_mon #(
    .LANES(16)
) u_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_x_out     (u_ingress.ing_x_out),
    .ing_y_out     (u_ingress.ing_y_out),
    .ing_valid_out (u_ingress.ing_valid_out),
    .ing_token_out (u_ingress.ing_token_out),
    .cdb_x_out     (u_cd_bulk.cdb_x_out),
    .cdb_y_out     (u_cd_bulk.cdb_y_out),
    .cdb_valid_out (u_cd_bulk.cdb_valid_out),
    .cdb_token_out (u_cd_bulk.cdb_token_out),
    .dbp_x_out     (u_mimo.mimo_x_in),
    .dbp_y_out     (u_mimo.mimo_y_in),
    .dbp_valid_out (u_mimo.mimo_valid_in),
    .dbp_token_out (u_mimo.mimo_token_in),
    .mimo_x_out    (u_mimo.mimo_x_out),
    .mimo_y_out    (u_mimo.mimo_y_out),
    .mimo_valid_out(u_mimo.mimo_valid_out),
    .mimo_token_out(u_mimo.mimo_token_out),
    .foe_x_out     (u_foe.foe_x_out),
    .foe_y_out     (u_foe.foe_y_out),
    .foe_valid_out (u_foe.foe_valid_out),
    .foe_token_out (u_foe.foe_token_out),
    .cpr_x_out     (u_cpr.cpr_x_out),
    .cpr_y_out     (u_cpr.cpr_y_out),
    .cpr_valid_out (u_cpr.cpr_valid_out),
    .cpr_token_out (u_cpr.cpr_token_out),
    .tr_phase      (tr_phase),
    .tr_valid      (tr_valid),
    .commit_now    (u_regs.commit_now)
);

bind ldb_llr_pack tb_gl_flow_stage #(
    .LANES(16)
) u_flow_stage (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_eff_llr_en(cfg_eff_llr_en),
    .pk_valid_in   (pk_valid_in),
    .pk_format_in  (pk_format_in),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .inc_overflow  (inc_overflow)
);

bind ldb_llr_pack ldb_axis_chk #(
    .DATA_W(30 * 16),
    .USER_W(3)
) u_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tuser (m_axis_tuser)
);
