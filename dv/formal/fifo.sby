[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include ldb_fifo.v fifo_formal.sv --top fifo_formal
prep -top fifo_formal

[files]
rtl/include
rtl/ldb_fifo.v
formal/fifo_formal.sv
