bind ldb_dbp_nl ldb_dbp_nl_chk #(
    .LANES(LANES)
) u_nl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_s2       (nl_valid_pipe[2]),
    .history_enable (nl_history_enable),
    .settings_active(nl_settings_active),
    .settings_copy  (nl_settings_copy)
);

bind ldb_dbp_fir ldb_dbp_fir_chk #(
    .LANES(LANES)
) u_fir_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_in      (fir_valid_port),
    .history_enable(fir_history_enable),
    .coef_active   (fir_coef_active),
    .coef_copy     (fir_coef_copy)
);
