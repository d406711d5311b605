[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I include ldb_seq.v ldb_regs_ctrl.v seq_formal.sv --top seq_formal
prep -top seq_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include
rtl/ldb_seq.v
rtl/ldb_regs_ctrl.v
formal/seq_formal.sv
