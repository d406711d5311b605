# stubs: ldb_ingress ldb_cd_bulk ldb_cd_scan ldb_timing ldb_dbp_chain ldb_mimo_eq ldb_foe ldb_cpr ldb_demap ldb_pmon ldb_capture ldb_capture_tap ldb_capture_llr

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I include ldb_top.v ldb_rst_sync.v ldb_regs.v ldb_regs_apb.v ldb_regs_cd.v ldb_regs_commit.v ldb_regs_counter.v ldb_regs_ctrl.v ldb_regs_events.v ldb_regs_ingress.v ldb_regs_monitor.v ldb_regs_read.v ldb_regs_recovery.v ldb_regs_sections.v ldb_round_sat.v ldb_seq.v ldb_llr_pack.v ldb_fifo.v ldb_ingress.v ldb_cd_bulk.v ldb_cd_scan.v ldb_timing.v ldb_dbp_chain.v ldb_mimo_eq.v ldb_foe.v ldb_cpr.v ldb_demap.v ldb_pmon.v ldb_capture.v ldb_capture_tap.v ldb_capture_llr.v ldb_fanout.v top_formal.sv --top top_formal
prep -top top_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include
rtl/ldb_fanout.v
rtl/ldb_top.v
rtl/ldb_rst_sync.v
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
rtl/ldb_seq.v
rtl/ldb_llr_pack.v
rtl/ldb_fifo.v
stubs/ldb_ingress.v
stubs/ldb_cd_bulk.v
stubs/ldb_cd_scan.v
stubs/ldb_timing.v
stubs/ldb_dbp_chain.v
stubs/ldb_mimo_eq.v
stubs/ldb_foe.v
stubs/ldb_cpr.v
stubs/ldb_demap.v
stubs/ldb_pmon.v
stubs/ldb_capture.v
stubs/ldb_capture_tap.v
stubs/ldb_capture_llr.v
formal/top_formal.sv
