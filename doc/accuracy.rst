Fixed-point accuracy
====================

The statement of work asks for an effective SNR at the demapper input within
0.3 dB of a double-precision model of the same chain, for every format at
channel SNRs of 10 to 20 dB. The figure is measured on the bit-true C model
in ``dv/model``, which the top-level tests ``top_qpsk``, ``top_qpsk_l64``
and ``top_qpsk_l256`` show equal to the RTL at every unit boundary and every
LLR. The reference is the double-precision chain of ``dv/py/float_chain.py``.
Both chains take the same 8-bit ADC codes, so the ADC quantization is common
to both, and the difference is that of the datapath behind the ADC and of
the adaptive loops.

The measurement is made by ``python3 dv/acc/accuracy.py``. It builds the
model sources and ``dv/acc/acc_chain.c`` (entry points for register fields,
the MIMO host image and a run over ADC words) with ``gcc -O2`` into
``build/acc/libacc.so`` and loads the library through ctypes. The nine rows
run in parallel, in about 70 s on 8 cores, and the table is written to
``build/acc/accuracy.txt``. The exit status is 1 when a row misses the
target.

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

The adaptation follows two steps. The decision-directed step starts once
the equalizer has converged and the frequency estimator has delivered its
first estimates.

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
     - 3 (decision-directed)
     - 10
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
     - CMA, then decision-directed LMS on the errors returned by the CPR.
       The taps keep adapting during the measurement.
     - CMA (QPSK) or radius-directed (16QAM, 64QAM) over the record with the
       step falling tenfold twice, then two decision-directed passes. The
       final taps are applied to the whole record.
   * - Radius-directed mode
     - Not built (MIMO_MODE 2 holds the taps)
     - Used for 16QAM and 64QAM
   * - Equalizer output power
     - Set by MIMO_CMA_R2
     - Normalized to unit power
   * - Frequency estimate
     - One estimate per 32,768 symbols, then a first-order loop
     - One spectral peak over the record
   * - 64QAM phase refinement
     - Not built
     - Decision-aided refinement of every group
   * - Ingress
     - DC removal and IQ correction, 10-bit output
     - Ideal

Measurement
-----------

Both chains are measured at the CPR output, in MIMO output units, by
``float_chain.measure``. Each output polarization is matched to a sent
polarization and delay by correlation, the quarter turn is resolved for
every block of 64 symbols, and one complex gain is fitted over both
polarizations. The effective SNR is the ratio of the fitted signal power to
the power of the remaining error. The bit-true output is aligned over the
whole record and then cut, so that both chains are measured on the same sent
symbols, 196,608 to 522,240 of each polarization (325,632 symbols).

A change of the quarter turn between neighbouring blocks counts as a slip.
A row with slips is flagged, because each slip costs up to one block of
symbol errors and the figure then depends on where the slips fall.

Results
-------

Measured with ``python3 dv/acc/accuracy.py`` (LANES = 64, section 0 on).
The difference is the float SNR minus the bit-true SNR.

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
     - 9.96
     - 9.99
     - 0.02
     - 0
     - 0
     - PASS
   * - QPSK
     - 15.0
     - 14.89
     - 14.94
     - 0.04
     - 0
     - 0
     - PASS
   * - QPSK
     - 20.0
     - 19.67
     - 19.77
     - 0.10
     - 0
     - 0
     - PASS
   * - 16QAM
     - 10.0
     - 8.24
     - 9.59
     - 1.35
     - 355
     - 28
     - FAIL (slips)
   * - 16QAM
     - 15.0
     - 14.84
     - 14.91
     - 0.07
     - 0
     - 0
     - PASS
   * - 16QAM
     - 20.0
     - 19.69
     - 19.78
     - 0.09
     - 0
     - 0
     - PASS
   * - 64QAM
     - 10.0
     - 5.33
     - 8.99
     - 3.67
     - 1844
     - 109
     - FAIL (slips)
   * - 64QAM
     - 15.0
     - 10.96
     - 14.24
     - 3.28
     - 315
     - 4
     - FAIL (slips)
   * - 64QAM
     - 20.0
     - 19.43
     - 19.81
     - 0.38
     - 1
     - 0
     - FAIL (slips)

With ``--held-taps`` the bit-true equalizer is loaded with the final taps of
the float chain (scaled to the nominal output power) and held in MIMO_MODE
0. The rest of the program is unchanged. This separates the fixed-point
datapath (ingress, bulk CD, section, MIMO filter, FOE, CPR) from the
adaptation of the equalizer.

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

QPSK passes at every SNR, and 16QAM passes at 15 and 20 dB. With the taps
held, QPSK and 16QAM stay within 0.06 dB at every SNR, so the fixed-point
datapath costs little on these formats and most of the difference in the
first table comes from the adaptation of the equalizer.

16QAM at 10 dB misses because the bit-true chain slips far more often than
the float chain. With the taps held, the bit-true chain slips exactly as
often as the float chain and lands within 0.05 dB of it. The extra slips
therefore come from the decision-directed equalizer, whose errors at 10 dB
are taken from wrong decisions, and not from the CPR arithmetic.

64QAM misses at every SNR, with the taps adapted or held. At 10 and 15 dB
the bit-true chain slips several times more often than the float chain. At
20 dB it misses by 0.08 dB with one slip when the taps adapt, and by 0.03 dB
without slips when they are held. The part left with the taps held is the
frequency estimate and the phase search, and the largest difference there is
the 64QAM refinement pass, which is not built. The 64QAM rows should be
measured again once the refinement is in. Note that the float chain itself
slips on 16QAM at 10 dB and on 64QAM at 10 and 15 dB, so those rows do not
give a reliable figure even then.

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
