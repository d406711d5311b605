rtl/ldb_fanout.v
rtl/ldb_rst_sync.v
rtl/ldb_fifo.v
dv/checkers/ldb_fifo_chk.sv
dv/regs/tb_fifo.sv
