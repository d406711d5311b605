bind ldb_cd_scan tb_scan_mon #(
    .LANES($bits(scan_band_x) / 8)
) u_scan_mon (
    .clk                      (clk),
    .rst_n                    (rst_n),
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

bind ldb_cd_bulk tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_CD),
    .MARK_SAME_CLOCK(1'b1)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(cdb_bin_valid & ~cdb_bin_half),
    .value (2'b00),
    .mark  (seq_swap)
);

bind ldb_mimo_eq tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_MIMO)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(mimo_valid_in),
    .value (cfg_eff_mimo_mode),
    .mark  (mimo_init)
);

bind ldb_mimo_eq tb_auto_tap #(
    .UNIT (tb_auto_pkg::AT_ROW),
    .AFTER(1'b1)
) u_auto_row_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(mimo_valid_out),
    .value (cfg_eff_mimo_mode),
    .mark  (1'b0)
);

bind ldb_foe tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_FOE)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(foe_valid_in),
    .value ({cfg_foe_ctrl_acq, cfg_eff_foe_en}),
    .mark  (1'b0)
);

// CPR_EN is taken where the angles are formed, four clocks before the output word
bind ldb_cpr tb_auto_tap #(
    .UNIT (tb_auto_pkg::AT_CPR),
    .DELAY(4)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(cpr_valid_out),
    .value ({1'b0, cfg_eff_cpr_en}),
    .mark  (1'b0)
);

bind ldb_llr_pack tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_PACK)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(pk_valid_in),
    .value ({1'b0, cfg_eff_llr_en}),
    .mark  (1'b0)
);

bind ldb_seq tb_auto_est u_auto_est (
    .clk         (clk),
    .rst_n       (rst_n),
    .seq_scan_est(seq_scan_est)
);

bind ldb_seq tb_seq_mon #(
    .LANES(1 << ($bits(inc_clip_xi) - 1))
) u_seq_mon (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg_ctrl_auto           (cfg_ctrl_auto),
    .adc_valid               (adc_valid),
    .st_los                  (st_los),
    .regs_stall              (regs_stall),
    .st_ing_power            (st_ing_power),
    .cfg_ing_los_thresh      (cfg_ing_los_thresh),
    .inc_clip_xi             (inc_clip_xi),
    .inc_clip_xq             (inc_clip_xq),
    .inc_clip_yi             (inc_clip_yi),
    .inc_clip_yq             (inc_clip_yq),
    .cfg_ing_ctrl_clip_freeze(cfg_ing_ctrl_clip_freeze),
    .scan_bin_valid          (scan_bin_valid),
    .scan_bin_half           (scan_bin_half),
    .st_tr_err               (st_tr_err),
    .inc_slip_x              (inc_slip_x),
    .inc_slip_y              (inc_slip_y),
    .inc_cma_restart         (inc_cma_restart),
    .pmon_snr_low            (pmon_snr_low),
    .cfg_foe_ctrl_log2_avg   (cfg_foe_ctrl_log2_avg),
    .regs_format_active      (regs_format_active),
    .regs_format_done        (regs_format_done),
    .cfg_seq_to_signal       (cfg_seq_to_signal),
    .cfg_seq_to_scan         (cfg_seq_to_scan),
    .cfg_seq_to_timing       (cfg_seq_to_timing),
    .cfg_seq_to_cma          (cfg_seq_to_cma),
    .cfg_seq_to_freq         (cfg_seq_to_freq),
    .cfg_seq_to_radius       (cfg_seq_to_radius),
    .cfg_seq_to_dd           (cfg_seq_to_dd),
    .cfg_seq_slip_max        (cfg_seq_slip_max),
    .cfg_seq_tr_err_max      (cfg_seq_tr_err_max),
    .scan_done               (scan_done),
    .scan_est                (scan_est),
    .host_scan_start         (host_scan_start),
    .scan_start              (scan_start),
    .scan_host_done          (scan_host_done),
    .scan_abort              (scan_abort),
    .seq_bank_req            (seq_bank_req),
    .regs_bank_done          (regs_bank_done),
    .seq_llr_en              (seq_llr_en),
    .seq_tr_en               (seq_tr_en),
    .seq_foe_en              (seq_foe_en),
    .seq_cpr_en              (seq_cpr_en),
    .seq_mimo_mode           (seq_mimo_mode),
    .seq_mimo_init           (seq_mimo_init),
    .seq_scan_est            (seq_scan_est),
    .st_seq_state            (st_seq_state),
    .st_locked               (st_locked),
    .inc_reacq               (inc_reacq),
    .ev_lock_lost            (ev_lock_lost),
    .ev_locked               (ev_locked)
);
