Fixed-point accuracy
====================

The statement of work asks for an effective SNR at the demapper input within
0.3 dB of a double-precision model of the same chain, for every format at
channel SNRs of 10 to 20 dB. The figure is measured on the bit-true C model
in ``dv/model``, which the top-level tests ``top_qpsk``, ``top_qpsk_l64``,
``top_qpsk_l256``, ``top_sing0``, ``top_dd16_p2g`` and ``top_dd16_m2g`` show
equal to the RTL at every unit boundary and every LLR. The reference is the double-precision chain of ``dv/py/float_chain.py``.
Both chains take the same 8-bit ADC codes, so the ADC quantization is common
to both, and the difference is that of the datapath behind the ADC and of
the adaptive loops.

The measurement is made by ``python3 dv/acc/accuracy.py``. It builds the
model sources and ``dv/acc/acc_chain.c`` (entry points for register fields,
the MIMO host image and a run over ADC words) with ``gcc -O2`` into
``build/acc/libacc.so`` and loads the library through ctypes. The rows run
in parallel, one process each (``--jobs``), and the table is written to
``build/acc/accuracy.txt``. The exit status is 1 when a row misses the
target, so ``make accuracy`` fails while any row misses.

Waveform
--------

Each row is a record of the linear channel of ``dv/py/channel.py``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Formats
     - QPSK, 16QAM, 64QAM
   * - Channel SNR (Es/N0 per polarization)
     - 10, 15 and 20 dB
   * - Record
     - 524,288 symbols per polarization (16,384 words at LANES = 64)
   * - Dispersion
     - 1,200 ps/nm (register sign)
   * - LO offset and combined linewidth
     - 1 GHz and 100 kHz
   * - Jones rotation
     - Random unitary matrix
   * - Seeds
     - Symbols and noise 11 + 10·f + SNR (f = 0, 1, 2 for QPSK, 16QAM,
       64QAM), Jones rotation that seed plus 7
   * - ADC
     - 8 bits at 32 codes RMS per part, rounded half up and limited to −128
       and 127, sampled at the symbol-aligned phase

The timing loop is not part of the measurement, because the record is
already sampled at the right phase and the loop model sits in the top-level
testbench, not in the chain model.

Bit-true chain settings
-----------------------

The settings below are loaded before the first word and made active by
``commit_now``. CTRL.FOE_EN, CPR_EN and LLR_EN are set from the first word.

.. list-table::
   :header-rows: 1

   * - Register or field
     - Value
   * - CD_DISP, CD_TRIM, CD_EDGE
     - 1,080, 0, 76
   * - Section 0
     - SEC_DISP 120 ps/nm, 25 taps from ``coefs.lsco_taps`` quantized to
       10 bits, SEC_GAMMA 200, first-order rotation, no smoothing
   * - Sections 1 to 5
     - Bypassed
   * - ING_CTRL and skew filters
     - Reset values (DC removal and IQ correction at the host values on,
       IQ adaptation off, centre skew tap 1024)
   * - MIMO_TAPS
     - 15
   * - MIMO host image and INIT
     - The RRC matched filter of ``float_chain.matched_taps`` on XX and YY
       (sum 8,192), loaded by INIT with INIT_SPIKE clear
   * - MIMO_CMA_R2
     - Set for the format and SNR (below)
   * - CPR_WIN.M1
     - 7 (window of 64 symbols)
   * - FOE_CTRL
     - LOG2_AVG 10 (32,768 symbols per estimate), GAIN_SHIFT 2
   * - FOE_FREQ
     - 0
   * - MIMO_SING, MIMO_CENTRE, CPR_SLIP
     - Reset values (4,096, THRESH 16 with EN set, 0x1C00)

The adaptation follows two steps. The tracking step starts once the
equalizer has converged and the frequency estimator has delivered its first
estimates. It keeps CMA with a four times smaller step, because
decision-directed tracking lost against it at 10 and 15 dB (see `Rows that
miss`_). ``--track-mode 3`` makes the tracking step decision-directed, and
``--track-shift`` sets its MU_SHIFT.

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

The CMA radius is chosen so that the total output power (signal and noise)
settles at the nominal constellation power P = g²·E, as the unit-power output
of the float chain does. With S = P·ρ/(1+ρ), N = P/(1+ρ), ρ the channel SNR
and κ = E|a|⁴/(E|a|²)² of the constellation,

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

Float chain settings
--------------------

The float chain runs with ``Settings(format, lanes=64, bulk_disp=1080,
plan=section 0, taylor=1, mimo_taps=15, cpr_groups=8)`` and no quantization
hook, on four times the same ADC codes (ingress units). Its section uses the
unquantized LS-CO taps and SEC_GAMMA 200. It runs on the measured symbols
plus a guard of 256 symbols on each side, because its equalizer adapts over
its whole input in several passes.

The chains still differ in the parts below, which the settings of the float
chain do not reach.

.. list-table::
   :header-rows: 1

   * - Part
     - Bit-true chain
     - Float chain
   * - Equalizer adaptation
     - CMA, then CMA with a smaller step. The taps keep adapting during the
       measurement.
     - CMA (QPSK) or radius-directed (16QAM, 64QAM) over the record with the
       step falling tenfold twice, then two decision-directed passes. The
       final taps are applied to the whole record.
   * - Radius-directed mode
     - Not used by the program
     - Used for 16QAM and 64QAM
   * - Equalizer output power
     - Set by MIMO_CMA_R2
     - Normalized to unit power
   * - Frequency estimate
     - One estimate per 32,768 symbols, then a first-order loop
     - One spectral peak over the record
   * - 64QAM phase refinement
     - As on the CPR page: window cut at the current word, angle by a
       12-step CORDIC
     - Decision-aided refinement of every group over the full window
   * - Ingress
     - DC removal and IQ correction, 10-bit output
     - Ideal

Measurement
-----------

Both chains are measured at the CPR output, in MIMO output units, by
``float_chain.measure``, in the same way. Each output polarization is
matched to a sent polarization and delay by correlation, the quarter turn is
resolved against the sent symbols for every block of 64 symbols, and one
complex gain is fitted over both polarizations. The effective SNR is the
ratio of the fitted signal power to the power of the remaining error. Both
chains are measured on the same sent symbols, 196,608 to 522,240 of each
polarization (325,632 symbols). The bit-true output is matched from 4,096
symbols before them, because its polarization mapping may change during
acquisition.

When either chain slips, every stretch between slips is therefore scored
against its own quarter turn, and a slip costs at most the errors of the
block in which it falls. A change of the quarter turn between neighbouring
blocks counts as a slip, and these slips are listed beside each SNR for both
chains. The table also gives the slips that the bit-true CPR counted itself
(CNT_SLIP_X plus CNT_SLIP_Y over the whole record, acquisition included). A
row with slips is flagged, because the figure then depends on where the
slips fall. The equalizer of the bit-true chain took no singularity restart
and no centering shift in any row.

Results
-------

Measured with ``make accuracy`` (LANES = 64, section 0 on). The difference
is the float SNR minus the bit-true SNR.

.. list-table::
   :header-rows: 1

   * - Format
     - SNR (dB)
     - Bit-true (dB)
     - Float (dB)
     - Difference (dB)
     - Slips, bit-true
     - Slips, float
     - Slips counted by the CPR
     - Result
   * - QPSK
     - 10.0
     - 9.96
     - 9.99
     - 0.03
     - 0
     - 0
     - 306
     - PASS
   * - QPSK
     - 15.0
     - 14.88
     - 14.94
     - 0.05
     - 0
     - 0
     - 382
     - PASS
   * - QPSK
     - 20.0
     - 19.64
     - 19.77
     - 0.13
     - 0
     - 0
     - 269
     - PASS
   * - 16QAM
     - 10.0
     - 9.46
     - 9.59
     - 0.14
     - 38
     - 28
     - 1029
     - PASS (slips)
   * - 16QAM
     - 15.0
     - 14.80
     - 14.91
     - 0.11
     - 0
     - 0
     - 922
     - PASS
   * - 16QAM
     - 20.0
     - 19.58
     - 19.78
     - 0.20
     - 0
     - 0
     - 438
     - PASS
   * - 64QAM
     - 10.0
     - 8.49
     - 8.99
     - 0.51
     - 448
     - 109
     - 2905
     - FAIL (slips)
   * - 64QAM
     - 15.0
     - 14.14
     - 14.24
     - 0.10
     - 22
     - 4
     - 1060
     - PASS (slips)
   * - 64QAM
     - 20.0
     - 19.48
     - 19.81
     - 0.33
     - 0
     - 0
     - 936
     - FAIL

The tracking step decides the rows at low SNR. The table below gives the
difference (and the bit-true slips) of the rows that miss in one of the
programs, measured with ``make accuracy`` and the ``ACC_ARGS`` named in the
heading. The decision-directed columns were measured before the bit-true
output was matched on the measured part only, which changes nothing where
its polarization mapping stays fixed.

.. list-table::
   :header-rows: 1

   * - Format
     - SNR (dB)
     - Decision-directed, MU_SHIFT 10 (``--track-mode 3 --track-shift 10``)
     - Decision-directed, MU_SHIFT 12 (``--track-mode 3``)
     - CMA, MU_SHIFT 12 (no arguments)
     - CMA, MU_SHIFT 12, offset known (``--foe-known``)
   * - 16QAM
     - 10.0
     - 1.39 (378)
     - 0.89 (214)
     - 0.14 (38)
     - not run
   * - 64QAM
     - 10.0
     - 2.80 (1,704)
     - 13.30 (4,100)
     - 0.51 (448)
     - 0.31 (284)
   * - 64QAM
     - 15.0
     - 1.33 (157)
     - 0.38 (32)
     - 0.10 (22)
     - 0.04 (19)
   * - 64QAM
     - 20.0
     - 0.19 (0)
     - 0.25 (0)
     - 0.33 (0)
     - not run

With ``--held-taps`` the bit-true equalizer is loaded with the final taps of
the float chain (scaled to the nominal output power) and held in MIMO_MODE
0. The rest of the program is unchanged. This separates the fixed-point
datapath (ingress, bulk CD, section, MIMO filter, FOE, CPR) from the
adaptation of the equalizer. This table and the next were measured with the
former program (decision-directed tracking at MU_SHIFT 10) and before the
64QAM refinement was added, so their 64QAM rows are out of date, and so are
the adapted rows of the next table.

.. list-table::
   :header-rows: 1

   * - Format
     - SNR (dB)
     - Bit-true (dB)
     - Float (dB)
     - Difference (dB)
     - Slips, bit-true
     - Slips, float
     - Result
   * - QPSK
     - 10.0
     - 9.98
     - 9.99
     - 0.01
     - 0
     - 0
     - PASS
   * - QPSK
     - 15.0
     - 14.92
     - 14.94
     - 0.02
     - 0
     - 0
     - PASS
   * - QPSK
     - 20.0
     - 19.72
     - 19.77
     - 0.05
     - 0
     - 0
     - PASS
   * - 16QAM
     - 10.0
     - 9.55
     - 9.59
     - 0.04
     - 28
     - 28
     - PASS (slips)
   * - 16QAM
     - 15.0
     - 14.86
     - 14.91
     - 0.05
     - 0
     - 0
     - PASS
   * - 16QAM
     - 20.0
     - 19.73
     - 19.78
     - 0.05
     - 0
     - 0
     - PASS
   * - 64QAM
     - 10.0
     - 7.58
     - 8.99
     - 1.42
     - 483
     - 109
     - FAIL (slips)
   * - 64QAM
     - 15.0
     - 13.37
     - 14.24
     - 0.87
     - 34
     - 4
     - FAIL (slips)
   * - 64QAM
     - 20.0
     - 19.48
     - 19.81
     - 0.33
     - 0
     - 0
     - FAIL

With every section bypassed (``--sections 0``, CD_DISP 1,200) the results
are nearly the same, so the section costs little.

.. list-table::
   :header-rows: 1

   * - Format
     - SNR (dB)
     - Bit-true (dB)
     - Float (dB)
     - Difference (dB)
     - Slips, bit-true
     - Slips, float
     - Result
   * - QPSK
     - 10.0
     - 9.97
     - 9.99
     - 0.02
     - 0
     - 0
     - PASS
   * - QPSK
     - 15.0
     - 14.90
     - 14.94
     - 0.04
     - 0
     - 0
     - PASS
   * - QPSK
     - 20.0
     - 19.69
     - 19.78
     - 0.08
     - 0
     - 0
     - PASS
   * - 16QAM
     - 10.0
     - 8.25
     - 9.59
     - 1.34
     - 339
     - 26
     - FAIL (slips)
   * - 16QAM
     - 15.0
     - 14.85
     - 14.91
     - 0.06
     - 0
     - 0
     - PASS
   * - 16QAM
     - 20.0
     - 19.72
     - 19.79
     - 0.07
     - 0
     - 0
     - PASS
   * - 64QAM
     - 10.0
     - 5.28
     - 8.78
     - 3.51
     - 1906
     - 125
     - FAIL (slips)
   * - 64QAM
     - 15.0
     - 10.95
     - 14.04
     - 3.09
     - 310
     - 4
     - FAIL (slips)
   * - 64QAM
     - 20.0
     - 19.49
     - 19.82
     - 0.33
     - 0
     - 0
     - FAIL

Rows that miss
--------------

QPSK and 16QAM pass at every SNR, and 64QAM passes at 15 dB. 64QAM misses
at 10 dB by 0.51 dB with 448 slips against 109 of the float chain, and at
20 dB by 0.33 dB without slips. The causes below were found by runs of the
bit-true model.

The 64QAM refinement of the CPR page is the largest single gain. Without it
64QAM missed at every SNR (0.38 dB at 20 dB and 3.28 dB at 15 dB in the
former results of this page). With it and the former decision-directed
tracking at MU_SHIFT 10, 64QAM at 20 dB passes with 0.19 dB.

Decision-directed tracking takes its error from the decisions of the CPR.
At 10 dB, and for 64QAM at 15 dB, many of those decisions are wrong, and the
taps keep adapting on those errors through the measurement, which shows as
extra slips. A smaller step helps, and CMA, whose error
does not depend on decisions, removes the miss of 16QAM at 10 dB and of
64QAM at 15 dB (table above). At MU_SHIFT 12 decision-directed tracking of
64QAM at 10 dB loses lock altogether. At 20 dB the decisions are right, and
decision-directed tracking leaves less noise on 64QAM than CMA, whose error
does not vanish on the rings of a multi-ring format. No single tracking step
passes every row. Decision-directed tracking at 20 dB and CMA below it would
pass every row except 64QAM at 10 dB, but the block has no SNR estimate to
choose between them.

64QAM at 10 dB is limited by the frequency estimate. With FOE_FREQ written
with the link's offset and held (``--foe-known``), the difference falls from
0.51 to 0.31 dB and the slips from 448 to 284. The fourth-power estimator
gives one estimate per 32,768 symbols, and its error at 10 dB on 64QAM
costs this much, while the float chain takes one spectral peak over the
whole record. The rest of the miss
comes with the slips, and the float chain itself slips 109 times in this
row, so the figure depends on where the slips fall.

The fixed-point datapath behind the equalizer is not the cause of the
misses of QPSK and 16QAM. With the taps held at the float chain's taps, they
stay within 0.06 dB (table above).

Jones rotations
---------------

``make jones`` runs ``dv/acc/jones.py``. It measures the bit-true chain of
`Bit-true chain settings`_ at a channel SNR of 15 dB on QPSK and 16QAM, once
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

The rows above cover one link (1,200 ps/nm, with section 0 on or every
section bypassed) at LANES = 64. The target also asks for the whole
parameter range, and the cases below were not run: LANES = 256, six
sections, the second-order rotation and large nonlinear phases, dispersion
near ±7,500 ps/nm, MIMO tap counts below 15, CPR windows other than 64
symbols, frequency offsets near ±2.5 GHz, and split-step records. The ADC
model of the top-level testbench (skew, DC, IQ imbalance and the timing
loop) is not used here either. The script takes ``--lanes``, ``--disp``,
``--sections``, ``--section-disp``, ``--offset``, ``--symbols`` and the
adaptation steps, so these can be run one at a time.

At LANES = 16 the overlap of the bulk filter is 32 samples, which is shorter
than the response of 1,200 ps/nm, so both chains fail on the default link
(QPSK at 15 dB gives 4.1 and 4.3 dB). The rows below were run at LANES = 16
on a link of 300 ps/nm with a section of 100 ps/nm (``--lanes 16 --disp 300
--section-disp 100``). 64QAM and 10 dB were not run there.

.. list-table::
   :header-rows: 1

   * - Format
     - SNR (dB)
     - Bit-true (dB)
     - Float (dB)
     - Difference (dB)
     - Slips, bit-true
     - Slips, float
     - Result
   * - QPSK
     - 15.0
     - 14.97
     - 15.05
     - 0.08
     - 0
     - 0
     - PASS
   * - QPSK
     - 20.0
     - 19.76
     - 19.91
     - 0.15
     - 0
     - 0
     - PASS
   * - 16QAM
     - 15.0
     - 14.76
     - 14.89
     - 0.13
     - 14
     - 7
     - PASS (slips)
   * - 16QAM
     - 20.0
     - 19.77
     - 19.91
     - 0.14
     - 0
     - 0
     - PASS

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
     - +2 GHz, carrier jumps of +50 and −50 degrees at words 6,000 and
       7,000, single-group windows
     - 1.75
     - 18.20
   * - ``top_ft_gain96``
     - −2 GHz, gain 96, step of +60 MHz at word 6,000
     - 4.01
     - 18.92
   * - ``top_ft_gaps``
     - +2 GHz, 60 % of the clocks without a word, step of −40 MHz
     - 1.54
     - 17.62 (limit 18.0)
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
