+incdir+rtl/include
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/ldb_ram_1r1w.v
rtl/ldb_fanout.v
rtl/ldb_round_sat.v
rtl/ldb_cpr_slice.v
rtl/ldb_cpr_dist.v
rtl/ldb_cpr_argmin.v
rtl/ldb_cpr_est.v
rtl/ldb_cpr_derot.v
rtl/ldb_cpr_dd.v
rtl/ldb_cpr_cordic.v
rtl/ldb_cpr_refine.v
rtl/ldb_cpr.v
dv/checkers/ldb_cpr_chk.sv
dv/cpr/tb_cpr.sv
