[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -I include ldb_regs.v ldb_regs_apb.v ldb_regs_cd.v ldb_regs_commit.v ldb_regs_counter.v ldb_regs_ctrl.v ldb_regs_events.v ldb_regs_ingress.v ldb_regs_monitor.v ldb_regs_read.v ldb_regs_recovery.v ldb_regs_sections.v ldb_round_sat.v ldb_capture_read.v ldb_fanout.v regs_formal.sv --top regs_formal
prep -top regs_formal
flatten
memory_map
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include
rtl/ldb_fanout.v
rtl/ldb_regs.v
rtl/ldb_regs_apb.v
rtl/ldb_regs_cd.v
rtl/ldb_regs_commit.v
rtl/ldb_regs_counter.v
rtl/ldb_regs_ctrl.v
rtl/ldb_regs_events.v
rtl/ldb_regs_ingress.v
rtl/ldb_regs_monitor.v
rtl/ldb_regs_read.v
rtl/ldb_regs_recovery.v
rtl/ldb_regs_sections.v
rtl/ldb_round_sat.v
rtl/ldb_capture_read.v
formal/regs_formal.sv
