[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . ldb_seq.v ldb_regs_ctrl.v seq_formal.sv --top seq_formal
prep -top seq_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/ldb_seq.v
rtl/ldb_regs_ctrl.v
rtl/include/ldb_params.vh
rtl/include/ldb_regmap.vh
formal/seq_formal.sv
