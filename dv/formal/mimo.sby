# stubs: ldb_mimo_err ldb_mimo_grad ldb_mimo_check

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I include ldb_mimo_update.v ram_msb.sv ldb_mimo_err.v ldb_mimo_grad.v ldb_mimo_check.v ldb_fanout.v mimo_formal.sv --top mimo_formal
prep -top mimo_formal
flatten
memory_map
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include
rtl/ldb_fanout.v
rtl/ldb_mimo_update.v
formal/ram_msb.sv
stubs/ldb_mimo_err.v
stubs/ldb_mimo_grad.v
stubs/ldb_mimo_check.v
formal/mimo_formal.sv
