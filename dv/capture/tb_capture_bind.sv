bind ldb_capture ldb_capture_chk #(
    .WORDS(64)
) u_capture_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cap_start        (cap_start),
    .st_cap_busy      (st_cap_busy),
    .st_cap_done      (st_cap_done),
    .st_cap_ready     (st_cap_ready),
    .st_cap_data      (st_cap_data),
    .ev_cap_done      (ev_cap_done),
    .ram_write        (take),
    .ram_row          (count),
    .cfg_cap_ctrl_tap (cfg_cap_ctrl_tap),
    .cfg_cap_ctrl_pol (cfg_cap_ctrl_pol),
    .cfg_cap_ctrl_trig(cfg_cap_ctrl_trig),
    .fire             (fire),
    .fired_events     (event_seen & trig)
);
