bind ldb_cd_bulk tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_CD),
    .MARK_SAME_CLOCK(1'b1)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(cdb_bin_valid & ~cdb_bin_half),
    .value (4'b0000),
    .mark  (seq_swap)
);

bind ldb_timing tb_auto_tr #(
    .LANES($bits(tr_band_x) / 8)
) u_auto_tr (
    .clk          (clk),
    .rst_n        (rst_n[RST_LOOP]),
    .tr_bin_valid (tr_bin_valid),
    .tr_bin_half  (tr_bin_half),
    .cfg_eff_tr_en(cfg_eff_tr_en),
    .tr_phase_wr  (tr_phase_wr),
    .st_tr_err    (st_tr_err),
    .tr_phase     (tr_phase),
    .tr_valid     (tr_valid)
);

bind ldb_mimo_eq tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_MIMO)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n[RST_UPDATE]),
    .strobe(mimo_valid_in),
    .value ({2'b00, cfg_eff_mimo_mode}),
    .mark  (mimo_init)
);

bind ldb_mimo_eq tb_auto_tap #(
    .UNIT (tb_auto_pkg::AT_ROW),
    .AFTER(1'b1)
) u_auto_row_tap (
    .clk   (clk),
    .rst_n (rst_n[RST_UPDATE]),
    .strobe(mimo_valid_out),
    .value ({2'b00, cfg_eff_mimo_mode}),
    .mark  (1'b0)
);

bind ldb_foe tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_FOE)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(foe_valid_in),
    .value ({cfg_foe_ctrl_track, 1'b0, cfg_foe_ctrl_acq, cfg_eff_foe_en}),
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
    .value ({3'b000, cfg_eff_cpr_en}),
    .mark  (1'b0)
);

bind ldb_llr_pack tb_auto_tap #(
    .UNIT(tb_auto_pkg::AT_PACK)
) u_auto_tap (
    .clk   (clk),
    .rst_n (rst_n),
    .strobe(pk_valid_in),
    .value ({3'b000, cfg_eff_llr_en}),
    .mark  (1'b0)
);

bind ldb_seq tb_auto_est u_auto_est (
    .clk         (clk),
    .rst_n       (rst_n),
    .seq_scan_est(seq_scan_est)
);

bind ldb_ingress tb_auto_clip #(
    .LANES($bits(ing_xi_in) / 8)
) u_auto_clip (
    .clk         (clk),
    .rst_n       (rst_n),
    .ing_valid_in(ing_valid_in),
    .ing_xi_in   (ing_xi_in),
    .ing_xq_in   (ing_xq_in),
    .ing_yi_in   (ing_yi_in),
    .ing_yq_in   (ing_yq_in)
);
