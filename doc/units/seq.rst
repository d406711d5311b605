Acquisition sequencer
=====================

The acquisition sequencer (``ldb_seq``) brings the receiver from a new
signal to valid LLRs in automatic mode (CTRL.AUTO set) and takes it back to
acquisition when lock is lost. It drives the sequencer-owned fields of
CTRL_EFF (timing loop, FOE, CPR, MIMO mode and LLR enable) and the
sequencer's SCAN_EST, starts the blind CD scan and asks the register block
for a bulk bank update. It never commits the host shadow bank. In manual
mode it stays in IDLE and the host values of the fields are in effect.

States
------

The sequencer registers every input at its port, the limits, thresholds
and CTRL.AUTO included, and takes its decisions from these samples. The
rules on this page are stated for the sampled inputs, so an input driven in
clock t is taken as an input of clock t + 1. The exception is
``scan_host_done`` (below).

Time-outs and dwells count valid ADC words (``adc_valid``) taken in the
state. The count starts at zero in the first clock of the state, and a word
in that clock counts. Every count is a register, so a count updated in a
clock takes part in decisions from the next clock on. A decision taken in
clock t changes the state at the edge that ends clock t, so the next state
holds from clock t + 1.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Exit condition
     - Next state
     - Time-out
   * - IDLE
     - 0
     - CTRL.AUTO set
     - SIGNAL_DETECT
     - none
   * - SIGNAL_DETECT
     - 1
     - the signal count reaches 128
     - CD_SCAN
     - SEQ_TO_SIGNAL
   * - CD_SCAN
     - 2
     - ``scan_done``, then the bank update done
     - TIMING_LOCK
     - SEQ_TO_SCAN
   * - TIMING_LOCK
     - 3
     - a full timing window with its sum at most 32·SEQ_TR_ERR_MAX
     - CMA
     - SEQ_TO_TIMING
   * - CMA
     - 4
     - 4,096 words since entry or since the last CMA restart
     - FREQ_ACQ
     - SEQ_TO_CMA
   * - FREQ_ACQ
     - 5
     - 2^(FOE_CTRL.LOG2_AVG + 4) words
     - RADIUS for 16QAM and 64QAM, DD for QPSK
     - SEQ_TO_FREQ
   * - RADIUS
     - 6
     - 2,048 words
     - DD
     - SEQ_TO_RADIUS
   * - DD
     - 7
     - 2,048 words with no slip and the SNR-low input clear
     - LOCKED
     - SEQ_TO_DD
   * - LOCKED
     - 8
     - a loss of lock
     - SIGNAL_DETECT
     - none

The counts of the exit conditions are as follows.

- The signal count increments on a valid word while the signal is present
  and is cleared in any clock in which it is not. The signal is present
  when STATUS.LOS is clear and at least one lane of ING_POWER is at or
  above ING_LOS.THRESH.
- The timing window is taken once per block, in each clock in which
  ``cdb_bin_valid`` is high with ``cdb_bin_half`` high (a block sample).
  A block sample adds |TR_ERR| to the window sum and increments the window
  count. A sample that finds the count at 64 starts a new window with its
  own value (count 1). The test passes in a clock in which the count is 64
  and the sum is at most 32·SEQ_TR_ERR_MAX, which is a mean |TR_ERR| of at
  most SEQ_TR_ERR_MAX/2 over 64 blocks.
- The CMA and DD dwell counts restart from zero in a clock with
  ``inc_cma_restart`` (CMA), or with a nonzero ``inc_slip_x`` or
  ``inc_slip_y`` or the SNR-low input (DD).
- The format that selects RADIUS is the active format (the one of the last
  completed commit).

The state word count, which the time-outs use, is 16 bits and holds at
65,535. The dwell count of CMA, FREQ_ACQ, RADIUS and DD is 20 bits and holds
at 2^20 − 1.

A state times out in a clock in which its SEQ_TO value is not zero and its
word count is at or above that value. A SEQ_TO value of zero disables that
time-out. A SEQ_TO written at or below the running count therefore times out
in the first clock in which the sequencer sees the new value, which is the
second clock after the APB access phase of the write. A time-out goes to
SIGNAL_DETECT and pulses ``inc_reacq`` (CNT_REACQ), in every state that has
one, SIGNAL_DETECT included.

A time-out takes priority over the exit condition, so a dwell must be
shorter than the time-out of its state. This matters for FREQ_ACQ, whose
dwell grows with FOE_CTRL.LOG2_AVG. The reset SEQ_TO_FREQ of 2,000 words
allows a LOG2_AVG of at most 6 (a dwell of 1,024 words), and a larger
LOG2_AVG needs a larger SEQ_TO_FREQ, or FREQ_ACQ always times out.

Actions on entry: CD_SCAN pulses ``scan_start`` in its first clock, CMA
pulses ``seq_mimo_init`` in its first clock (the MIMO taps are loaded as by
a MIMO_CTRL.INIT write), and LOCKED pulses ``ev_locked`` in its first clock.
Leaving CD_SCAN pulses ``scan_abort`` in the first clock of the next state
unless the scan has already finished. A ``scan_done`` in the clock of the
decision to leave counts as finished, so it gives no ``scan_abort`` (it loads
SCAN_EST and raises no bank request, as below). A decision in the first clock
of CD_SCAN, in which ``scan_start`` is high, gives ``scan_abort``.
``inc_reacq`` and ``ev_lock_lost`` also pulse in the first clock of the state
that follows the time-out or the loss.

A SCAN_CTRL.START write pulse (``host_scan_start``) whose sample finds the
sequencer in IDLE with CTRL.AUTO clear gives ``scan_start`` two clocks after
the pulse, and the sequencer marks that scan as the host's at the same edge.
``scan_host_done`` is registered from ``scan_done`` itself and the mark, so
it is high in the clock after a ``scan_done`` that found the mark set, and it
loads the host SCAN_EST. The mark is cleared at the edge at which the
sequencer enters CD_SCAN. In automatic mode the START write is ignored.

Effective fields
----------------

In automatic mode the register block takes these values from the sequencer
(CTRL_EFF). They are registered with the state, so they change in the first
clock of a state.

.. list-table::
   :header-rows: 1

   * - State
     - TR_EN
     - MIMO_MODE
     - FOE_EN
     - CPR_EN
     - LLR_EN
     - FOE ACQ
     - FOE TRACK
   * - IDLE, SIGNAL_DETECT, CD_SCAN
     - 0
     - 0 (held)
     - 0
     - 0
     - 0
     - 0
     - 0
   * - TIMING_LOCK
     - 1
     - 0 (held)
     - 0
     - 0
     - 0
     - 0
     - 0
   * - CMA
     - 1
     - 1 (CMA)
     - 0
     - 0
     - 0
     - 0
     - 0
   * - FREQ_ACQ
     - 1
     - 1 (CMA)
     - 1
     - 0
     - 0
     - 1
     - 0
   * - RADIUS
     - 1
     - 2 (radius-directed)
     - 1
     - 1
     - 0
     - 0
     - 1
   * - DD
     - 1
     - 3 (decision-directed)
     - 1
     - 1
     - 0
     - 0
     - 1
   * - LOCKED
     - 1
     - 3 (decision-directed)
     - 1
     - 1
     - 1
     - 0
     - 1

FOE ACQ takes the place of FOE_CTRL.ACQ in automatic mode. The estimator
sets the frequency from each estimate in FREQ_ACQ. The fourth-power
estimate of 16QAM and 64QAM is noisy, and taken as the frequency while the
phase recovery runs it makes the phase search slip. FOE TRACK takes the
place of FOE_CTRL.TRACK in automatic mode. From RADIUS on (from DD for
QPSK, which has no RADIUS) the estimator is frozen and the decision-aided
loop of the frequency-offset page follows the CPR's phase increments.
FOE_CTRL.FREEZE has no effect in automatic mode. The host values of
FOE_CTRL.ACQ, TRACK and FREEZE apply in manual mode, and CTRL_EFF does not
show the sequencer's values.

STATUS.LOCKED is set in LOCKED. LLR enable falls in the first clock after
LOCKED, and the packer then stops at a beat boundary, drops a partial beat
and counts it in CNT_PARTIAL (output page, Enable). The first beat after the
next lock has TUSER bit 2 set.

Scan estimate and bulk dispersion
---------------------------------

At a sampled ``scan_done`` in CD_SCAN the sequencer loads its SCAN_EST with
the sampled ``scan_est`` at the edge that ends that clock, which is the clock
after ``scan_done``. From the next clock it holds ``seq_bank_req`` high until
it samples ``regs_bank_done``, so the request falls in the second clock after
``regs_bank_done``. The request is high
only while the sequencer is in CD_SCAN, so a ``scan_done`` in the clock of a
decision to leave CD_SCAN loads SCAN_EST and raises no request, and leaving
CD_SCAN drops the request in the first clock of the next state. The
sequencer's SCAN_EST is zero after reset and changes only there.

The register block takes the bank request in a clock in which no commit is
pending or in flight and no COMMIT write is accepted. A bank update then
runs as follows.

1. The target is T = SCAN_EST − CD_SECSUM, the sequencer's estimate minus
   the active section sum, formed at full width and saturated to the bulk
   range ±B (bulk CD page, Bulk range). If T equals CD_ACTIVE,
   ``regs_bank_done`` pulses two clocks after the request was taken and
   nothing else happens.
2. Otherwise the coefficient generator writes the inactive bank with
   ``cdc_disp`` = T.
3. After ``cdc_done``, the bank is swapped at the first clock in which
   ``cdb_bin_valid`` is high with ``cdb_bin_half`` low (clock 0 of a block
   at the bank multiply), or at once while the input is stalled
   (STATUS.STALL set). The register block finds that clock from
   ``cdb_bin_valid_early`` and ``cdb_bin_half_early``, so that
   ``regs_bank_swap`` and ``regs_bank_done`` leave registers. The swap toggles the bank
   select as a token does, keeps the active CD_TRIM and CD_EDGE, and loads
   the timing correction as a token does. CD_ACTIVE takes T, and
   ``regs_bank_done`` pulses in the clock of the swap.

COMMIT_BUSY is set from the clock after the request is taken through the
clock of ``regs_bank_done``, and a COMMIT is refused meanwhile. Shadow writes
are accepted during a bank update, because the update reads only the active
section sum and SCAN_EST. A shadow edit made then is taken into use by the
next host commit. A bank update does not set IRQ_STATUS.COMMIT_DONE.

A host COMMIT in automatic mode sets the bulk dispersion from the same
estimate and the section sum being committed. At every such commit the bulk
to commit is SCAN_EST minus the sum of SEC_DISP over the shadow sections with
BYPASS clear, formed at full width and saturated to ±B. The coefficient
generator runs, and the token waits for the bank, exactly when this value
differs from CD_ACTIVE. A commit that moves dispersion between the sections
and the bulk with SCAN_EST unchanged therefore writes a bank (unless both
values saturate at the same range end), and the bulk, the sections and the
timing correction change together with its token or at ``commit_now``. A
commit whose bulk equals CD_ACTIVE keeps the bank.

A bulk value beyond ±B, at a bank update or at a commit in either mode, is
saturated to the range end and sets IRQ_STATUS.BULK_SAT. The sequencer does
not see the flag, so acquisition and lock go on with the saturated bulk. A
later commit or bank update whose value is in range brings an unsaturated
bulk into use and does not set the flag, which the host clears by a write of
one.

The timing correction follows the dispersion in effect in the data path, which
is the active bulk dispersion (CD_ACTIVE) plus the active section sum
(CD_SECSUM). Both change only with the word they apply to:

- a host commit, in manual or automatic mode, loads ``cdc_disp`` plus the
  section sum being committed at the token block or at ``commit_now``;
- a bank update loads T plus CD_SECSUM at the swap, which is SCAN_EST unless
  T saturated.

The correction follows the dispersion in effect after every commit, also
one completed by ``commit_now`` with the input resuming a few clocks later
(timing page, Dispersion correction).

An uncommitted edit of the shadow section fields never reaches the
correction. The register block drives ``regs_bank_busy`` from the clock
after the bank request is taken through the clock of ``regs_bank_done``, and
the timing unit takes CD_SECSUM in place of the shadow sum while it is high
(timing page, Dispersion correction).

Loss of lock
------------

In LOCKED each of these causes is a loss of lock:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - Loss of signal
     - STATUS.LOS set.
   * - Input stall
     - STATUS.STALL set.
   * - Clipping burst
     - 16 consecutive words each with a clip total (the sum of the four
       ``inc_clip_*`` counts) above ING_CTRL.CLIP_FREEZE. The counts of a
       word reach the sequencer port log2(L) + 1 clocks after the word
       enters the ingress (``ing_valid_in``), and a word at or below the
       limit clears the run.
   * - Slip rate
     - The slips (``inc_slip_x`` plus ``inc_slip_y``) counted since the
       start of the current window of 65,536 valid words exceed
       SEQ_SLIP_MAX. The first window starts with LOCKED. In the clock of
       the last valid word of a window the count restarts with the slips of
       that clock, and the count stops growing at 2^16.
   * - Timing error
     - 16 consecutive block samples (taken as for the timing window) with
       \|TR_ERR\| above SEQ_TR_ERR_MAX.
   * - Low SNR
     - The SNR-low input ``pmon_snr_low`` is high.

The clipping and timing-error runs start from zero in the first clock of
LOCKED, so clip counts and block samples that arrive before LOCKED never
count towards a loss of lock. The clip counts of a word arrive log2(L) + 1
clocks after it enters the ingress, so those of the last words of DD arrive in LOCKED and
count.

A loss of lock goes to SIGNAL_DETECT, pulses ``ev_lock_lost``
(IRQ_STATUS.LOCK_LOST) and ``inc_reacq``. The performance monitor sets
``pmon_snr_low`` at a window end and holds it until the next one (performance
monitor page).

Loss of signal or an input stall in CD_SCAN to DD also returns to
SIGNAL_DETECT, without a count or an event. In SIGNAL_DETECT they hold the
signal count at zero.

Format change and commits
-------------------------

A commit that changes the format keeps CTRL_EFF.LLR_EN low until its token
has left the last unit (interface specification, Access rules). In the clock
in which such a commit completes (``regs_format_done``), a sequencer in CMA,
FREQ_ACQ, RADIUS, DD or LOCKED goes to CMA, without a count or an event, so
that the equalizer and the phase recovery acquire the new format. Note that
the register block refuses a format change while LLRs are enabled, so in
automatic mode the format can be changed only before LOCKED.

Commits are served by the register block in every state and mode. A commit
pending while the input is stalled completes through ``commit_now`` (design
description, Commit token), and a bank update pending at a stall swaps at
once, so COMMIT_BUSY always ends.

Priority
--------

When several conditions hold in one clock, the first in this list decides:

1. CTRL.AUTO clear: IDLE from any state, without a count or an event.
2. Loss of lock in LOCKED, or loss of signal or stall in CD_SCAN to DD.
3. Format change completed.
4. Time-out.
5. Exit condition.

Acquisition time
----------------

The figures are clocks at L = 256 without input gaps, so one valid word per
clock, with the reset values of the registers. The budget is that of the
acquisition target (valid signal to valid LLRs within 60,000 clocks, with
5,000 ps/nm of unknown dispersion and a 2 GHz offset).

.. list-table::
   :header-rows: 1

   * - Step
     - Budget
     - Fixed by the design
   * - Signal detect
     - 512
     - 128 words after the first power window above THRESH shows, about
       210 after a signal appears
   * - CD scan, coarse and fine
     - 9,000
     - 8,120 plus T_D (scan page, Sequence in blocks)
   * - Bank generation and swap
     - 200
     - 53 for the generator plus up to 6
   * - Timing lock
     - 6,000
     - at least 128 (64 blocks), otherwise the loop convergence
   * - CMA
     - 10,000
     - 4,096
   * - Frequency acquisition
     - 2,000
     - 256
   * - Radius-directed
     - 5,000
     - 2,048 (16QAM and 64QAM only)
   * - Decision-directed and phase lock
     - 5,000
     - at least 2,048
   * - Total
     - 37,712
     - about 17,200 plus the timing loop convergence, then the chain
       latency to the first LLR

``make acq-model`` runs the full-width acquisition cases on the bit-true
model alone, with the model's own sequencer, scan, timing loop and
performance monitor in place of the design, in a few minutes a case. Each
state takes its effect on every unit in the word after the change, the
timing loop closes after 36 words and a bank update swaps 60 words after the
request, so the run follows the sequence of the design but is not exact
to the clock. The rows below were measured with the loop delay of 35 words
that the timing unit had before its port stage. The word of the first LLR beat plus the latency budget of 320
clocks is compared with the target, and the bit errors of the LLRs over
the case's measured words with its limit (1,000 ppm).

.. list-table::
   :header-rows: 1

   * - Case
     - Format, link (ps/nm), offset
     - First LLR beat (word)
     - Bit errors (ppm)
   * - ``acq_qpsk_pp``
     - QPSK, +5,000, +2 GHz
     - 14,906
     - 0
   * - ``acq_qpsk_mm``
     - QPSK, −5,000, −2 GHz
     - 14,930
     - 0
   * - ``acq_16qam_pm``
     - 16QAM, +5,000, −2 GHz
     - 16,952
     - 50
   * - ``acq_16qam_mp``
     - 16QAM, −5,000, +2 GHz
     - 16,952
     - 44
   * - ``acq_64qam_pp``
     - 64QAM, +5,000, +2 GHz
     - 17,720
     - 309
   * - ``acq_64qam_mm``
     - 64QAM, −5,000, −2 GHz
     - 17,720
     - 261
   * - ``acq_cd_p7500``
     - 16QAM, +8,400 (bulk +7,500), +2 GHz
     - 17,208
     - 165
   * - ``acq_cd_m7500``
     - 16QAM, −8,400 (bulk −7,500), −2 GHz
     - 17,208
     - 122

On ``acq_q64_l64`` (64QAM at L = 64) the same run gives the first beat at
word 12,760 and 847 ppm, where the design in ``make test T=acq_q64_l64``
gives it at clock 12,791 with 713 ppm. The states follow the design's
within a few dozen words, and the scan estimate is the same (675 ps/nm).

The 64QAM cases program the 64QAM CMA radius, MU_SHIFT 10 and a LOG2_AVG
of 6, and the average is the setting that matters. With a LOG2_AVG of 4 the
tracked frequency of 64QAM wanders by about 60 MHz, and ``acq_64qam_pp``
stays above the limit with either the QPSK or the 64QAM radius and step. With
a LOG2_AVG of 6 it meets the limit with either. The run does not reproduce the
clock-level timing of the equalizer start, so it shows nothing of the
solution with both outputs on one polarization that ``make acq`` found on
QPSK.

The 16QAM cases program the 16QAM CMA radius R16 = 865,075 and MU_SHIFT 10
(16 update symbols), and keep a LOG2_AVG of 4. Their rows are with these
settings, the 16QAM radius-directed targets and the CPR refinement that
holds two words. The QPSK and 64QAM rows were measured before those
changes and were not run again. With R16 and MU_SHIFT 9 the
CMA of ``acq_16qam_mp`` timed out once and the first beat came at word
39,698. A LOG2_AVG of 6 adds 768 words to the acquisition and leaves the bit
errors unchanged at this width. At LANES = 16 (4 update symbols) the
16QAM case ``acq_q16_l16`` programs R16, MU_SHIFT 9 and a LOG2_AVG of 6.
There the model gave 1,036 ppm with a LOG2_AVG of 4 and 42 ppm with 6, and
MU_SHIFT 10 with a LOG2_AVG of 6 gave 262 ppm. With these settings the design
in ``make test T=acq_q16_l16`` gives the first beat at clock 14,030 with 2
bit errors in 97,088 (21 ppm) at 19.16 dB, exactly as the model in
automatic mode (``acq_q16_model_l16``).

Ports
-----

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
   * - ``cfg_ctrl_auto``
     - in
     - 1
     - CTRL.AUTO.
   * - ``adc_valid``
     - in
     - 1
     - Valid ADC word.
   * - ``st_los``, ``regs_stall``
     - in
     - 1
     - STATUS.LOS and STATUS.STALL.
   * - ``st_ing_power``, ``cfg_ing_los_thresh``
     - in
     - 80, 16
     - ING_POWER of the four lanes and ING_LOS.THRESH.
   * - ``inc_clip_xi`` to ``inc_clip_yq``
     - in
     - log2(L) + 1
     - Clip counts of each word.
   * - ``cfg_ing_ctrl_clip_freeze``
     - in
     - 8
     - ING_CTRL.CLIP_FREEZE.
   * - ``scan_bin_valid``, ``scan_bin_half``
     - in
     - 1
     - ``cdb_bin_valid`` and ``cdb_bin_half``.
   * - ``st_tr_err``
     - in
     - 16
     - TR_ERR.
   * - ``inc_slip_x``, ``inc_slip_y``
     - in
     - 9
     - Slips counted by the CPR.
   * - ``inc_cma_restart``
     - in
     - 1
     - CMA singularity restart, one clock after the equalizer takes it.
   * - ``pmon_snr_low``
     - in
     - 1
     - SNR below PMON_SNR_MIN, from the performance monitor.
   * - ``cfg_foe_ctrl_log2_avg``
     - in
     - 4
     - FOE_CTRL.LOG2_AVG.
   * - ``regs_format_active``
     - in
     - 2
     - Active format.
   * - ``regs_format_done``
     - in
     - 1
     - A commit that changed the format completed.
   * - ``cfg_seq_to_*``, ``cfg_seq_slip_max``, ``cfg_seq_tr_err_max``
     - in
     - 16
     - Sequencer registers.
   * - ``scan_done``, ``scan_est``
     - in
     - 1, 16
     - Scan result.
   * - ``host_scan_start``
     - in
     - 1
     - SCAN_CTRL.START write pulse.
   * - ``scan_start``, ``scan_abort``
     - out
     - 1
     - Scan control.
   * - ``scan_host_done``
     - out
     - 1
     - ``scan_done`` of a scan started by the host, which writes the host
       SCAN_EST.
   * - ``seq_bank_req``, ``regs_bank_done``
     - out, in
     - 1
     - Bank update request and completion.
   * - ``seq_llr_en``, ``seq_tr_en``, ``seq_foe_en``, ``seq_cpr_en``
     - out
     - 1
     - Sequencer values of the CTRL fields.
   * - ``seq_foe_acq``
     - out
     - 1
     - Sequencer value of FOE_CTRL.ACQ, high in FREQ_ACQ and registered with
       the state.
   * - ``seq_foe_track``
     - out
     - 1
     - Sequencer value of FOE_CTRL.TRACK, high from RADIUS on and registered
       with the state.
   * - ``seq_mimo_mode``
     - out
     - 2
     - Sequencer value of CTRL.MIMO_MODE.
   * - ``seq_mimo_init``
     - out
     - 1
     - Tap load at CMA entry.
   * - ``seq_scan_est``
     - out
     - 16
     - Sequencer value of SCAN_EST.
   * - ``st_seq_state``, ``st_locked``
     - out
     - 4, 1
     - STATUS.SEQ_STATE and STATUS.LOCKED.
   * - ``inc_reacq``, ``ev_lock_lost``, ``ev_locked``
     - out
     - 1
     - Reacquisition count, lock lost and lock reached.

Reset puts the sequencer in IDLE with every output low and its SCAN_EST at
zero.
