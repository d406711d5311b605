+incdir+rtl/include
rtl/ldb_seq.v
dv/seq/tb_seq.sv
