bind ldb_cd_scan tb_scan_mon #(
    .LANES($bits(scan_band_x) / 8)
) u_scan_mon (
    .clk                      (clk),
    .rst_n                    (rst_n[RST_CONTROL]),
    .scan_band_x              (scan_band_x),
    .scan_band_y              (scan_band_y),
    .scan_bin_valid           (scan_bin_valid),
    .scan_bin_half            (scan_bin_half),
    .scan_start               (scan_start),
    .scan_abort               (scan_abort),
    .cfg_scan_ctrl_log2_blocks(cfg_scan_ctrl_log2_blocks),
    .cfg_scan_step_coarse     (cfg_scan_step_coarse),
    .cfg_scan_step_fine       (cfg_scan_step_fine),
    .scan_busy                (scan_busy),
    .scan_done                (scan_done),
    .scan_est                 (scan_est),
    .st_scan_cost             (st_scan_cost)
);
