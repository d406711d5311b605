[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include ldb_fifo.v ldb_fanout.v ldb_llr_pack.v pack_formal.sv --top pack_formal
prep -top pack_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include
rtl/ldb_fifo.v
rtl/ldb_fanout.v
rtl/ldb_llr_pack.v
formal/pack_formal.sv
