+incdir+rtl/include
rtl/ldb_round_sat.v
rtl/ldb_fanout.v
rtl/ldb_cd_sincos.v
rtl/ldb_tr_tree.v
rtl/ldb_fanout.v
rtl/ldb_cd_scan_ramp.v
rtl/ldb_cd_scan_corr.v
rtl/ldb_cd_scan.v
rtl/ldb_fft_bfly.v
rtl/ldb_fft_twiddle.v
rtl/ldb_fft_engine.v
rtl/ldb_fft.v
rtl/ldb_ifft_engine.v
rtl/ldb_ifft.v
rtl/ldb_cd_coef.v
rtl/ldb_cd_bank.v
rtl/ldb_cd_cmul.v
rtl/ldb_cd_mult_lane.v
rtl/ldb_cd_mult.v
rtl/ldb_cd_bulk.v
dv/scan/tb_cd_scan.sv
