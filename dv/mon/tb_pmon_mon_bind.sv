bind ldb_pmon tb_pmon_mon #(
    .SYMS($bits(pmon_x_in) / 24)
) u_pmon_mon (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .commit_now                (commit_now),
    .sh_format                 (sh_format),
    .cfg_pmon_ctrl_log2_symbols(cfg_pmon_ctrl_log2_symbols),
    .pmon_ctrl_wr              (pmon_ctrl_wr),
    .cfg_pmon_snr_min          (cfg_pmon_snr_min),
    .pmon_x_in                 (pmon_x_in),
    .pmon_y_in                 (pmon_y_in),
    .pmon_valid_in             (pmon_valid_in),
    .pmon_token_in             (pmon_token_in),
    .st_pmon_sig_x             (st_pmon_sig_x),
    .st_pmon_err_x             (st_pmon_err_x),
    .st_pmon_sig_y             (st_pmon_sig_y),
    .st_pmon_err_y             (st_pmon_err_y),
    .pmon_snr_low              (pmon_snr_low)
);
