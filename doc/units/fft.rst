Forward and inverse FFT
=======================

The bulk CD compensator transforms blocks of N = 4·L points with the forward
FFT (``ldb_fft``) and returns the kept half of each block with the inverse
FFT (``ldb_ifft``). One instance of each handles one polarization, and
``ldb_cd_bulk`` instantiates two of each. A block is two words, so every
block takes two clocks.

The forward FFT does its first two radix-2 decimation-in-frequency stages
across the two words of a block and then runs two fully parallel L-point
FFTs, which together take 2·L points per clock. The bins leave in a fixed
digit-reversed order, 2·L bins per clock. The bank multiply and the timing
detector work in that order, and the inverse FFT takes it as it is, so no
reorder memory exists. The inverse FFT is the mirror image of the forward
FFT and gives the last 2·L points of the block in natural order, one word per
clock. Both use radix-2² stage pairs, so only every second stage has a
general twiddle multiplier.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
   * - L
     - LANES
   * - N
     - 4·L, the FFT size
   * - S
     - log2(N), the number of radix-2 stages
   * - E
     - Latency of one L-point engine in clocks (see `Latency`_)

Block and bin order
-------------------

Valid words are numbered from reset at the ``ldb_fft`` input, and the first
valid word after reset is word 0. Block b is the sequence x[n], n = 0 to
N − 1, where x[n] is lane n mod L of word 2b − 2 + ⌊n/L⌋. The words 2b − 2
and 2b − 1 are the overlap and are held inside ``ldb_fft``. They advance on
valid words only. Before two valid words have passed after reset, the history
reads as zero, so block 0 is formed with words −2 and −1 equal to zero.

The forward FFT gives X̂[k], k = 0 to N − 1, close to (32/N)·X[k], where
X[k] = Σ x[n]·exp(−j2πnk/N). Bin k is sent in clock c of its block, on bin
word j, lane l, where

    k = 4·l + 2·j + c,  l = 0 to L − 1,  j = 0 or 1,  c = 0 or 1.

Clock 0 therefore carries the bins k ≡ 0 (word 0) and k ≡ 2 (word 1) modulo
4, and clock 1 the bins k ≡ 1 and k ≡ 3. The pair k and k + N/2 is on the
same clock and word, in lanes l and l + L/2. Bins with k ≥ N/2 are the
negative frequencies k − N.

The inverse FFT takes bins in exactly this order and returns the samples
y[n] for n = 2·L to 4·L − 1. The first output word holds n = 2·L to 3·L − 1
and the second n = 3·L to 4·L − 1, lane n mod L. When the inverse FFT is fed
the unchanged bins of the forward FFT, its output words are the input words
2b and 2b + 1 apart from rounding.

Numbers
-------

Samples and bins are complex with signed two's complement parts. The
internal values and the bins are 16 bits per part (FFT_W = 16). Twiddles are
16 bits per part with 14 fraction bits. SAT and R14 follow the project rule
(add half an LSB, shift right arithmetically, saturate symmetrically to
±(2^(W−1) − 1)). RE1 and RE5 round to the nearest integer with ties to the
even integer and then saturate the same way. In bits, REk(z) =
(z + 2^(k−1) − 1 + z_k) >> k with an arithmetic shift, where z_k is bit k
of z.

.. list-table::
   :header-rows: 1

   * - Operator
     - Meaning
   * - RE1(z)
     - z/2 rounded, ties to even, saturated to 16 bits
   * - SAT(z)
     - z saturated to 16 bits
   * - RE5(z)
     - z/32 rounded, ties to even, saturated to 10 bits
   * - R14(z)
     - ⌊(z + 8192)/16384⌋, saturated to 16 bits
   * - T(v, w)
     - (R14(vr·wr − vi·wi), R14(vr·wi + vi·wr)), products exact
   * - −j·v, +j·v
     - (vi, −vr) and (−vi, vr), exact

RE1, SAT, RE5 and R14 act on each part separately, after the exact complex
sum, difference or product. RE1 and RE5 are odd functions, so −RE1(z) =
RE1(−z) and a factor −j may be taken before or after the rounding. R14 is
not, and the twiddle products are rounded exactly as written.

Ties go to the even integer in the butterflies because half-up rounding
adds a bias of a quarter LSB in every forward stage. The bias gathers at
the first kept sample of each block, a spur at the block rate. With
half-up rounding a full-scale tone at L = 256 came back 13.4 LSB off at
that sample (the tone test of `Accuracy`_, run on the half-up design).

Twiddle table
~~~~~~~~~~~~~

The table holds 1024 entries for the largest N (L = 256):

    wr(m) = ⌊16384·cos(2πm/1024) + 0.5⌋,  wi(m) = ⌊−16384·sin(2πm/1024) + 0.5⌋

for m = 0 to 1023. No product 16384·cos or 16384·sin lies within 3·10^−4 of
a rounding boundary, so any double-precision evaluation gives the same
integers. The factor W_M^p, exp(−j2πp/M) for M a power of two up to 1024, is
entry (p·1024/M) mod 1024. Entry 0 is (16384, 0) and entry 256 is
(0, −16384), so T with these entries is exact and the hardware has no
multiplier for them. The table is generated into
``rtl/include/ldb_twiddle.vh`` by ``rtl/include/gen_twiddle.py``.

Forward transform
-----------------

The forward FFT works on an array v[m], m = 0 to N − 1, of 16-bit values.

1. v[m] = 32·x[m].
2. For every stage t = 0 to S − 1, with span h = N/2^(t+1), form for every m
   with (m mod 2h) < h, from a = v[m] and b = v[m + h],

       v[m] = RE1(a + b),  v[m + h] = RE1(a − b).

   Then apply the factor of the stage to every v[m]:

   - t even and t < S − 1 (first stage of a pair): v[m] = −j·v[m] where
     (m mod 2h) ≥ 3h/2, otherwise unchanged.
   - t odd (second stage of a pair): with G = 4h, r = m mod G, quarter
     q = ⌊r/h⌋ and i = r mod h, v[m] = T(v[m], W_G^(i·e_q)), where
     e_0 = 0, e_1 = 2, e_2 = 1 and e_3 = 3.
   - t = S − 1 and even (the last stage when S is odd): no factor.

3. X̂[k] = v[rev(k)], where rev reverses the S bits of k.

Each stage halves the values, so X̂ is the DFT of 32·x divided by N. Every
intermediate part stays within 723·32 = 23,136 plus a few LSBs of rounding,
because no butterfly of this form increases the largest magnitude and the
largest input magnitude is 511·√2. Saturation is therefore never reached in
the forward FFT.

The stages map onto the hardware as follows. Stage 0 pairs word 2b − 2 with
word 2b and word 2b − 1 with word 2b + 1, so it runs on each word as it
arrives, with the input two valid words earlier. Its −j factor applies to the
differences of the odd word. Stage 1 pairs the two words of stage 0 results,
the sums in clock 0 and the differences in the following clock, and its
factor is W_N^(i·e_q) on lane i, with q = 2c + j for clock c and bin word
j. Stages 2 to S − 1 are the two L-point engines, one per bin word.

Inverse transform
-----------------

The inverse FFT takes 16-bit bins Ŷ[k] in the order above and runs the
forward stages backwards without scaling.

1. v[rev(k)] = Ŷ[k].
2. For every stage t = S − 1 down to 1, first apply the conjugate factor of
   the stage, then the butterfly:

   - t even and t < S − 1: v[m] = +j·v[m] where (m mod 2h) ≥ 3h/2.
   - t odd: v[m] = T(v[m], conj(W_G^(i·e_q))), with the conjugate taken as
     (wr, −wi) of the same entry and G, q, i as in the forward transform.
   - t = S − 1 and even: no factor.

   Then for every m with (m mod 2h) < h, from a = v[m] and b = v[m + h],

       v[m] = SAT(a + b),  v[m + h] = SAT(a − b).

3. Stage 0: v[m] = +j·v[m] for m = 3·L to 4·L − 1, and only the differences
   are formed,

       y[2·L + p] = RE5(v[p] − v[p + 2·L]),  p = 0 to 2·L − 1.

The unscaled inverse sum of Ŷ = X̂ is 32·x, and RE5 returns it to 10-bit
samples. The inverse FFT saturates only where the result exceeds about
1,023 in magnitude before RE5, that is, where the 10-bit output saturates
anyway.

Accuracy
~~~~~~~~

The FFT testbench compares the RTL word for word with the bit-true model and
measures the same records against NumPy in double precision. Forward bins
are measured against (32/N)·X, the inverse output against the exact inverse
sum of its own input bins divided by 32 (blocks whose bins could saturate
are left out), and the round trip against the input samples. The SNR is
taken over 124 blocks of Gaussian complex noise with σ = 64 LSB per part at
the 10-bit input, rounded and clipped to ±511.

.. list-table::
   :header-rows: 1

   * - L
     - Forward SNR (dB)
     - Round-trip SNR (dB)
     - Measured by
   * - 64
     - 48.8
     - 50.4
     - ``make test T=fft_l64``
   * - 256
     - 42.7
     - 41.2
     - ``make test T=fft_l256``

Note that rounding ties to even removes the bias of the butterflies but
doubles the variance of their rounding noise. The round-trip SNR is
therefore lower than with half-up rounding (50.4 against 53.6 dB at L = 64
and 41.2 against 43.1 dB at L = 256, the same tests on the half-up
design), while the forward SNR is higher.

The tone tests drive a full-scale tone (510.5 LSB, rounded and clipped to
±511) of bin 1 at L = 16 and 64 and of bin 3 at L = 256 through both
transforms, starting each block at a random sample so that every block
sees a new phase. The largest errors, in LSB as a complex magnitude, are
listed below.

.. list-table::
   :header-rows: 1

   * - L
     - Forward
     - Inverse
     - Round trip
     - Tone, any sample
     - Tone, mean at the first kept sample
     - Measured by
   * - 16
     - 1.87
     - 0.71
     - 1.00
     - 1.00
     - 0.02
     - ``make test T=fft_l16`` and ``T=fft_tone_l16``
   * - 64
     - 2.01
     - 0.54
     - 1.41
     - 1.00
     - 0.00
     - ``make test T=fft_l64`` and ``T=fft_tone_l64``
   * - 256
     - 2.36
     - 0.65
     - 4.00
     - 1.41
     - 0.00
     - ``make test T=fft_l256`` and ``T=fft_tone_l256``

The round-trip figure at L = 256 comes from a full-scale impulse. A test
fails where the forward error exceeds 2.5 LSB (3.0 at L = 256), the inverse
error 1.0 LSB, the round-trip error 1.5 LSB at L = 16, 2.0 at L = 64 and
4.5 at L = 256, the error of any sample of a tone block 1.5 LSB or the
mean error of the first kept sample of the tone blocks 0.25 LSB, and where
an SNR is more than 0.5 dB below the table. A run whose records hold no
tone block also fails. Other widths are held to the bounds below.

The error of a single bin or sample is bounded as follows, in LSB of the
result and as a complex magnitude. A forward butterfly adds at most 0.71.
A twiddle multiply adds at most 1.71, of which 0.71 is its rounding and 1.0
the table error at the largest value (23,136). An inverse butterfly at most
doubles the error of its inputs, and the last inverse stage divides it by 32
and adds 0.71. With P the number of multiplying engine stages, the forward
bins are within 0.71·S + 1.71·(P + 1) of (32/N)·X. The inverse output is
within 0.71 + (1.71/32)·(4 + Σ 2^(t+3)) of the exact inverse sum of its own
input bins divided by 32, where the sum runs over the engine stages t that
multiply, numbered from 0 at the engine input. The bounds are 7.68 and 1.78
at L = 16, 10.81 and 5.20 at L = 64 and 13.94 and 18.88 at L = 256.

Timing
------

Every register that holds a word across words (the two overlap words, the
stage 0 results of the even word and the token of the even word) advances on
valid words only. All other registers are pipeline registers that advance in
every clock.

The bins of block b leave ``ldb_fft`` in two consecutive clocks. Clock 0
leaves LF clocks after the clock in which word 2b + 1 was at the input, and
clock 1 in the next clock, whatever the input does meanwhile. ``fft_valid_out``
is high in both clocks and ``fft_half_out`` is c. Because the odd words of two
blocks are at least two clocks apart, blocks never overlap at the output. The
block leaves without waiting for any later input word.

``ldb_ifft`` needs the bins of a block in two consecutive clocks, clock 0
first with ``ifft_half_in`` low, as ``ldb_fft`` delivers them. Output word
2b leaves LI clocks after the clock 0 input, and word 2b + 1 in the next
clock, with ``ifft_valid_out`` high in both.

The commit token of a block is ``fft_token_in`` of word 2b or word 2b + 1
(the register block places it on even words only). It leaves ``ldb_fft`` on
clock 0 of the block, enters ``ldb_ifft`` on clock 0 and leaves on output word
2b. Neither unit has shadow settings. A token on word 2b waits in
``ldb_fft`` until word 2b + 1 arrives, which can be after an input stall, so
``commit_now`` drops it there as the commit rules require. Elsewhere in both
units a token only moves along the pipeline, which is empty by the time
``commit_now`` is issued.

Latency
~~~~~~~

Each butterfly stage is one register. A general twiddle multiply takes two
registers, one for the four products and one for the rounded sums. A stage
whose factor is only ±j or 1 adds no register. The L-point engine therefore
takes E = log2(L) + 2·P clocks, where P is the number of odd stages of the
engine with G ≥ 8. The forward FFT adds an input register, stage 0, stage 1
and its two multiply registers (LF = E + 5). The inverse FFT adds an input
register, the stage 1 multiply and butterfly, a one-clock alignment of the
clock 0 results and the stage 0 register (LI = E + 6).

.. list-table::
   :header-rows: 1

   * - L
     - E
     - LF (clocks)
     - LI (clocks)
     - LF + LI
   * - 16
     - 6
     - 11
     - 12
     - 23
   * - 32
     - 9
     - 14
     - 15
     - 29
   * - 64
     - 10
     - 15
     - 16
     - 31
   * - 128
     - 13
     - 18
     - 19
     - 37
   * - 256
     - 14
     - 19
     - 20
     - 39

Reset
~~~~~

``rst_n`` resets the word parity to even, the history fill count, the token
registers and the valid pipeline. The data registers are not reset, and no
valid output depends on them before a valid word has passed, because the
history is read as zero until it is filled.

Ports
-----

``ldb_fft`` (parameter LANES):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset.
   * - ``fft_x_in``
     - in
     - 20·L
     - Input word, 10-bit samples in the word layout.
   * - ``fft_valid_in``, ``fft_token_in``
     - in
     - 1
     - Valid word and commit token.
   * - ``commit_now``
     - in
     - 1
     - Drops the token of a waiting even word.
   * - ``fft_bins0_out``, ``fft_bins1_out``
     - out
     - 32·L
     - Bin words 0 and 1, 16-bit parts in the word layout. Lane l carries
       bin 4·l + 2·j + c.
   * - ``fft_valid_out``
     - out
     - 1
     - Bins valid.
   * - ``fft_half_out``
     - out
     - 1
     - Clock c of the block, 0 first.
   * - ``fft_token_out``
     - out
     - 1
     - Token of the block, on clock 0.
   * - ``fft_valid_early``, ``fft_half_early``
     - out
     - 1
     - ``fft_valid_out`` and ``fft_half_out`` two clocks ahead, taken from
       the output pipeline.

``ldb_ifft`` (parameter LANES):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset.
   * - ``ifft_bins0_in``, ``ifft_bins1_in``
     - in
     - 32·L
     - Bin words 0 and 1 in the forward FFT order.
   * - ``ifft_valid_in``, ``ifft_half_in``
     - in
     - 1
     - Bins valid and clock of the block.
   * - ``ifft_token_in``
     - in
     - 1
     - Token of the block, sampled on clock 0.
   * - ``ifft_y_out``
     - out
     - 20·L
     - Output word, 10-bit samples.
   * - ``ifft_valid_out``, ``ifft_token_out``
     - out
     - 1
     - Output valid and token, the token on the first word of the block.

The parts are ``ldb_fft_engine`` (one L-point engine, forward or mirrored),
``ldb_ifft_engine`` (the mirrored engine as a module of its own, which the
IFFT instantiates), ``ldb_fft_bfly`` (one butterfly register) and
``ldb_fft_twiddle`` (one constant or two-way twiddle multiply with its
bypass).
