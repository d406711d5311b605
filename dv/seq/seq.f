+incdir+rtl/include
rtl/ldb_seq.v
dv/checkers/ldb_seq_chk.sv
dv/seq/tb_seq.sv
