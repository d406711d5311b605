bind ldb_top tb_auto_pmon #(
    .LANES(LANES)
) u_auto_pmon (
    .clk(clk)
);
