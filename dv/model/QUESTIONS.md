# Questions on the unit pages

Each question gives the reading that the model and its testbenches take until the page answers it.

## Ingress DC readback after a gap

`st_ing_dc` is "taken from the state of the previous clock", and an update waits in a queue until its word arrives. After a long input gap, does the readback hold the updates from every word received, or only those from words up to the last word minus `D_DC`? `tb_ingm` accepts any of the states after the last 14 words and should be tightened once the page says which.

## Bulk CD written flag and the done clock

Is a commit (token at the multiply or `commit_now`) in the clock of `cdc_done` meant to see the new bank? The register block only acts in the clock after done, so `tb_cdm` never issues either one earlier.

## Bulk CD busy at a restart

In the clock of a `cdc_start` that restarts a running generation, is `cdc_busy` high (the old run) or low (clock 0 of the new run)? `tb_cdm` does not compare busy in that clock.

## Timing correction after a settings change

The timing unit computes c(δ) "continuously" from `cdc_disp`, `sh_sec_disp` and `sh_sec_ctrl_bypass`. A `commit_now` in the clock after these inputs change loads corrections of the old values. How many clocks must pass between a change of these inputs and a token block or `commit_now`? `tb_trm` waits 20 clocks.

## FFT accuracy at LANES = 16 and 32

The accuracy table of the FFT page has no figures for L = 16 or 32. At those sizes `fft_numpy.py` compares the model with NumPy only against the worst-case rounding bound.

## MIMO INIT served at input word 0

The MIMO page discards the updates from the output word whose window is formed in the clock where INIT is served, and from earlier ones. When INIT is served at input word 0, no window is formed in that clock, because word 0 only fills the look-ahead. The design then keeps the update from output word 0, and the model discards it. Which one does the page mean? `top_qpsk` starts from the reset spike without INIT, and `top_qpsk_init` writes INIT before the first word.

## FFT round-trip error at the first sample of each output word

With a full-scale tone on a bin (amplitude 510, L = 256), the arithmetic of the FFT page returns output sample 2·L of the block 12 to 13 LSB off and sample 3·L up to 5 LSB off, while every other sample stays within about 2 LSB (round-trip SNR 57 dB). Gaussian input at σ = 180 stays within 2.2 LSB everywhere. The error follows the half-up rounding of every forward butterfly, whose bias adds up at time zero of the inverse, so it repeats once per block as a spur at the block rate. Is this accepted, or should the butterflies round without bias? The RTL gives the same values, since `tb_fft` compares bit for bit.
