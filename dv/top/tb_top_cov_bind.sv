bind ldb_top tb_top_cov #(
    .SECTIONS(SECTIONS)
) u_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .pready             (pready),
    .pslverr            (pslverr),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .regs_commit_busy   (regs_commit_busy),
    .st_seq_state       (st_seq_state),
    .sh_sec_ctrl_bypass (sh_sec_ctrl_bypass),
    .sh_sec_ctrl_taylor2(sh_sec_ctrl_taylor2),
    .sh_sec_ctrl_taps   (sh_sec_ctrl_taps),
    .sh_mimo_taps       (sh_mimo_taps),
    .sh_cpr_win         (sh_cpr_win),
    .regs_format_active (regs_format_active),
    .ing_valid_out      (ing_valid_out),
    .st_cd_bank_sel     (st_cd_bank_sel),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .inc_slip_x         (inc_slip_x),
    .inc_slip_y         (inc_slip_y),
    .inc_cma_restart    (inc_cma_restart)
);
