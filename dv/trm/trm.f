+incdir+rtl/include
+incdir+dv/common
-y rtl
-y rtl/macros
+libext+.v
rtl/ldb_timing.v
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
dv/common/ldb_tb_pkg.sv
dv/trm/tb_trm.sv
