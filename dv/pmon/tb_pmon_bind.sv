bind ldb_pmon ldb_pmon_chk #(
    .LANES(LANES)
) u_pmon_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid_in   (valid_port),
    .first_in   (first_s0),
    .last_in    (last_s0),
    .log2_in    (log2_s0),
    .format_in  (format_s0),
    .window_done(window_done),
    .sums_loaded(sums_loaded),
    .compare    (compare_s2),
    .sig_x      (st_pmon_sig_x),
    .err_x      (st_pmon_err_x),
    .sig_y      (st_pmon_sig_y),
    .err_y      (st_pmon_err_y),
    .snr_low    (pmon_snr_low)
);
