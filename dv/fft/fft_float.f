+incdir+rtl/include
rtl/ldb_round_sat.v
rtl/ldb_fft_bfly.v
rtl/ldb_fft_twiddle.v
rtl/ldb_fft_engine.v
rtl/ldb_fft.v
rtl/ldb_ifft_engine.v
rtl/ldb_ifft.v
dv/fft/tb_fft_float.sv
