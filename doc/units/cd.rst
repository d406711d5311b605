Bulk CD compensator
===================

The bulk CD compensator (``ldb_cd_bulk``) filters both polarizations with
one dispersion response by overlap-save. Each block has N = 4·LANES points,
of which 2·LANES are new, so a block takes two clocks per polarization and
the unit accepts LANES samples per polarization in each clock without a
stall. The forward FFT (``ldb_fft``) and inverse FFT (``ldb_ifft``) are
specified on the FFT page. Between them the bank multiply scales each bin
by a coefficient that is read from one of two banks of flops. The
coefficient generator (``ldb_cd_coef``) fills the bank that is not in use
from the programmed dispersion.

Symbols used on this page:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
   * - L
     - LANES
   * - N
     - 4·L, the FFT size
   * - G
     - Generator accumulators, 4 for L up to 64, L/16 above (16 at L = 256)
   * - M
     - Generator steps, 2·L/G + 1
   * - FR
     - Phase fraction bits of the generator, 24 + 2·log2(N)
   * - A_q
     - Dispersion constant, 1015068

Overlap-save framing
--------------------

Valid words are numbered from reset. Word w holds the samples w·L to
w·L + L − 1 of its polarization. Block b is formed from the words 2b − 2 to
2b + 1 (N samples), and its last 2·L points of the circular convolution are
the output words 2b and 2b + 1. An output word n therefore depends on
the input words 2·⌊n/2⌋ − 2 to 2·⌊n/2⌋ + 1. The overlap history (the words
2b − 2 and 2b − 1) advances only on valid words, so a gap in the input is
transparent and the output is identical word for word to that of the same
input without gaps.

The word index is counted from reset inside the forward FFT, and the
register block places the token on even words only.

With the coefficients below, the response seen at the output is the
dispersion response delayed by L + CD_TRIM samples. Overlap-save is exact for
a causal response of at most 2·L + 1 samples, so the delay of L centres a
symmetric response in that window. The trim moves it when a large frequency
offset shifts the response to one side. With dispersion zero, trim zero and
every bin kept, output word n equals input word n − 1 apart from the
rounding of the FFT and IFFT.

Bulk range
----------

The bulk dispersion that the unit compensates is limited to ±B with
B = ⌊7,500·L/256⌋ ps/nm. The register block saturates every bulk value to
this range before it reaches ``cdc_disp``, at a host commit in either mode and
at a sequencer bank update, and sets IRQ_STATUS.BULK_SAT when it does
(sequencer page, Scan estimate and bulk dispersion). The generator itself
takes any 16-bit value.

.. list-table::
   :header-rows: 1

   * - L
     - B (ps/nm)
   * - 16
     - 468
   * - 32
     - 937
   * - 64
     - 1,875
   * - 128
     - 3,750
   * - 256
     - 7,500

Bank multiply
-------------

Bins are indexed by k from −2·L to 2·L − 1 (bin N + k for negative k). The
forward FFT delivers them in its own order, 2·L bins per clock: in clock c of
the block, lane l of bin word j carries bin 4·l + 2·j + c (FFT page, Block
and bin order). The same coefficient multiplies bin k of X and of Y, and the
multiply keeps the order, so the inverse FFT receives the bins where the
forward FFT put them.

The coefficient of bin k is built in three steps.

1. The bank value B(\|k\|) is read from the bank in use. A bank holds the
   2·L + 1 values for \|k\| = 0 to 2·L, because the quadratic phase is even
   in k.
2. The trim factor E(k) has the phase index
   e(k) = (−CD_TRIM · k · 1024/N) mod 1024, and its value is taken from the
   sine and cosine table below. The product B·E is formed as
   ``re = Br·Er − Bi·Ei`` and ``im = Br·Ei + Bi·Er`` from exact 24-bit
   products, then rounded to 12 bits after a shift of 10. With CD_TRIM zero,
   E is 1024 and the product equals B.
3. A bin with \|k\| > CD_EDGE gets the coefficient zero. The result C(k) is
   12 bits signed per component with 1024 = 1.0.

The delay of N/4 samples multiplies by (−j)^k, which depends on k mod 4: 0
keeps (re, im), 1 gives (im, −re), 2 gives (−re, −im), and 3 gives
(−im, re). It is applied to the bin X(k) before the product, which gives the
same result as applying it to C(k), because it only swaps and negates. The bin product is ``Yr = Xr·Cr − Xi·Ci`` and
``Yi = Xr·Ci + Xi·Cr``, formed exactly from the 16-bit bins and rounded to 16
bits after a shift of 10.

Until a bank has been brought into use after reset, the unit uses B = 1024
for all bins and ignores CD_TRIM and CD_EDGE (the all-pass response of the
interface specification). The factor (−j)^k is always applied.

Banks and commit
----------------

The two banks are flops of 2·L + 1 complex values of 12 bits each, because
the multiply reads 2·L values per clock. The bank select (STATUS.CD_BANK_SEL)
is reset to 0 and the generator always writes the other bank.

A written flag is cleared when the generator starts and set when it is done.
The unit holds an active copy of CD_TRIM and CD_EDGE. These, and the bank
select, change only at the bins of the block whose first word carries the
token, or at ``commit_now``:

- the select toggles if the written flag is set, the flag is cleared and the
  all-pass mode ends,
- the active trim and edge take ``sh_cd_trim`` and ``sh_cd_edge``.

A commit that wrote no bank therefore keeps the bank and its dispersion, and
only the trim and edge take their shadow values. Both output words of the
token block and all later words use the new settings, and the token leaves
the unit on output word 2b. A token that finds the generator running (which
the register block does not allow) keeps the old bank.

A sequencer bank update (sequencer page) swaps the bank with ``seq_swap``
instead of a token. In a clock with ``seq_swap`` high the select toggles if
the written flag is set, with the same flag and all-pass rules, and the
active trim and edge keep their values. The register block raises it with
the clock-0 bins of a block, so the whole block uses the new bank.

Select fan-out
~~~~~~~~~~~~~~

``ldb_cd_mult`` registers ``commit_now``, ``seq_swap``, ``sh_cd_trim``,
``sh_cd_edge`` and the valid, half and token of the bins at its ports,
before any logic. The values that the bins of one clock use (bank select,
all-pass flag, trim, edge and the clock of the block) are formed once from
these registers and registered into a fan-out tree (``ldb_fanout``) of two
stages. The root register drives one copy per group of 32 slices, and each
copy drives at most 32 slice inputs (16 copies at L = 256, one at L = 16).
The slices receive the bins three clocks late, so the choice still applies
to the bins of the clock in which the token, ``commit_now`` or ``seq_swap``
arrived. The bank select (STATUS.CD_BANK_SEL), the written flag and the
active trim and edge are registers ahead of the tree and change at the edge
that ends the clock after the swap or load.

``ldb_cd_bulk`` also registers ``commit_now`` for the forward FFTs and
``cdc_start`` for the generator and the banks, and ``cdc_busy`` leaves a
register one clock after the generator state. The generator therefore
starts in the clock after ``cdc_start``. ``commit_now`` comes only after an
input stall longer than the latency of the chain, so the unit holds no word
when it acts one clock later.

Every generator write lands in its bank two clocks after the generator
gives it, in the bank that was not in use at that time. The slices read the
bank three clocks after their bins arrived, when the port register has
held their selects for two clocks, and a swap in the clock after
``cdc_done`` uses the complete bank.

Coefficient generator
---------------------

The generator computes the compensating phase of bin k in turns,

    φ(k) = A · D · (k/N)²,  A = λ²·fs²/(2·c) per ps/nm,

with λ = 1550 nm, fs = 122.88 GS/s and D the value of ``cdc_disp`` in
ps/nm, which is the accumulated dispersion of the link (CD_DISP in manual
mode). Under the DFT convention X(k) = Σ x(n)·exp(−j2πkn/N), a link of
dispersion D multiplies bin k by exp(−j2π·A·D·(k/N)²), so a positive D
gives a positive phase here. A_q is round(A·2^24) with A = 0.0605027.

Fixed-point recurrence
~~~~~~~~~~~~~~~~~~~~~~

All phase quantities are integers modulo 2^FR, in units of 2^−FR turn.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - a
     - D·A_q mod 2^FR, formed from D (sign-extended to 17 bits) as
       D·991·2^10 + D·284
   * - R
     - 2^(FR − 11), the rounding offset of the table index
   * - Φ_g(0)
     - a·g² + R, for g = 0 to G − 1
   * - Δ_g(0)
     - a·(2·g·G + G²)
   * - Φ_g(m + 1)
     - Φ_g(m) + Δ_g(m)
   * - Δ_g(m + 1)
     - Δ_g(m) + 2·a·G²

Accumulator g at step m holds Φ_g(m) = a·k² + R mod 2^FR for the bin
k = m·G + g, so the result equals the closed form. The table index of
bin k is the top ten bits, i(k) = ⌊Φ(k) / 2^(FR − 10)⌋, which is a·k² rounded
to 2^−10 turn. The bank value is B(k) = (cos, sin) of i(k) from the table.
Steps m = 0 to M − 1 are run, and bins above 2·L are not written.

The initial values are formed serially in G clocks by u(0) = R, v(0) = a,
u(g + 1) = u(g) + v(g), v(g + 1) = v(g) + 2a, which gives u(g) = a·g² + R,
and by w(0) = a·G², w(g + 1) = w(g) + 2·a·G, which gives w(g) = Δ_g(0).
They are shifted into the accumulators, which then add one step per clock.

Start, restart and done
~~~~~~~~~~~~~~~~~~~~~~~

``cdc_disp`` is sampled in the clock of ``cdc_start``. Counting that clock
as 0, ``cdc_busy`` is high from clock 1 and ``cdc_done`` is high for one
clock, in clock G + M + 4, in which ``cdc_busy`` is low again. The last bank
entries are written at the edge that starts that clock. A generation takes
17 clocks at L = 16 and 53 at L = 256. A ``cdc_start`` while the generator
runs restarts it from clock 0 with the new value, and no ``cdc_done`` is
given for the abandoned run. In the clock of a ``cdc_start``, ``cdc_busy``
still shows the state before the start.

The written flag is set at the edge that ends the clock of ``cdc_done``. A
token at the multiply or a ``commit_now`` in that clock therefore keeps the
old bank, and one in any later clock brings the new bank into use. A
``cdc_start`` clears the flag at the edge that ends its clock, also when
``cdc_done`` is high in the same clock.

Sine and cosine table
---------------------

The generator, the trim factor and the timing recovery use one quarter-wave
table of 257 entries, T(r) = ⌊1024·cos(2π·r/1024) + 0.5⌋ for r = 0 to 256.
It is generated into ``rtl/include/ldb_cos_table.vh`` by
``rtl/include/gen_cos_table.py``, which stores T(r) and T(256 − r) for
r = 0 to 255 as two arrays of 256 entries. A 10-bit phase index i (2^−10 turn) is
split into the quadrant q = i[9:8] and r = i[7:0], and gives:

.. list-table::
   :header-rows: 1

   * - q
     - cos
     - sin
   * - 0
     - T(r)
     - T(256 − r)
   * - 1
     - −T(256 − r)
     - T(r)
   * - 2
     - −T(r)
     - −T(256 − r)
   * - 3
     - T(256 − r)
     - −T(r)

Both values are 12 bits signed in the range −1024 to 1024.

Latency
-------

The bank multiply takes eight clocks. The effective bank select, all-pass
flag, trim, edge and the clock of the block are chosen in the clock after
the bins arrive from the port registers, as described under Banks and
commit, and reach the slices through two register stages of a fan-out tree
(below). The bins wait three clocks in each slice to match. The slice pipeline then holds five registers:
the operands (bank value, trim factor, band edge and the quarter turn of the
bins), the bank and trim products, the coefficient, the bin products and the
rounded bins. With the forward latency LF and the inverse latency LI of the
FFT page, output word 2b leaves LF + LI + 8 clocks after the clock in which
input word 2b + 1 entered, and output word 2b + 1 leaves in the next clock,
whatever the input does in between. In valid words, output words 2b and
2b + 1 leave once input word 2b + 1 has entered, so an even output word
waits for one word of look-ahead.

.. list-table::
   :header-rows: 1

   * - L
     - Latency (clocks)
   * - 16
     - 31
   * - 32
     - 37
   * - 64
     - 39
   * - 128
     - 45
   * - 256
     - 47

The budget for block forming, FFT, multiply and IFFT is 76 clocks at
L = 256.

Verification
------------

The unit tests run at L = 16. ``cd_coef`` and ``cd_coef_l64`` compare every
bank value with an independent closed-form model for dispersion zero, both
range ends, half range, one ps/nm of either sign, the 16-bit extremes and
random values, check the done timing and restart the generator in each
clock of a run. ``cd_bulk`` runs one stream through two units, one of them
with random input gaps, over thirteen settings: the all-pass response, both
range ends with and without a 2.5 GHz offset, half range of either sign with
and without the offset, a commit without a bank, a restarted generation,
dispersion zero with a trim, a bank loaded by ``commit_now``, a token on
word 2b followed by a stall that ``commit_now`` ends before word 2b + 1,
and a reset with words in flight followed by a word in the first clock
after it. In the stalled token case the shadow trim and edge change after
``commit_now``, and no token may leave the unit. The trim
and band edge of each setting are those with the smallest overlap-save
error. Both units must give the same output word for word, with the tokens
on the right words and the stated latency. The reset may drop only the words
still in flight, and the unit restarts with the all-pass response and an
empty history. The output is compared with the
linear convolution of the input with the ideal compensator and with an
overlap-save in double precision that uses the 12-bit coefficients.

.. list-table::
   :header-rows: 1

   * - Setting at L = 16
     - SNR against convolution (dB)
     - SNR against double-precision overlap-save (dB)
   * - All-pass
     - 75.5
     - 75.5
   * - ±468 ps/nm
     - 23.1 to 24.5
     - 50.2 to 50.4
   * - ±234 ps/nm
     - 34.1 to 35.0
     - 50.1 to 50.2
   * - 0 ps/nm, trim 3
     - 30.8
     - 50.2

The error against the convolution is bounded by 1.2 times the error of the
double-precision overlap-save plus twice the estimated rounding noise, and
the error against the double-precision overlap-save by the rounding noise
alone (0.41 LSB² per complex sample at L = 16). The floor at full range is a
property of overlap-save at this block size and rises with L (about 40 dB at
L = 256).

Ports
-----

``ldb_cd_bulk`` (parameter LANES) instantiates the FFT and IFFT of both
polarizations, the coefficient generator, the banks (``ldb_cd_bank``) and
the bank multiply (``ldb_cd_mult``, with one ``ldb_cd_mult_lane`` per lane
and word and ``ldb_cd_cmul`` for the bin products). ``ldb_cd_sincos`` reads
the sine and cosine table.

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
   * - ``cdb_x_in``, ``cdb_y_in``
     - in
     - 20·L
     - Ingress words, 10-bit samples.
   * - ``cdb_valid_in``, ``cdb_token_in``
     - in
     - 1
     - Valid word and commit token.
   * - ``cdb_x_out``, ``cdb_y_out``
     - out
     - 20·L
     - Output words, 10-bit samples.
   * - ``cdb_valid_out``, ``cdb_token_out``
     - out
     - 1
     - Output valid and token.
   * - ``sh_cd_trim``, ``sh_cd_edge``
     - in
     - 5, 11
     - Shadow CD_TRIM and CD_EDGE.
   * - ``commit_now``
     - in
     - 1
     - Loads the active copy and toggles a written bank at the end of the
       next clock. Also drops a token waiting in the forward FFTs.
   * - ``seq_swap``
     - in
     - 1
     - Toggles a written bank and keeps the active trim and edge.
   * - ``cdc_start``, ``cdc_disp``
     - in
     - 1, 16
     - Generator start and dispersion from the register block.
   * - ``cdc_busy``, ``cdc_done``
     - out
     - 1
     - Generator busy and done.
   * - ``st_cd_bank_sel``
     - out
     - 1
     - Bank in use.
   * - ``cdb_band_x``, ``cdb_band_y``
     - out
     - 8·L
     - Clock tone bins for the timing detector (timing page).
   * - ``cdb_bin_valid``, ``cdb_bin_half``, ``cdb_bin_token``
     - out
     - 1
     - Forward FFT bins valid, clock of the block (0 first) and token.
   * - ``cdb_bin_valid_early``, ``cdb_bin_half_early``
     - out
     - 1
     - ``cdb_bin_valid`` and ``cdb_bin_half`` two clocks ahead, for the
       bank swap of the register block.

``ldb_cd_coef`` (parameter LANES) writes G bank values per clock.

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
   * - ``cdc_start``, ``cdc_disp``
     - in
     - 1, 16
     - Start pulse and dispersion in ps/nm.
   * - ``cdc_busy``, ``cdc_done``
     - out
     - 1
     - Busy and one-clock done.
   * - ``cdc_wr_en``
     - out
     - 1
     - Bank write in this clock.
   * - ``cdc_wr_step``
     - out
     - 6
     - Step m, which writes the bins m·G to m·G + G − 1.
   * - ``cdc_wr_data``
     - out
     - 24·G
     - Value of bin m·G + g at ``[24*g +: 24]``, cos in the low 12 bits.
