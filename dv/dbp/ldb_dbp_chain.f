+incdir+rtl/include
rtl/ldb_fanout.v
rtl/ldb_round_sat.v
rtl/ldb_dbp_nl_lane.v
rtl/ldb_dbp_nl.v
rtl/ldb_dbp_fir_lane.v
rtl/ldb_dbp_fir.v
rtl/ldb_dbp_section.v
rtl/ldb_capture_tap.v
rtl/ldb_dbp_chain.v
dv/checkers/ldb_dbp_nl_chk.sv
dv/checkers/ldb_dbp_fir_chk.sv
dv/dbp/tb_dbp_bind.sv
dv/dbp/dbp_golden.c
dv/dbp/tb_ldb_dbp_chain.sv
