bind ldb_seq tb_seq_mon #(
    .LANES(1 << ($bits(inc_clip_xi) - 1))
) u_seq_mon (.*);
