+incdir+rtl/include
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/ldb_ram_1r1w.v
rtl/ldb_fanout.v
rtl/ldb_round_sat.v
rtl/ldb_floor_sat.v
rtl/ldb_mimo_tree.v
rtl/ldb_mimo_sym.v
rtl/ldb_mimo_filter.v
rtl/ldb_mimo_grad.v
rtl/ldb_mimo_err.v
rtl/ldb_mimo_bin.v
rtl/ldb_mimo_det.v
rtl/ldb_mimo_check.v
rtl/ldb_mimo_update.v
rtl/ldb_mimo_eq.v
dv/checkers/ldb_mimo_chk.sv
dv/mimo/tb_mimo.sv
dv/mimo/mimo_gold.c
