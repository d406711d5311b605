Fixed-point accuracy
====================

The statement of work asks for an effective SNR at the demapper input within
0.3 dB of a double-precision model of the same chain, for every format at
channel SNRs of 10 to 20 dB. The figure is measured on the bit-true C model
in ``dv/model``, which the top-level tests ``top_qpsk``, ``top_qpsk_l64``,
``top_qpsk_l256``, ``top_sing0``, ``top_dd16_p2g`` and ``top_dd16_m2g`` show
equal to the RTL at every unit boundary and every LLR.

The reference is the double chain of ``dv/acc/double_chain.c`` and
``dv/acc/double_chain.py``. It is written from the unit pages as its own
source and runs the same units, settings, program and word structure as the
bit-true chain, with every rounding, truncation and saturation removed and
every table replaced by the exact value. It decides the target. The
idealized receiver of ``dv/py/float_chain.py`` is given beside it for
information, because its figures mix the loss of the algorithms with that of
the fixed-point arithmetic.

The measurement is made by ``make accuracy``, which runs
``dv/acc/accuracy.py``. The script builds the model sources and
``dv/acc/acc_chain.c`` into ``build/acc/libacc.so`` and the double chain
into ``build/acc/libdouble.so`` with ``gcc -O2``, and loads both through
ctypes. The rows run in up to four processes (``--jobs``), and the table is
written to ``build/acc/accuracy.txt``. The exit status is 1 when a row
misses the target or has no figure, so ``make accuracy`` fails while any row
misses. The 27 rows took 1,002 s in two processes (``ACC_ARGS=--jobs 2``)
on a shared machine, at about 1 GB per process.

Double chain
------------

The double chain takes the same 8-bit ADC words as the bit-true chain. The
ingress, the bulk filter and the sections form the equalizer input stream in
NumPy. The equalizer, the frequency-offset unit and the phase recovery run
word by word in C, in double-precision complex arithmetic, with the update
rows, queues and delays of their pages. Every sample keeps the scale of the
bit-true chain (quarter ADC LSB before the equalizer, output LSB after it),
so registers such as MIMO_CMA_R2, the ring targets and the slicer levels
take the same values in both.

.. list-table::
   :header-rows: 1

   * - Unit
     - Kept as in the bit-true chain
     - Removed or made exact
   * - Ingress
     - DC loop with DC_SHIFT 10, D_DC = 13 and the clip freeze, skew and IQ
       correction at the reset settings (identity)
     - Rounding of the DC state, of the skew and of the 10-bit output
   * - Bulk CD
     - Overlap-save of N = 4·LANES with the framing of the CD page, the
       delay of LANES samples, CD_TRIM and CD_EDGE
     - The bank phase, trim factor and twiddles are exact, with A_q/2^24 as
       the constant. No FFT rounding
   * - Sections
     - Manakov power, first- or second-order Taylor rotation with
       SEC_GAMMA, the symmetric FIR and its tap count
     - The SEC_COEF codes are replaced by the exact LS-CO taps of each
       section. No rounding of power, phase or output, no clip of the phase
       at 4,095
   * - MIMO
     - Tap count and mask, U update symbols of every word, D_UPD = 103, the
       row and G1 stages of MIMO_MODE and MU_SHIFT, CMA, radius-directed
       and decision-directed errors, the 64QAM targets and cut, the tap
       checks and their snapshot delays
     - Taps in double precision without truncation of the accumulator. No
       rounding of the output or of the errors
   * - FOE
     - Parallel NCO, fourth-power estimate over 2^LOG2_AVG words, D = 35,
       ACQ and GAIN_SHIFT, the decision-aided loop with D_FT = 60 and its
       hold count
     - The NCO phase and the derotation are exact, the angle is taken by
       ``atan2``, and the first-order step is not rounded
   * - CPR
     - Groups of 8, 32 test phases, the window of M1+1 groups across words,
       the unwrap in steps of 1/128 turn, the slip count, the 64QAM
       refinement over the window of the first pass across words with its
       own word of look-ahead, the word increments
     - Test rotations, derotation, refinement angle and the error turned
       back to the equalizer output are exact. No saturation of the
       quantized error

The singularity and centering checks use the exact determinant and tap
energies in place of the truncated ones. The demapper is not part of either
chain, because both are measured at the CPR output.

The equalizer input word k is taken with the ADC word 2·⌊k/2⌋ + 14. The
ingress holds one word, the bulk filter releases a block when its odd word
arrives, and each of the six sections holds two words, bypassed or not. A
setting written between two ADC words therefore reaches the same equalizer
word in both chains.

Waveform
--------

Each row is a record of the linear channel of ``dv/py/channel.py``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Record
     - 524,288 symbols per polarization (16,384 words at LANES = 64)
   * - Dispersion
     - ±1,200 ps/nm (register sign), the sign given by the row
   * - LO offset and combined linewidth
     - 1 GHz and 100 kHz
   * - Jones rotation
     - Random unitary matrix
   * - Seeds
     - Symbols and noise 11 + 10·f + SNR + 1,000·r (f = 0, 1, 2 for QPSK,
       16QAM, 64QAM, r the row of the set), Jones rotation that seed plus 7
   * - ADC
     - 8 bits at 32 codes RMS per part, rounded half up and limited to −128
       and 127, sampled at the symbol-aligned phase

The timing loop is not part of the measurement, because the record is
already sampled at the right phase.

Row set
-------

For every format (QPSK, 16QAM, 64QAM) and channel SNR (10, 15 and 20 dB)
three rows are run, one for each section count. The other parameters turn
with the row r, the format f and the SNR s (each counted from 0), so that
every value of every parameter appears with every format at every SNR.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Value in row r
   * - Sections on
     - 0, 1, 6
     - 0, 1 and 6 for r = 0, 1, 2
   * - Rotation order of the sections
     - first, second
     - 1 + (r + f + s) mod 2 for r = 1 and 2
   * - MIMO_TAPS
     - 7, 15
     - 7 when r + f + s is even, else 15
   * - Phase-search window (CPR_WIN.M1)
     - 8, 32, 64 symbols (0, 3, 7)
     - 8, 32, 64 for (r + f + s) mod 3 = 0, 1, 2
   * - Dispersion sign
     - +, −
     - + when r + f is even, else −

The sections on are the first ones, each of 120 ps/nm with the sign of the
link, 25 taps and SEC_GAMMA 200, and the bulk filter takes the rest of the
link (1,200, 1,080 or 480 ps/nm in magnitude). Sections not on are
bypassed. The bit-true chain takes the SEC_COEF codes of the cascade design
of the DBP page (Coefficient design), so one section has its nearest codes
and the six sections of a row have codes of their own.
``--nearest-codes`` gives every section the nearest codes instead. ``--formats``, ``--snrs`` and ``--rows`` run part of the set.

Program
-------

Both chains are programmed alike before the first word.

.. list-table::
   :header-rows: 1

   * - Register or field
     - Value
   * - CD_DISP, CD_TRIM, CD_EDGE
     - Link dispersion less the sections, 0, 76
   * - ING_CTRL and skew filters
     - Reset values (DC removal and IQ correction at the host values on,
       IQ adaptation off, centre skew tap 1,024)
   * - MIMO_TAPS, CPR_WIN.M1
     - As in the row
   * - MIMO host image and INIT
     - The RRC matched filter of ``float_chain.matched_taps`` cut to the tap
       count, centred on tap 7 of XX and YY (sum 8,192), loaded by INIT
       with INIT_SPIKE clear. The bit-true chain takes the taps rounded
   * - MIMO_CMA_R2
     - Set for the format and SNR (below)
   * - FOE_CTRL
     - LOG2_AVG 10 (32,768 symbols per estimate), GAIN_SHIFT 2
   * - FOE_FREQ
     - 0
   * - MIMO_SING, MIMO_CENTRE, CPR_SLIP
     - Reset values (4,096, THRESH 16 with EN set, 0x1C00)

CTRL.FOE_EN, CPR_EN and LLR_EN are set from the first word. At symbol 98,304
(ADC word 3,072) the tracking step starts.

.. list-table::
   :header-rows: 1

   * - From symbol
     - CTRL.MIMO_MODE
     - MIMO_CTRL.MU_SHIFT
     - FOE_CTRL.ACQ
   * - 0
     - 1 (CMA)
     - 10
     - 1
   * - 98,304
     - 1 (CMA)
     - 12
     - 0

CMA diverged at MU_SHIFT 9 on 16QAM at 20 dB (LANES = 64, 16 update
symbols, 103 words of update delay), so 10 is used for every format.
Decision-directed tracking (``--track-mode 3``) slipped more than CMA at 10
and 15 dB in an earlier measurement against the idealized receiver, so the
tracking step keeps CMA with a four times smaller step.

The CMA radius is chosen so that the total output power (signal and noise)
settles at the nominal constellation power P = g²·E. With S = P·ρ/(1+ρ),
N = P/(1+ρ), ρ the channel SNR and κ = E|a|⁴/(E|a|²)² of the constellation,

``R2 = (κ·S² + 4·S·N + 2·N²) / P``

.. list-table::
   :header-rows: 1

   * - Format
     - P
     - κ
     - R2 at 10, 15, 20 dB
   * - QPSK
     - 524,288
     - 1
     - 615,280, 555,938, 534,619
   * - 16QAM
     - 655,360
     - 1.32
     - 942,419, 891,978, 873,856
   * - 64QAM
     - 688,128
     - 1.381
     - 1,024,203, 975,987, 958,666

The idealized receiver runs with the section plan, rotation order, MIMO tap
count and window of the row and the same bulk value, on four times the same
ADC codes. It adapts its equalizer over the measured symbols and a guard of
256 on each side in several passes with falling steps, radius-directed for
16QAM and 64QAM and then decision-directed, applies the final taps to the
whole record, takes one spectral frequency peak over the record, refines
64QAM over the full window and uses the exact LS-CO taps.

Measurement
-----------

Every chain is measured at the CPR output, in MIMO output units, by
``float_chain.measure``. Each output polarization is matched to a sent
polarization and delay by correlation, the quarter turn is resolved against
the sent symbols for every block of 64 symbols, and one complex gain is
fitted over both polarizations. The effective SNR is the ratio of the fitted
signal power to the power of the remaining error. All chains are measured on
the sent symbols 196,608 to 522,240 of each polarization (325,632 symbols).
The bit-true and double outputs are matched from 4,096 symbols before them,
because their polarization mapping may change during acquisition. A chain
whose output cannot be matched over the whole range gets no figure, and its
row fails. A row also fails as diverged when the double chain lies more
than 0.3 dB below the bit-true chain, because the reference has then lost
the signal where the bit-true chain held it, and the row decides nothing.

A stretch between slips is scored against its own quarter turn, so a slip
costs at most the errors of its block. A change of the quarter turn between
neighbouring blocks counts as a slip (the slip columns, bit-true, double and
idealized). The slips that the CPR of each chain counted itself
(CNT_SLIP_X plus CNT_SLIP_Y over the whole record) are listed as well. A
row with slips is flagged, because its figure then depends on where they
fall.

The agreement column compares the two chains symbol by symbol. It is the
power of the double output over the power of its difference to the bit-true
output in the measured range, with the quarter turn between the two
resolved per block of 64 symbols. It is about 33 dB where neither slips.

Results
-------

Measured with ``make accuracy`` at LANES = 64. The difference is the double
SNR minus the bit-true SNR, and it must lie within ±0.3 dB. No row took a
singularity restart or a centering shift in either chain.

.. csv-table::
   :header: Format, SNR (dB), Sections, Order, Taps, Window, Link (ps/nm), Bit-true (dB), Double (dB), Idealized (dB), Difference (dB), "Slips (bit-true, double, idealized)", "Counted slips (bit-true, double)", Agreement (dB), Result

   QPSK, 10, 0, , 7, 8, "+1,200", 10.04, 10.06, 10.11, 0.02, "1, 0, 0", "1,688, 1,676", 30.7, PASS (slips)
   QPSK, 10, 1, second, 15, 32, "−1,200", 9.99, 10.00, 10.02, 0.01, "0, 0, 0", "470, 472", 32.3, PASS
   QPSK, 10, 6, first, 7, 64, "+1,200", 9.78, 9.79, 9.84, 0.01, "0, 0, 0", "599, 632", 32.5, PASS
   QPSK, 15, 0, , 15, 32, "+1,200", 14.92, 14.93, 14.97, 0.01, "0, 0, 0", "456, 453", 33.3, PASS
   QPSK, 15, 1, first, 7, 64, "−1,200", 14.64, 14.65, 14.70, 0.01, "0, 0, 0", "656, 664", 33.2, PASS
   QPSK, 15, 6, second, 15, 8, "+1,200", 15.07, 15.12, 15.16, 0.04, "0, 0, 0", "1,713, 1,685", 32.1, PASS
   QPSK, 20, 0, , 7, 64, "+1,200", 19.21, 19.22, 19.30, 0.01, "0, 0, 0", "337, 312", 33.7, PASS
   QPSK, 20, 1, second, 15, 8, "−1,200", 19.89, 19.94, 20.04, 0.05, "0, 0, 0", "5,315, 3,646", 33.1, PASS
   QPSK, 20, 6, first, 7, 32, "+1,200", 19.12, 19.16, 19.22, 0.04, "0, 0, 0", "488, 472", 33.0, PASS
   16QAM, 10, 0, , 15, 32, "−1,200", 8.46, 8.57, 8.65, 0.11, "407, 367, 358", "2,637, 2,424", 19.2, PASS (slips)
   16QAM, 10, 1, first, 7, 64, "+1,200", 9.15, 9.22, 9.45, 0.08, "100, 77, 30", "1,103, 951", 22.7, PASS (slips)
   16QAM, 10, 6, second, 15, 8, "−1,200", 4.45, 4.52, 4.54, 0.07, "3,042, 2,953, 2,996", "13,499, 13,468", 11.7, PASS (slips)
   16QAM, 15, 0, , 7, 64, "−1,200", 14.61, 14.61, 14.69, 0.01, "0, 0, 0", "906, 798", 33.6, PASS
   16QAM, 15, 1, second, 15, 8, "+1,200", 13.41, 13.42, 13.46, 0.01, "177, 178, 180", "3,379, 3,389", 22.6, PASS (slips)
   16QAM, 15, 6, first, 7, 32, "−1,200", 14.58, 14.60, 14.68, 0.01, "0, 0, 0", "1,168, 1,087", 32.8, PASS
   16QAM, 20, 0, , 15, 8, "−1,200", 19.79, 19.79, 19.96, 0.00, "3, 3, 3", "1,457, 1,450", 32.5, PASS (slips)
   16QAM, 20, 1, first, 7, 32, "+1,200", 19.16, 19.18, 19.32, 0.02, "0, 0, 0", "1,462, 1,335", 33.4, PASS
   16QAM, 20, 6, second, 15, 64, "−1,200", 19.44, 19.50, 19.69, 0.06, "0, 0, 0", "848, 800", 33.1, PASS
   64QAM, 10, 0, , 7, 64, "+1,200", 5.67, 6.30, 9.10, 0.64, "3,062, 2,540, 127", "4,919, 2,761", 11.0, FAIL (slips)
   64QAM, 10, 1, second, 15, 8, "−1,200", 2.89, 3.22, 3.26, 0.33, "4,379, 4,083, 3,807", "16,826, 15,964", 8.0, FAIL (slips)
   64QAM, 10, 6, first, 7, 32, "+1,200", 6.75, 7.51, 7.90, 0.76, "1,649, 1,134, 733", "6,046, 4,164", 11.2, FAIL (slips)
   64QAM, 15, 0, , 15, 8, "+1,200", 5.83, 6.01, 5.37, 0.18, "2,883, 2,768, 2,978", "13,012, 12,674", 11.2, PASS (slips)
   64QAM, 15, 1, first, 7, 32, "−1,200", 12.46, 12.87, 12.88, 0.41, "321, 226, 193", "2,267, 1,578", 19.1, FAIL (slips)
   64QAM, 15, 6, second, 15, 64, "+1,200", 14.16, 14.35, 14.08, 0.19, "31, 7, 4", "1,002, 573", 26.8, PASS (slips)
   64QAM, 20, 0, , 7, 32, "+1,200", 19.04, 19.07, 19.25, 0.04, "3, 3, 2", "1,258, 1,031", 37.1, PASS (slips)
   64QAM, 20, 1, second, 15, 64, "−1,200", 18.97, 19.09, 19.83, 0.11, "5, 1, 0", "2,280, 1,434", 34.0, PASS (slips)
   64QAM, 20, 6, first, 7, 8, "+1,200", 10.80, 10.93, 11.08, 0.13, "908, 899, 872", "7,063, 7,051", 14.5, PASS (slips)

Rows that miss
--------------

Four rows miss, all of them 64QAM rows that slip in every chain: the three
rows at 10 dB and the row at 15 dB with 7 MIMO taps. Every QPSK and 16QAM
row lies within 0.11 dB, and within 0.06 dB where neither chain slips.

Six sections
~~~~~~~~~~~~

With the nearest codes in every section (``--nearest-codes``) the six
sections of a row carried the same SEC_COEF codes, whose errors added in
amplitude. QPSK at 20 dB then missed by 0.38 dB and 16QAM at 20 dB came to
0.28 dB where nothing slipped, and the agreement of those rows was 28 to 31
dB. With the cascade codes the six-section rows that do not slip lie within
0.06 dB, and their agreement of 32.1 to 33.1 dB is that of the rows with
fewer sections. ``--coef-codes`` runs the double chain on the codes instead
of the exact taps, which leaves only the arithmetic of the datapath between
the chains.

Phase search
~~~~~~~~~~~~

64QAM at 10 dB slips a thousand times or more in the double chain as well
(1,134 to 4,083, against 127 to 3,807 in the idealized receiver), so its
figures depend on where the slips fall. The bit-true chain slips more than
the double chain in every 64QAM row with slips but one, in which both slip
three times. The phase-search window of 8 symbols slips
in every chain for 64QAM at every SNR and for 16QAM at 10 and 15 dB, which
is a loss of the algorithm and not of the arithmetic.

``make acc-swap`` runs ``dv/acc/swap.py`` on the 64QAM rows at 10 and 15
dB. It records the equalizer input, the equalizer output and the derotator
output of both chains, and runs the units behind one boundary of either
chain on the stream of the other, rounded half up and limited to the
boundary width where it enters the bit-true chain. The bit-true units
behind each boundary first rebuild the bit-true output exactly from their
own input, which checks the capture. The table gives the SNR in dB and the
measured slips. A hybrid whose output cannot be aligned over the measured
range has no figure.

.. list-table::
   :header-rows: 1

   * - Row (SNR, sections, taps, window)
     - Bit-true
     - Double
     - Bit-true into double derotator
     - Bit-true into double phase search
     - Double into bit-true derotator
     - Double into bit-true phase search
   * - 10 dB, 0, 7, 64
     - 5.67 (3,062)
     - 6.30 (2,540)
     - 6.31 (2,538)
     - 6.35 (2,504)
     - 5.67 (3,091)
     - 5.62 (3,114)
   * - 10 dB, 1, 15, 8
     - 2.89 (4,379)
     - 3.22 (4,083)
     - 3.22 (4,102)
     - no figure
     - no figure
     - 2.82 (4,414)
   * - 10 dB, 6, 7, 32
     - 6.75 (1,649)
     - 7.51 (1,134)
     - −4.51 (4,355)
     - 7.57 (1,079)
     - 6.65 (1,727)
     - no figure
   * - 15 dB, 0, 15, 8
     - 5.83 (2,883)
     - 6.01 (2,768)
     - no figure
     - 6.02 (2,811)
     - no figure
     - 5.84 (2,856)
   * - 15 dB, 1, 7, 32
     - 12.46 (321)
     - 12.87 (226)
     - 12.92 (217)
     - 12.91 (224)
     - 12.43 (330)
     - no figure
   * - 15 dB, 6, 15, 64
     - 14.16 (31)
     - 14.35 (7)
     - 14.33 (9)
     - 14.33 (7)
     - 14.19 (27)
     - 14.19 (29)

Every hybrid with a figure takes the SNR and the slips of the chain whose
phase search it runs, within 0.10 dB, except one that loses the signal for
the whole record. The swaps at the equalizer input give the same result
within 0.11 dB, so
the front end, the equalizer and the derotator of the bit-true chain cost
nothing that the phase search notices, and the loss is in the bit-true
phase search.

``make acc-cpr`` runs ``dv/acc/cpr_variants.py``, which builds the
bit-true chain from a copy of the model with one step of the phase search
changed and measures it on the same rows. The model itself is not changed.

.. list-table::
   :header-rows: 1

   * - Row (SNR, sections, taps, window)
     - Model
     - Test rotation to 2^-14
     - Error not rounded
     - Error not saturated
     - Error saturated at 8 bits
     - 64QAM error in g/16
     - Double
   * - 10 dB, 0, 7, 64
     - 5.67
     - 5.66
     - 5.67
     - 6.31
     - 6.27
     - 6.29
     - 6.30
   * - 10 dB, 1, 15, 8
     - 2.89
     - 2.83
     - 2.89
     - 3.28
     - 3.27
     - 3.21
     - 3.22
   * - 10 dB, 6, 7, 32
     - 6.75
     - 6.73
     - 6.77
     - 7.55
     - −4.53
     - 7.54
     - 7.51
   * - 15 dB, 0, 15, 8
     - 5.83
     - 5.86
     - 5.86
     - 5.99
     - 5.99
     - −4.84
     - 6.01
   * - 15 dB, 1, 7, 32
     - 12.46
     - 12.42
     - 12.44
     - 12.92
     - 12.92
     - 12.93
     - 12.87
   * - 15 dB, 6, 15, 64
     - 14.16
     - 14.17
     - 14.18
     - 14.32
     - 14.32
     - 14.32
     - 14.35

The test rotation and the rounding of the error change nothing. The loss
comes from the saturation of the quantized error at ±63 units of g/32, which
is ±1.97 g. At 10 and 15 dB the noise often carries symbols of the outer
levels further than that from their decision, and their clipped distances
then weigh less in the cost that the search minimizes. Without the saturation the bit-true chain reaches the double
figure in all six rows, within 0.06 dB. An 8-bit error or an error in
units of g/16 for 64QAM reach it in five rows, and each loses the signal
for the whole record in one other row, as the double phase search on the
bit-true derotator output does in the six-section row at 10 dB. These rows
therefore lie where the phase search can lose the signal in either
arithmetic, and a single run decides little. The earlier run with the
link's offset in FOE_FREQ and the estimator held (``make accuracy
ACC_ARGS="--formats 64qam --snrs 10,15 --foe-known"``) lost the same
six-section row in the bit-true chain (−4.60 dB).

Agreement of the double chains
------------------------------

The double chain and the idealized receiver share the front end and the
equalizer structure, but differ in the parts below.

.. list-table::
   :header-rows: 1

   * - Part
     - Double chain
     - Idealized receiver
   * - Ingress
     - DC loop of the ingress page
     - None
   * - Equalizer
     - CMA, then CMA with a smaller step, adapting during the measurement,
       output power set by MIMO_CMA_R2
     - Several passes over the record with falling steps, radius-directed
       for 16QAM and 64QAM, then decision-directed, final taps applied to
       the whole record, output normalized to unit power
   * - Frequency
     - One estimate per 32,768 symbols, then the first-order loop
     - One spectral peak over the record
   * - Bulk CD constant
     - A_q/2^24
     - A from the wavelength and the sample rate

With the loops frozen they should agree. ``make accuracy ACC_ARGS="--snrs
20,25 --held-taps --foe-known"`` holds both equalizers at the final taps of
the idealized receiver (MIMO_MODE 0, rows with 15 taps only) and writes the
link's offset into FOE_FREQ with the estimator loop held, so that only the
phase search adapts. The bit-true chain runs the same program.

.. csv-table::
   :header: Format, SNR (dB), Sections, Order, Window, Link (ps/nm), Double (dB), Idealized (dB), Idealized less double (dB), "Slips (double, idealized)", Bit-true (dB)

   QPSK, 20, 1, second, 8, "−1,200", 20.04, 20.04, 0.01, "0, 0", 19.98
   QPSK, 25, 0, , 32, "+1,200", 24.38, 24.40, 0.02, "0, 0", 24.35
   QPSK, 25, 6, second, 8, "+1,200", 24.35, 24.37, 0.02, "0, 0", 24.17
   16QAM, 20, 0, , 8, "−1,200", 19.95, 19.96, 0.02, "4, 3", 19.93
   16QAM, 20, 6, second, 64, "−1,200", 19.68, 19.69, 0.01, "0, 0", 19.62
   16QAM, 25, 1, second, 8, "+1,200", 24.55, 24.57, 0.02, "0, 0", 24.43
   64QAM, 20, 1, second, 64, "−1,200", 19.83, 19.83, 0.00, "0, 0", 19.79
   64QAM, 25, 0, , 8, "+1,200", 24.21, 24.44, 0.23, "5, 4", 24.22
   64QAM, 25, 6, second, 64, "+1,200", 24.30, 24.32, 0.01, "0, 0", 24.14

QPSK and 16QAM agree within 0.02 dB, and 64QAM with the 64-symbol window
within 0.01 dB. With the 8-symbol window 64QAM slips in both, and the
idealized receiver lies 0.23 dB higher. The equalizer held at fixed taps
cannot absorb an error of the sections, so these rows show the codes
plainly. With the nearest codes the bit-true chain lost 1.68 dB (QPSK at 25
dB), 0.69 dB (16QAM at 20 dB) and 1.75 dB (64QAM at 25 dB) in the rows with
six sections, and with the cascade codes it loses 0.18, 0.06 and 0.16 dB.
With the loops
running, the idealized receiver lies 0.02 to 0.2 dB above the double chain
where neither slips, which is the cost of the adaptive loops of the chain
against passes over the whole record (Results).

Frequency tracking
------------------

The decision-aided frequency loop of the FOE page (Decision-aided
tracking) is part of both chains. The CPR forms the word increment of the
CPR page (Frequency increment) from its first-pass steps, with the steps
beyond CPR_SLIP left out, and the FOE adds GAIN·I_n·2^(7−log2(SYMS)) in
2^−28 turn per symbol to F with the delay D_FT = 60 and the hold count H.
The estimator update is dropped while TRACK or FREEZE is set. The double
chain adds the correction to F without the split into F and F_frac, and its
NCO uses all of F.

The program of the results table keeps TRACK clear. ``--foe-track GAIN``
sets FOE_CTRL.TRACK and FOE_TRACK.GAIN at the tracking step in both chains,
and ``--chains double`` runs the double chain alone (no verdict). With GAIN
32 (``make accuracy ACC_ARGS=--foe-track 32``, 761 s in two processes)
every QPSK row changes by at most 0.003 dB, and the rows below change by
more than 0.05 dB or lose the signal.

.. csv-table::
   :header: Format, SNR (dB), Sections, Taps, Window, "Bit-true (dB), without and with tracking", "Double (dB), without and with tracking", "Slips with tracking (bit-true, double)", Result with tracking

   16QAM, 10, 1, 7, 64, "9.15, 9.33", "9.22, 9.37", "35, 29", PASS (slips)
   16QAM, 10, 6, 15, 8, "4.45, 4.43", "4.52, 4.47", "3,068, 3,000", PASS (slips)
   64QAM, 10, 0, 7, 64, "5.67, no figure", "6.30, no figure", "lost, lost", FAIL (unaligned)
   64QAM, 10, 1, 15, 8, "2.89, 3.10", "3.22, no figure", "3,943, lost", FAIL (unaligned)
   64QAM, 10, 6, 7, 32, "6.75, 7.20", "7.51, 8.06", "1,208, 688", FAIL (slips)
   64QAM, 15, 1, 7, 32, "12.46, 12.59", "12.87, 13.06", "286, 192", FAIL (slips)
   64QAM, 15, 6, 15, 64, "14.16, 14.29", "14.35, 14.41", "15, 5", PASS (slips)
   64QAM, 20, 0, 7, 32, "19.04, 19.10", "19.07, 19.15", "3, 0", PASS (slips)
   64QAM, 20, 1, 15, 64, "18.97, 19.57", "19.09, 8.82", "0, 2,473", FAIL (diverged)
   64QAM, 20, 6, 7, 8, "10.80, 10.63", "10.93, 10.78", "956, 929", PASS (slips)

The loop lowers the slips of 16QAM at 10 dB and of most 64QAM rows, but it
holds no signal that the phase search has lost. Both chains lose the 64QAM
row at 10 dB with 7 taps, and the double chain also the row at 10 dB with
the 8-symbol window. In the 64QAM row at 20 dB with 15 taps the estimate
held at the tracking step is 340 MHz off in both chains, because the equalizer had not separated the polarizations when the
last estimate was taken. The decision-aided loop then pulls in over about
3,000 words in the bit-true chain and about 6,000 in the double chain, with
the phase search slipping meanwhile, and holds the offset within 0.4 MHz
afterwards. The bit-true chain is locked when the measured symbols start
and the double chain is not, so the row fails as diverged. The loop should
therefore start from an estimate taken on separated polarizations, as the
sequencer does from RADIUS on.

Jones rotations
---------------

``make jones`` runs ``dv/acc/jones.py``. It measures the bit-true chain with
the `Program`_ above, one section of first order, 15 MIMO taps, the 64-symbol
window and +1,200 ps/nm, at a channel SNR of 15 dB on QPSK and 16QAM, once
through the identity and once through each of ten random Jones matrices,
with the measurement above. The tracking step starts at symbol 131,072
instead of 98,304, which is the CMA dwell of 4,096 words that the sequencer
gives at LANES = 64. The matrices are Haar-random unitary matrices, so the
rotations are uniform on the Poincaré sphere, and each has a random common
phase. Every run of a format takes the same symbols and noise, so the
differences come from the chain alone. The target is that no rotation moves
the effective SNR by 0.1 dB or more from the identity, and the exit status
is 1 when one does or when a run cannot be aligned.

.. list-table::
   :header-rows: 1

   * - Format
     - SNR, identity (dB)
     - Largest change, other rotations (dB)
     - Rotations that miss
     - Result
   * - QPSK
     - 14.88
     - 0.011 (rotation 8)
     - none
     - PASS
   * - 16QAM
     - 14.84
     - 0.018 (rotation 7)
     - none
     - PASS

Rotation 8 splits the power of each input almost evenly between the outputs
(0.478 and 0.522), which is the saddle of CMA from the centre taps. CMA
separates the polarizations there only after about 2,500 words, against
about 1,000 for the other rotations. With the tracking step at symbol 98,304
the estimator's last open-loop estimate came from the mixed outputs, the
first-order loop took until about word 9,000 to correct it, and the phase
search slipped meanwhile, so rotation 8 measured 13.96 dB (0.88 dB below
the identity, ``make jones ACC_ARGS="--track-from 98304"``). Its steady
state is the same as that of the other rotations.

Jones rotations through the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ``jones_qpsk_r01`` to ``r10`` and ``jones_16qam_r01`` to ``r10``
repeat the measurement at the top level, with the RTL compared against the
model at every unit boundary, ``tr_phase`` and every LLR. Each test runs
the unrotated record of its format through the block, resets it, and runs
the record of its rotation, so both records carry the same symbols and
noise. The rotations are drawn as in ``make jones``, each from its own
seed. The test fails when the effective SNR of the design moves by 0.1 dB
or more, and ``make jones-top`` runs all twenty and prints the change of
each. The cases are written by ``dv/jones/gen_jones.py``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - LANES, record
     - 64, 6,000 words (192,000 symbols per polarization)
   * - Link
     - 15 dB, 300 ps/nm with one section of 100 ps/nm (15 taps, SEC_GAMMA
       200), 1 GHz LO offset, 100 kHz linewidth
   * - ADC
     - 32 codes RMS per part, no skew, DC or IQ imbalance, sampled by the
       timing loop
   * - Program
     - CPR_WIN 7 (64 symbols). CMA at MU_SHIFT 10 with the estimator in
       acquisition over 2^10 words (FOE_CTRL 0x1020A), then from word 3,000
       CMA at MU_SHIFT 12 with the estimator tracking at GAIN_SHIFT 2
       (0x20A)
   * - Measured
     - Words 4,468 to 5,968 of the CPR output, by the any-format analysis
       of the top-level model, which resolves the quarter turn per block of
       64 symbols

.. list-table::
   :header-rows: 1

   * - Format
     - SNR, unrotated (dB)
     - Largest change (dB)
     - Quarter turns in the measured words
     - Result
   * - QPSK
     - 14.640 to 14.645
     - 0.020 (rotations 6 and 7)
     - none in any record
     - PASS
   * - 16QAM
     - 14.560 to 14.564
     - 0.043 (rotations 2 and 10)
     - none in any record
     - PASS

The design equals the model in every test. The float chain gives 14.95 to
14.96 dB (QPSK) and 14.89 to 14.90 dB (16QAM) on the same records. The
random gaps of the input change the samples that the timing loop takes, so
the unrotated record does not give exactly the same SNR in every test.

The cases first ran at LANES = 16 with 24,000-word records, the estimator
over 2^8 words (FOE_CTRL 0x10408, GAIN_SHIFT 4) and the tracking step at
word 12,000. That stimulus does not match the block in use for two reasons.
At LANES = 16 the phase-search window is capped at 16 symbols, a quarter of
the 64 that CPR_WIN 7 gives at the product width. An average of 2^8 words
is only 2,048 symbols at that width, so the estimate held at the tracking
step was noisy, the first-order loop had not removed its error by the
measured words, and the phase search slipped on the remaining phase ramp.
Five 16QAM rotations then missed, by −0.199 dB (rotation 3), −0.201
dB (4), −0.141 dB (5), −0.154 dB (6) and −0.331 dB (7), with 4 to 8
quarter turns in the measured words against 1 to 3 unrotated. The RTL and
the model were equal in every case.

The bit-true chain separates the two causes on records of the same length
(``make jones`` with ``ACC_ARGS="--disp 300 --section-disp 100 --symbols
196608 --track-from 98304 --measure-from 143360"`` and the options below).
The 16QAM rows are:

.. list-table::
   :header-rows: 1

   * - LANES, window
     - Estimator
     - Options added
     - Quarter turns per record
     - Largest change (dB)
   * - 16, 16 symbols
     - 2^8 words, GAIN_SHIFT 4
     - ``--lanes 16 --foe-log2-avg 8 --foe-gain-shift 4``
     - 0 to 10
     - 0.442 (rotation 2)
   * - 16, 16 symbols
     - 32,768 symbols, GAIN_SHIFT 2
     - ``--lanes 16``
     - 1 to 4
     - 0.103 (rotation 4)
   * - 64, 64 symbols
     - 2^8 words, GAIN_SHIFT 4
     - ``--lanes 64 --foe-log2-avg 8 --foe-gain-shift 4``
     - 0 to 42
     - 2.811 (rotation 6)
   * - 64, 64 symbols
     - 32,768 symbols, GAIN_SHIFT 2
     - ``--lanes 64``
     - 0, and 1 for rotation 8
     - 1.006 (rotation 8), the others within 0.058

A 16-symbol window slips on 16QAM at 15 dB even with the estimator of the
bit-true measurement. A 64-symbol window loses far more than the limit when
the loop starts from an estimate over 2^8 words and has tracked at
GAIN_SHIFT 4 for only 45,056 symbols before the measured ones. Given time,
the loop settles. With estimates of 2,048 symbols (LOG2_AVG 4 at
LANES = 256) and GAIN_SHIFT 4 on the longer record of ``make jones``, every
16QAM rotation stays within 0.051 dB without a slip (``make jones
ACC_ARGS="--foe-log2-avg 6 --foe-gain-shift 4"``).

Rotation 8 of ``make jones`` is the near-even power split described above,
whose held estimate comes from mixed outputs when the tracking step is at
symbol 98,304. The top-level cases step at word 3,000 (96,000 symbols).
Their rotations closest to an even split are QPSK rotations 7 and 5 (0.441
and 0.574 of the power of each input on one output), and both pass.

Parameter range
---------------

The row set covers LANES = 64 on a linear channel of ±1,200 ps/nm with
none, one or six sections of 120 ps/nm. The cases below are not in it:
LANES = 16 and 256, sections of different dispersion and large nonlinear
phases, the smoothing filter, dispersion near the bulk range, frequency
offsets near ±2.5 GHz, split-step records, the radius-directed and
decision-directed modes (``--track-mode 3`` runs the second), and the ADC
model of the top-level testbench (skew, DC, IQ imbalance and the timing
loop). The script takes ``--lanes``, ``--disp``, ``--section-disp``,
``--section-taps``, ``--section-gamma``, ``--offset``, ``--symbols`` and the
adaptation steps, so these can be run one at a time.

At LANES = 16 the overlap of the bulk filter is 32 samples, which is shorter
than the response of 1,200 ps/nm, so every chain fails on the default link.
On a link of 300 ps/nm with a section of 100 ps/nm the bit-true chain came
within 0.15 dB of the idealized receiver for QPSK and 16QAM at 15 and 20 dB,
in a measurement made before the double chain existed.

Top-level cases
---------------

Every top-level case of ``dv/tests/cases`` prints one ``result`` line with
the effective SNR of the design at the demapper input, the SNR of the model
and the SNR of the float chain on the same record. The design and model
figures are taken by the top-level model over the last quarter of the
words but 32, or over ``measure_words`` where the case gives it, and must
be equal. QPSK cases are analysed with their LLRs and give the bit errors,
and the other formats give the symbol errors and the quarter turns of the
CPR output. The float chain runs with the section plan, MIMO taps and CPR
window of the case on the sent symbols of the same words with a guard of
256 symbols on either side. It takes the record through an ideal 8-bit ADC
at the symbol-aligned phase, so the skew, DC, IQ imbalance, clip bursts and
timing loop of the testbench ADC are not part of it. The case generator
writes the float figure into the case settings and keeps it while the
record and the float chain are unchanged. Where the float chain diverges,
as with six second-order sections near the phase limit
(``top_dbp6_taylor_l64``), the line says so. A case without a float figure
fails.

The table gives the figures of every case at LANES = 16 and 64 (``make test
T=name``). The cases at LANES = 256 print the same line but were not run
for this table. The 64QAM loop cases track with the decision-aided loop
after the decision-directed step. ``top_dd64_p2g``, ``top_dd64_m2g``,
``top_q64_walk`` and ``top_q64_jumps`` miss their symbol-error limits and
are listed known failures, and
``top_dbp6_taylor_l64`` is not expected to converge near the phase limit.
The 16QAM and 64QAM cases of the flow with bank swaps (``top_bp_16qam``,
``top_bp_64qam_sparse`` and ``top_rand2`` to ``top_rand4``) take the
settings of the loop cases of their format. 16QAM runs CMA with a radius of
873,856 at MU_SHIFT 10 and an estimate over 2^8 words, and 64QAM starts
from the matched filter with a radius of 955,597 at MU_SHIFT 10 and an
estimate over 2^10 words. On the drained chain before the first swap they
change to decision-directed updates (MU_SHIFT 11 and 12) with the
decision-aided frequency loop. The swap comes a third into the record,
which is lengthened in ``top_bp_16qam``, ``top_bp_64qam_sparse`` and
``top_rand4`` so that CMA runs as long as in the loop cases (5,000 words for
16QAM, 4,096 for 64QAM). Besides exactness they check the model's output
against the sent symbols with the limits of the loop cases of their format:
at least 18.0 dB and at most 2,000 ppm of symbol errors for 16QAM, 20.0 dB
and 2.2 % for 64QAM.

The cases ``top_ft_*`` test the decision-aided loop at LANES = 16 on 16QAM
at 20 dB with a 100 kHz linewidth. The loop tracks from the
decision-directed step at word 5,000. Over every stretch that starts 1,000
words after the step, after a frequency step, after FREEZE is cleared or
after the format returns, the NCO frequency of every FOE word must lie
within 3 MHz of the sent offset (9 MHz at the largest gain, because the
frequency noise grows with the gain). Along a ramp it is compared with the
offset less the lag of the first-order loop, r·8192/GAIN.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Largest deviation (MHz)
     - Design and model (dB)
   * - ``top_ft_step_p2g``
     - +2 GHz, step of +60 MHz at word 6,000
     - 1.65
     - 18.90
   * - ``top_ft_step_m2g``
     - −2 GHz, step of −60 MHz at word 6,000
     - 1.25
     - 18.95
   * - ``top_ft_ramp_p2g``
     - +2 GHz, ramp of +100 MHz over words 5,600 to 7,600
     - 1.68 on the ramp, 0.63 after it
     - 18.98
   * - ``top_ft_ramp_m2g``
     - −2 GHz, ramp of −100 MHz over words 5,600 to 7,600
     - 1.52 on the ramp, 0.84 after it
     - 18.85
   * - ``top_ft_slips``
     - +2 GHz, jumps of the transmitter's carrier of +60 and −60 degrees
       at words 6,000 and 7,000, single-group windows, CPR_SLIP.THRESH
       0x1000
     - 1.75
     - 18.53
   * - ``top_ft_gain96``
     - −2 GHz, gain 96, step of +60 MHz at word 6,000
     - 4.01
     - 18.92
   * - ``top_ft_gaps``
     - +2 GHz, 60 % of the clocks without a word, step of −40 MHz
     - 1.60
     - 17.62 (limit 18.0, double chain 17.46)
   * - ``top_ft_freeze``
     - −2 GHz, FREEZE over words 6,000 to 7,000, step of +20 MHz at word
       6,300
     - 1.22
     - 18.88
   * - ``top_ft_format``
     - +2 GHz, FORMAT to QPSK at word 6,000 and back at word 6,300
     - 1.50
     - 18.74

.. list-table::
   :header-rows: 1

   * - Case
     - Format
     - Design and model (dB)
     - Float chain (dB)
   * - ``top_qpsk``
     - QPSK
     - 14.15
     - 15.04
   * - ``top_qpsk_l64``
     - QPSK
     - 14.48
     - 14.95
   * - ``top_qpsk_init``
     - QPSK
     - 14.08
     - 15.01
   * - ``top_sing0``
     - QPSK
     - 12.17
     - 15.01
   * - ``top_sing1``
     - QPSK
     - 14.34
     - 15.03
   * - ``top_dd16_p2g``
     - 16QAM
     - 18.54
     - 19.91
   * - ``top_dd16_m2g``
     - 16QAM
     - 18.76
     - 19.96
   * - ``top_dd64_p2g``
     - 64QAM
     - 21.04
     - 21.77
   * - ``top_dd64_m2g``
     - 64QAM
     - 21.22
     - 21.74
   * - ``top_q64_drift45``
     - 64QAM
     - 19.27
     - 19.85
   * - ``top_q64_walk``
     - 64QAM
     - 21.06
     - 21.69
   * - ``top_q64_jumps``
     - 64QAM
     - 19.73
     - 21.57
   * - ``top_q64_clean``
     - 64QAM
     - 19.35
     - 19.84
   * - ``top_swap``
     - QPSK
     - 13.06
     - 15.02
   * - ``top_reset``
     - QPSK
     - 13.80
     - 15.00
   * - ``top_bp_16qam``
     - 16QAM
     - 19.90
     - 20.82
   * - ``top_bp_64qam_sparse``
     - 64QAM
     - 23.59
     - 26.46
   * - ``top_dbp6_taylor_l64``
     - QPSK
     - −47.27
     - diverges
   * - ``top_rand1``
     - QPSK
     - 14.17
     - 14.84
   * - ``top_rand2``
     - 16QAM
     - 18.29
     - 20.77
   * - ``top_rand3``
     - 16QAM
     - 18.65
     - 20.58
   * - ``top_rand4``
     - 64QAM
     - 24.77
     - 25.24
   * - ``top_rand5``
     - QPSK
     - 14.17
     - 14.92
   * - ``span_dbp_l64``
     - 16QAM
     - 21.80
     - 23.39

Double chain on the 64QAM loop cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make acc-top`` runs ``dv/acc/top_double.py`` on ``top_dd64_p2g``,
``top_dd64_m2g``, ``top_q64_walk`` and ``top_q64_jumps``. It writes the
record of each case with the generator of the top-level cases, takes it
through the ideal 8-bit ADC of the float figure, and runs the bit-true
chain and the double chain with the program of the case. Both start CMA
from the matched filter at the radius and MU_SHIFT of the case with the
estimator over 2^10 words, and at ``dd_at`` take the MIMO_MODE, MU_SHIFT
and FOE_CTRL of the case, with the decision-aided loop at GAIN 32. IQ
adaptation and the timing loop are off in both, because the double chain
has neither. Symbol errors are counted as in the top-level model, on the
fixed grid after the quarter turn of every block of 64 symbols, over the
measured symbols of the case. The design figures are those of ``make test
T=name`` with the testbench ADC.

.. list-table::
   :header-rows: 1

   * - Case
     - Limits
     - Design, testbench ADC
     - Bit-true, ideal ADC
     - Double, ideal ADC
   * - ``top_dd64_p2g``
     - 20.0 dB, 2.2 %
     - 21.04 dB, 2.95 %
     - 20.93 dB, 2.62 %
     - 20.95 dB, 2.57 %
   * - ``top_dd64_m2g``
     - 20.0 dB, 2.2 %
     - 21.22 dB, 2.29 %
     - 21.26 dB, 2.09 %
     - 21.28 dB, 2.04 %
   * - ``top_q64_walk``
     - 18.0 dB, 2.2 %
     - 21.06 dB, 2.79 %
     - 21.04 dB, 2.75 %
     - 21.06 dB, 2.72 %
   * - ``top_q64_jumps``
     - 15.0 dB, 2.2 %, 6 quarter turns
     - 19.73 dB, 3.18 %, 5 turns
     - 20.75 dB, 3.26 %, 4 turns
     - 20.76 dB, 3.26 %, 4 turns

On the same input the arithmetic costs at most 0.02 dB and 0.05 % of
symbol errors. The double chain misses the 2.2 % of ``top_dd64_p2g``,
``top_q64_walk`` and ``top_q64_jumps`` as well, so these misses are losses
of the algorithm at a channel SNR of 22 dB, where the chains reach about
21 dB and the limit needs about 21.3 dB. In ``top_dd64_p2g`` the two
outputs settle at 1.022 and 0.979 of the nominal scale in both chains, and
decisions at the fitted scale of each output bring the errors down to
2.21 % (bit-true) and 2.19 % (double). In the other cases the outputs lie
within 1.5 % of nominal, and the fitted scale changes the error counts by
less than 3 %. Both chains turn the output 4 times in ``top_q64_jumps``,
where the case expects 6, because a jump of 47° lies close to the 45° at
which the phase search takes the other quarter turn. ``top_dd64_m2g``
passes in both chains on the ideal ADC, so its miss in the design comes
from the testbench ADC (skew, DC, IQ imbalance and the timing loop) and
not from the arithmetic of the chain. The CPR of the bit-true chain counts
more slips than that of the double chain in every case (836 against 499 in
``top_dd64_p2g``), as in the rows of the accuracy measurement.

``acq_q64_l16`` was not run in the double chain, because the double chain
has no sequencer, dispersion scan or timing loop.

DBP gain of the bit-true chain
------------------------------

The bit-true chain must keep at least 85 % of the DBP gain of the
double-precision chain over CD-only compensation, on 16QAM over a single
span of 250 km at the launch power where the double-precision DBP peaks.
``make dbp-gain-fixed`` runs ``dv/acc/dbp_gain_fixed.py``. It takes the
peak from a sweep of the split-step span of ``dv/py/dbp_gain.py`` (12 to 20
dBm in steps of 2 dB, 8,192 symbols), then runs the bit-true chain at
LANES = 256 on 32 copies of the periodic span record at that launch, once
with the bulk filter alone at the span's dispersion and once with the six
sections of ``coefs.DbpPlan`` in second-order rotation. The last copy is
measured as in `Measurement`_. The exit status is 1 when the fraction is
below 85 % or when either bit-true figure lies more than 1 dB below its
double-precision figure, which is taken as a chain that did not settle.

The span carries no frequency offset, so FOE_FREQ is written with zero and
held (FOE_CTRL.ACQ clear, GAIN_SHIFT 15). The estimator cannot be used on
this record, because the record is periodic. Its fourth-power average then
sums the same data noise in every estimate, the estimate settles far
from zero, and the phase search slips continuously. With the estimator in acquisition (``GAIN_ARGS=--foe``) the
bit-true chain ends at −19.40 dB CD-only and −19.91 dB with DBP.

.. list-table::
   :header-rows: 1

   * - Chain, tracking step
     - CD only (dB)
     - DBP (dB)
     - Gain (dB)
     - Fraction of the double-precision gain
     - Result
   * - Double precision
     - 7.02
     - 10.68
     - 3.66
     - reference
     -
   * - Bit-true, decision-directed at MU_SHIFT 10 (no arguments)
     - 6.39
     - 10.33
     - 3.94
     - 108 %
     - PASS
   * - Bit-true, CMA at MU_SHIFT 12 (``GAIN_ARGS="--track-mode 1
       --track-shift 12"``)
     - 6.61
     - 9.79
     - 3.18
     - 87 %
     - PASS

The peak is at 16 dBm. Decision-directed tracking brings the DBP figure
within 0.35 dB of double precision, but at the CD-only SNR of 7 dB it
makes wrong decisions and slips, which lowers the CD-only figure and raises
the gain above that of double precision. CMA tracking does not depend on
decisions and gives the lower fraction, which still meets the target.

A span of 250 km does not fit the bulk filter at LANES = 16 or 64, whose
range is ±7,500·LANES/256 ps/nm and whose overlap of 2·LANES samples is
shorter than the response of 4,250 ps/nm. The top-level test
``span_dbp_l64`` therefore runs a split-step span of 80 km at the same
launch power of 16 dBm through the RTL at LANES = 64, with the bulk filter
and six sections set by ``coefs.DbpPlan`` and second-order rotation. The
record is not periodic (128,256 symbols per polarization), and FOE_FREQ is
held at zero as above. The case is written by ``dv/span/gen_span.py``. The
design and the model give 21.80 dB and the float chain 23.39 dB on the
same words (``make test T=span_dbp_l64``).
