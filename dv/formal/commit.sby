[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -I include ldb_regs_commit.v ldb_round_sat.v commit_formal.sv --top commit_formal
prep -top commit_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include
rtl/ldb_regs_commit.v
rtl/ldb_round_sat.v
formal/commit_formal.sv
