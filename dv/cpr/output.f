+incdir+rtl/include
rtl/ldb_fifo.v
rtl/ldb_fanout.v
rtl/ldb_dmp_axis.v
rtl/ldb_demap.v
rtl/ldb_llr_pack.v
dv/checkers/ldb_axis_chk.sv
dv/checkers/ldb_fifo_chk.sv
dv/checkers/ldb_pack_chk.sv
dv/cpr/tb_output.sv
