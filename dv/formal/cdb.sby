# stubs: ldb_fft_engine ldb_fft_bfly ldb_fft_twiddle ldb_ifft_engine ldb_cd_coef ldb_cd_mult_lane

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include ldb_cd_bulk.v ldb_fft.v ldb_ifft.v ldb_cd_bank.v ldb_cd_mult.v ldb_round_sat.v ldb_fft_engine.v ldb_fft_bfly.v ldb_fft_twiddle.v ldb_ifft_engine.v ldb_cd_coef.v ldb_cd_mult_lane.v ldb_fanout.v cdb_formal.sv --top cdb_formal
prep -top cdb_formal
flatten
memory_map
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include
rtl/ldb_fanout.v
rtl/ldb_cd_bulk.v
rtl/ldb_fft.v
rtl/ldb_ifft.v
rtl/ldb_cd_bank.v
rtl/ldb_cd_mult.v
rtl/ldb_fanout.v
rtl/ldb_round_sat.v
stubs/ldb_fft_engine.v
stubs/ldb_fft_bfly.v
stubs/ldb_fft_twiddle.v
stubs/ldb_ifft_engine.v
stubs/ldb_cd_coef.v
stubs/ldb_cd_mult_lane.v
formal/cdb_formal.sv
