bind ldb_regs tb_eff_mon u_eff_mon (
    .clk              (clk),
    .rst_n            (rst_n[RST_CTRL]),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pready           (pready),
    .pslverr          (pslverr),
    .regs_commit_busy (regs_commit_busy),
    .seq_llr_en       (seq_llr_en),
    .seq_tr_en        (seq_tr_en),
    .seq_foe_en       (seq_foe_en),
    .seq_cpr_en       (seq_cpr_en),
    .seq_mimo_mode    (seq_mimo_mode),
    .seq_foe_track    (seq_foe_track),
    .st_seq_state     (st_seq_state),
    .cfg_eff_llr_en   (cfg_eff_llr_en),
    .cfg_eff_tr_en    (cfg_eff_tr_en),
    .cfg_eff_foe_en   (cfg_eff_foe_en),
    .cfg_eff_cpr_en   (cfg_eff_cpr_en),
    .cfg_eff_mimo_mode(cfg_eff_mimo_mode),
    .cfg_foe_ctrl_acq (cfg_foe_ctrl_acq),
    .cfg_foe_ctrl_track (cfg_foe_ctrl_track),
    .cfg_foe_ctrl_freeze(cfg_foe_ctrl_freeze)
);

bind ldb_llr_pack tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_LLR)
) u_eff_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .value(cfg_eff_llr_en)
);

bind ldb_timing tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_TR)
) u_eff_tap (
    .clk  (clk),
    .rst_n(rst_n[RST_LOOP]),
    .value(cfg_eff_tr_en)
);

bind ldb_foe tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_FOE)
) u_eff_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .value(cfg_eff_foe_en)
);

bind ldb_foe tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_ACQ)
) u_eff_acq_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .value(cfg_foe_ctrl_acq)
);

bind ldb_foe tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_TRACK)
) u_eff_track_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .value(cfg_foe_ctrl_track)
);

bind ldb_foe tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_FREEZE)
) u_eff_freeze_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .value(cfg_foe_ctrl_freeze)
);

bind ldb_cpr tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_CPR)
) u_eff_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .value(cfg_eff_cpr_en)
);

bind ldb_mimo_eq tb_eff_tap #(
    .FIELD(tb_eff_pkg::EFF_MIMO),
    .WIDTH(2)
) u_eff_tap (
    .clk  (clk),
    .rst_n(rst_n[RST_UPDATE]),
    .value(cfg_eff_mimo_mode)
);
