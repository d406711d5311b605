+incdir+rtl/include
rtl/ldb_round_sat.v
rtl/ldb_fft_bfly.v
rtl/ldb_fft_twiddle.v
rtl/ldb_fft_engine.v
rtl/ldb_fft.v
rtl/ldb_ifft_engine.v
rtl/ldb_ifft.v
dv/model/ldbm_common.c
dv/model/ldbm_fft.c
dv/model/ldbm_cd.c
dv/model/ldbm_dbp.c
dv/model/ldbm_ingress.c
dv/model/ldbm_mimo.c
dv/model/ldbm_foe.c
dv/model/ldbm_cpr.c
dv/model/ldbm_output.c
dv/model/ldbm_chain.c
dv/model/ldbm_scan.c
dv/model/ldbm_seq.c
dv/model/ldbm_timing.c
dv/model/ldbm_dpi.c
dv/fft/tb_fft.sv
