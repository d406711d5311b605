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

bind ldb_top tb_cap_mon #(
    .LANES(LANES)
) u_cap_mon (
    .clk              (clk),
    .rst_n            (u_capture.rst_n),
    .cap_start        (cap_start),
    .cfg_cap_ctrl_tap (cfg_cap_ctrl_tap),
    .cfg_cap_ctrl_pol (cfg_cap_ctrl_pol),
    .cfg_cap_ctrl_trig(cfg_cap_ctrl_trig),
    .cfg_cap_addr_word(cfg_cap_addr_word),
    .cfg_cap_addr_lane(cfg_cap_addr_lane),
    .st_los           (st_los),
    .ev_lock_lost     (ev_lock_lost),
    .inc_cma_restart  (inc_cma_restart),
    .inc_slip_x       (inc_slip_x),
    .inc_slip_y       (inc_slip_y),
    .cap_adc_valid    (adc_valid),
    .cap_ing_valid    (ing_valid_out),
    .cap_cdb_valid    (cdb_valid_out),
    .cap_sec_valid    ({
      u_dbp_chain.dbp_valid_link[6],
      u_dbp_chain.dbp_valid_link[5],
      u_dbp_chain.dbp_valid_link[4],
      u_dbp_chain.dbp_valid_link[3],
      u_dbp_chain.dbp_valid_link[2],
      u_dbp_chain.dbp_valid_link[1]
    }),
    .cap_mimo_valid   (mimo_valid_out),
    .cap_foe_valid    (foe_valid_out),
    .cap_cpr_valid    (cpr_valid_out),
    .cap_llr_valid    (dmp_valid_out),
    .st_cap_busy      (st_cap_busy),
    .st_cap_done      (st_cap_done),
    .st_cap_data      (st_cap_data),
    .st_cap_ready     (st_cap_ready),
    .ev_cap_done      (ev_cap_done)
);
