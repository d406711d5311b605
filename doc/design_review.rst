Design review
=============
The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and a recomputation of the budgets. A second review
of the plan against the statement of work added the cases D1 to D5, and a
review of the amended plan added the cases numbered T. Each
finding below has its failing case, its severity, the fix and the test or
run that covers it. A test named as planned is not written yet, and the
known-issues list in the README carries it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Overlap-save keeps the last half of each block, but a bank centred
       on sample 0 folds the oldest overlap samples into the output. At
       ±7,500 ps/nm the output SNR against linear convolution fell to about
       6 dB, and a quadratic phase over the whole band spreads past the
       overlap.
     - high
     - Each bin is multiplied by (−j)^k for a delay of N/4 and by the
       linear phase of a programmed trim, and bins beyond a programmed band
       edge are zeroed.
     - Bulk CD unit test (``cd_bulk``): overlap-save against linear
       convolution at 0, ±half range and ±full range, with and without a
       2.5 GHz offset. The linear invariant tests (``inv_*``) at the top
       level. Top-level tests ``top_cd_p7500_l256`` and
       ``top_cd_m7500_l256``: ±7,500 ps/nm through the bulk filter at
       LANES = 256, every boundary word and LLR compared with the model.
   * - R2
     - With ping-pong banks and one select per commit, a commit of an
       unrelated field brought back the previous CD bank (0 ps/nm after a
       scan had set 4,850).
     - high
     - One host shadow bank and a per-unit active copy loaded by the
       token. The CD bank has its own select, toggled only for a commit that
       wrote a new bank.
     - Bulk CD unit test (``cd_bulk``): a commit of an unrelated field
       keeps the bank.
       Proof ``cdb`` (``make formal``): at LANES = 16 the bank select never
       changes between the two bin clocks of a block, with the transforms,
       the generator and the lane multipliers cut.
       Covergroup ``cg_bank_swap`` (``make coverage``): bank select changes
       under 256, up to 4,095 and from 4,096 words apart, with a streaming
       input, with gaps and at a stall.
   * - R3
     - A shadow write or a second commit while a token travels is loaded
       by some units and not others.
     - high
     - COMMIT_BUSY from the commit until the token leaves the last unit.
       Shadow writes and COMMIT are refused with PSLVERR meanwhile, and a
       commit during an input stall completes through ``commit_now``.
     - Register test (``regs``): two commits two clocks apart, a dispersion
       write two clocks after a commit, a commit during an input stall.
       Top-level test ``top_swap``: four commits of new bulk and section
       banks under traffic with input gaps, every boundary word and LLR
       compared with the model. Mutants m12 (ingress valid), m26 (token
       kept through ``commit_now``) and m49 (monitor restart at
       ``commit_now``).
       Proof ``regs`` (bounded to 8 clocks): no shadow field changes while
       a host commit is busy.
       Proof ``commit``: one token per commit, placed only in a commit on a
       valid word, ``commit_now`` only in a stall, and COMMIT_BUSY ends
       within 2 + G + 1 + 2·STALL_CLOCKS + 3 + F clocks for a generator of
       G clocks and a chain of F clocks (bounded to 30 clocks, with G = 2,
       F = 3 and STALL_CLOCKS = 3). Proof
       ``cdb_token``: after ``commit_now`` no token leaves the FFT or the
       bulk CD unit, including a token that waits in the FFT over a stall.
   * - R4
     - CMA converged to x = s_x(n) and y = s_x(n−1). The zero-lag
       cross-correlation stays small, so a correlation test takes no
       restart.
     - high
     - Test the determinant of the 2x2 response against a fraction of its
       row energies, which does not depend on the delay, at DC and at ±1/8
       of the sample rate, so that a solution whose rows differ at DC only
       is also found.
     - ``mimo_sing0``, ``mimo_sing1``, ``mimo_sing2`` (singular off DC
       only) and ``mimo_sing_sep`` (separating start, no restart) in the
       unit, ``mimom_sing0``, ``mimom_sing1`` and ``mimom_sing_band``
       against the model (zero-lag, one-symbol delayed and in-band singular
       starts, the restart taken and pulsed), and ``top_sing0``,
       ``top_sing1``, ``top_sing_delay_l16`` and ``top_sing_band_l16`` at
       the top level (restart counted, both polarizations recovered). Bin
       ``cg_tracking.cp_restart`` counts the restarts at the top level
       (``make coverage``).
   * - R5
     - The decision-directed error returned with the same rotation as the
       derotator leaves a residual of twice the phase, and LMS diverges.
     - high
     - The error is rotated by the exact conjugate of the applied FOE and
       CPR rotations, with the same table values.
     - CPR unit test of the error return (``cpr``, ``cprm``) and the MIMO
       DD path (``mimo_dd``). Decision-directed acquisition of 16QAM at
       +2 GHz and −2 GHz at the top level (``top_dd16_p2g``,
       ``top_dd16_m2g``). 64QAM at +2 GHz and −2 GHz (``top_dd64_p2g``,
       ``top_dd64_m2g``) converges exact against the model but misses the
       symbol-error limit of the cases (listed known failures).
   * - R6
     - Bulk 7,500 plus six sections of 150 gives 8,400 ps/nm, outside a
       ±7,500 scan. Enabling sections while locked left the bulk 750 ps/nm
       off.
     - medium
     - The scan covers ±8,400 ps/nm. In automatic mode the bulk value is
       the estimate minus the section sum at every commit and at every
       sequencer bank update.
     - Scan tests at ±8,400 ps/nm (``scan_l256_pos``, ``scan_l256_neg``).
       The top-level sequencer test (``seq_top``) checks the bulk value
       after the bank update with no section on. ``acq_section_l16``: a
       section added while locked moves the bulk to the estimate minus the
       new section sum and the lock holds. ``acq_commit_reacq_l16``: a
       section commit during a reacquisition. ``acq_commit_scan_model_l16``:
       a section commit under traffic late in the scan, which the bank
       update waits for, exact against the model. Acquisition at a link
       total of ±8,400 ps/nm at LANES = 256 (``make acq``):
       ``acq_cd_p7500`` and ``acq_cd_m7500`` find ±8,400 ps/nm, set the
       bulk to ±7,500 with ±900 in the sections and lock in 17,256 clocks,
       exact against the model.
   * - R7
     - Loop results returned after a fixed number of clocks while delay
       lines advance on valid words, so a gap paired an error with the wrong
       input.
     - medium
     - Every feedback is defined in valid words, and early results wait in
       a queue.
     - Unit tests with random ``adc_valid`` gaps compared word for word
       with the gap-free run (``ing_skew``, ``cd_bulk``, ``mimo_cma``,
       ``mimo_dd_gaps``, ``cpr``, the model comparisons and ``top_qpsk``).
       The top-level random regression (``top_rand1`` to ``top_rand4``)
       with gaps in every phase.
       Proof ``mimo``: the delay-line row read with input word m is the one
       written for output word m − 95, read once, and its mode and kind reach
       the apply stage with word m + 9.
   * - R8
     - At 64QAM one TREADY-low clock fills the four-beat FIFO for good.
     - medium
     - The interface states the sink's TREADY duty for each format.
     - Packer unit test (``output``): minimum duty for QPSK and 16QAM drops
       nothing, 64QAM with sparse TREADY drops are counted and interrupt.
       At the top level, every sink pattern keeps the duty of the format,
       ``top_qpsk`` and ``top_bp_16qam`` run at the minimum duty with no
       drop. In ``top_bp_64qam_sparse`` the packer and FIFO model predicts
       from TREADY which beats are dropped, every beat taken is matched
       with the model, and TVALID, the overflow pulse and irq are compared
       in every clock, CNT_OVERFLOW at the end. The bench ``outm`` does the
       same against the C model at QPSK, 16QAM and 64QAM.
       Proofs ``pack`` and ``fifo``: at LANES = 1 the packer and its skid
       FIFO match a reference queue beat for beat, every drop is counted
       once, and TVALID, TDATA and TUSER hold until TREADY.
       Mutant m17 (partial beat count). Covergroup ``cg_backpressure``
       (``make coverage``) counts TREADY stalls of one clock, 2 to 7 and 8 to
       63 clocks with a beat waiting.
   * - R9
     - Look-ahead units switching at their input filter old word n with new
       coefficients.
     - medium
     - A unit loads its active copy when the token reaches its output.
     - Unit tests of a commit under traffic in every unit with settings
       (``ing_commit``, ``dbp_commit``, ``mimo_t15``, ``cpr``, ``output``).
       Top-level test ``top_swap``: bank swaps under traffic, every unit
       compared word by word with the model. Mutant m23 (IFFT block token) is
       killed, and m71 (FIR token pipe at ``commit_now``) is proved
       equivalent.
   * - R10
     - Two 20-bit adder levels take about 2.2 ns, over the 2.08 ns clock,
       and the section latency grew past its budget.
     - medium
     - One multiplier or one carry-propagate add per stage, carry-save
       ahead of it. Budgets recomputed.
     - Synthesis of one section and of the FFT at reduced LANES at the slow
       corner (``make synth-units``, ``doc/synthesis.rst``).
   * - R11
     - A second phase search for 64QAM needs more multipliers than the
       whole FIR bank.
     - medium
     - Decision-aided refinement by the angle of the window sum of z·â*.
     - ``cpr_windows``, ``cpr_boundary`` and ``cpr_walk``, exact against
       the unit model, and ``cprm_q64`` and ``cprm_q64_l64``, exact against
       the bit-true model. ``cprm_q64_l64`` kills mutants m52, m53 and
       m54. With the refinement, 64QAM at 20 dB is within 0.04, 0.11 and
       0.13 dB of the double chain of the same units with none, one or six
       sections, and it misses the 0.3 dB target at 10 dB and at 15 dB with
       7 taps, where both chains slip (``make accuracy``). The extra slips
       of the bit-true chain come from the saturation of the quantized error
       of the phase search (``make acc-swap``, ``make acc-cpr``).
   * - R12
     - Full-width simulation and a flat full-width synthesis do not fit the
       machines.
     - medium
     - Linear-channel stimulus streamed in chunks, split-step only for
       short records, synthesis unit by unit.
     - ``make acq`` holds the LANES = 256 acquisition records, streamed in
       chunks, and runs them in a Verilator build, because the event
       simulator is too slow at that width. The build takes about 50 minutes
       and 12.2 GB with one model thread. All eight cases locked within
       18,000 clocks and matched the model at every boundary in the last
       run, which was made before the fan-out trees, the reset tree and the
       capture tap chain were built. ``make synth LANES=256`` builds
       the top from blocks synthesized one at a time within 7 GB each and
       times the linked top (synthesis page).
   * - R13
     - A format commit at a block boundary inside a QPSK beat gives one beat
       of two formats.
     - medium
     - A commit that changes the format is refused while LLRs are enabled,
       and the packer restarts whenever LLRs are enabled.
     - Register test of the refusal (``regs``). Packer unit test of the
       restart (``output``). In automatic mode, ``seq_top`` commits a
       format before lock and checks the refusal while locked. Bins
       ``cg_settings.cp_format`` cover commits of all three formats
       (``make coverage``).
   * - L1
     - The text had the bulk absorb the first half step of the last
       section.
     - low
     - The bulk absorbs the first half step of section 1.
     - None, a text fix.
   * - L2
     - A tap-centering shift misapplies updates still in flight.
     - low
     - Updates in flight are discarded at a shift.
     - ``mimo_centre_late`` and ``mimo_centre_early``, compared word by word
       with the discards and the hold-off checked by ``ldb_mimo_chk``, and
       ``mimom_centre_late`` and ``mimom_centre_early``, exact against the
       model. Covergroup ``cg_mimo_actions`` of ``ldb_mimo_chk`` counts the
       drops and repeats (``make coverage``).
   * - D1
     - In 64QAM, first phases cover a quarter turn, so a window across the
       ±45° wrap sums z·â* of +45° and −45° groups. The refined phase walks
       through zero, about 56 symbols are rotated wrongly and a quarter-turn
       slip goes uncounted.
     - high
     - The first-pass phases are unwrapped before the refinement sums over
       the window.
     - ``cpr_drift45``: a drift from 30° to 60° with W = 64 counts no
       slip and keeps the quarter turn. Mutants m55, m56 and m57 (slip
       count, slip threshold and last index) are killed by ``cprm_q64``.
       Bins ``cg_tracking.cp_slip`` count slips of X, of Y and of both in
       one word at the top level (``make coverage``).
   * - D2
     - A format commit accepted while LLRs are off is followed by lock,
       which enables LLRs in the old format before the token arrives, so a
       beat mixes formats.
     - high
     - The effective LLR enable stays low while a commit that changes the
       format is in flight.
     - Register test: LLR enable raised while a format commit is in
       flight. ``acq_format_qpsk_l16``: a format commit in CMA keeps
       CTRL_EFF.LLR_EN low, restarts CMA and locks in the new format, and a
       format commit while locked is refused. ``seqtop_format_l16``: LOCKED
       reached with a format commit in flight keeps LLR_EN low in every
       clock, no beat leaves, and the sequencer returns to CMA without a
       count and relocks in the new format, exact against the model.
       Proof ``seq``: the effective LLR enable is high only in LOCKED or
       with the manual enable, and every state with a time-out is left
       within it.
   * - D3
     - In automatic mode, bypassing a section leaves the total dispersion
       unchanged, so no bank is written and the bulk filter keeps the old
       value.
     - high
     - The generator runs for every commit whose bulk value (the estimate
       minus the section sum being committed) differs from the active one.
     - Register test: bypass change in automatic mode starts the generator
       with the new bulk value. ``acq_section_l16``: CD_ACTIVE equals the
       scan estimate minus the new section sum after the commit.
       ``seqtop_gen_restart_l16``: a host commit waiting for its bank when a
       new estimate arrives regenerates the bank with the new bulk value.
   * - D4
     - A COMMIT issued before the ADC starts never reaches a block boundary,
       so COMMIT_BUSY never ends.
     - high
     - The input-stall detector runs in every state and mode, and a pending
       or travelling commit completes through ``commit_now``.
     - Register test: commit with no valid word after reset. The ``acq_``
       tests commit before the first word, and ``acq_stall_l16`` completes
       a commit during an input stall in SIGNAL_DETECT, CD_SCAN,
       TIMING_LOCK, CMA, FREQ_ACQ, DD and LOCKED. ``seqtop_stall_l16`` does
       the same on 16QAM in every automatic state including RADIUS and in
       manual mode with and without a bank, and ``seqtop_bank_stall_l16``
       completes a sequencer bank update at a stall.
       Proof ``commit``: a commit placed in a stall ends through
       ``commit_now`` within the bound of R3.
       Covergroup ``cg_commit`` (``make coverage``) holds a host commit
       accepted in each of the nine sequencer states.
   * - D5
     - Synthesizing units one at a time at the largest width that fits
       hides the widest fan-out paths and never times the paths between
       units.
     - medium
     - ``make synth`` must time the full-width top, built from synthesized
       lane slices, and fail when a unit is missing or narrower.
     - ``make synth`` builds the top from blocks synthesized once, links
       the netlists and times the top from port models of the units. It
       fails when a block is missing, narrower than the top or without a
       report. At LANES = 16 the assembled top was timed (``make synth
       LANES=16``). ``make synth LANES=256`` times the full-width linked top
       and passes.
   * - T3
     - With the tap select distributed along the chain, the last capture
       was at the ingress output and the host selects the CPR output and
       starts a few clocks later. Ingress words still travel the
       registered OR chain, so the first words captured are the OR of two
       taps.
     - medium
     - The tap enables follow CAP_CTRL.TAP and POL, and a capture starts
       only 18 clocks after the last change of either, the longest
       tap-to-RAM delay and the enable latency. A START before then is
       held, and a change while BUSY is set is refused with PSLVERR
       (capture page, Settling).
     - ``mon_cap_settle_l16``: a tap change with START in the same write
       and with START in the next access, from the ADC input (the deepest
       tap, 14 clocks) to the CPR output (the shallowest, 3 clocks) and
       back with the stream running, every captured word compared with the
       model, and changes of TAP or POL refused while armed and while
       running. ``mon_cap_reset_l16`` starts a capture in the first clock
       after reset, and ``capture_top`` checks the PSLVERR of every
       CAP_CTRL write against the model.
   * - T5
     - Synthesis timed data pins only and layout runs at reduced width, so
       nothing bounds the release skew between the register block and the
       other units. A COMMIT in the first clock after reset could reach an
       ingress still in reset, the token never runs, and COMMIT_BUSY stays
       set.
     - medium
     - A registered tree of reset copies with the same depth to every unit
       and at most 32 loads per copy, timed like data in the full-width
       synthesis. PREADY stays low until the copies release.
     - The checker ``ldb_rst_chk``, bound in the top-level testbench: every
       copy releases in the same clock, four edges after ``rst_n`` rises.
       ``top_reset``, ``top_reset_first_idle``, ``top_reset_first_busy``
       and ``top_reset_first_busy_l64``: the first access completes at the
       fifth edge. ``top_reset_first_commit_idle`` and
       ``top_reset_first_commit_busy``: a COMMIT held across the release
       completes in the first clock after reset, idle and in mid-traffic,
       and its token runs through the chain against the model.
       ``mon_cap_reset_l16``: a capture START in that clock, idle and after
       traffic, waits for the chain to settle and every captured word equals
       the model's. ``make synth LANES=256`` times the release in the linked
       top (worst recovery +1,682 ps).
   * - T1
     - Locked in automatic mode with the sections bypassed, the host commits
       sections summing to +600 ps/nm. The bulk was set from the estimate
       minus the active section sum, which is still 0, so no bank is
       generated and the chain carries the section dispersion twice until
       the SNR watch drops the lock. With a saturated bulk the correction is
       recomputed from the old sum and saturates again.
     - high
     - At every commit in automatic mode the bulk is SCAN_EST minus the sum
       of the sections being committed, saturated to the bulk range. The
       generator runs and the token waits exactly when this differs from
       CD_ACTIVE, and the timing correction changes with the same token.
       The design already took the sum being committed, and the saturation
       to the bulk range with BULK_SAT is new.
     - ``seqtop_section_seam_l16``: in LOCKED one section takes 60 ps/nm
       from the bulk and gives it back at two commits under traffic. The
       lock holds, the LLRs after each seam stay within the error limit of
       the case, and every boundary word and beat equals the model's.
       ``seqtop_bulk_sat_l16``: the bulk saturates at 468 ps/nm on a link of
       525 ps/nm (8,400 ps/nm scaled to LANES = 16), the lock is reached
       with it, and a host commit with an in-range bulk leaves BULK_SAT
       clear.
   * - T2
     - 16QAM at 10 to 12 dB with a window of 8 symbols, where a carrier step
       of 0.23π crosses a slip threshold near 0.22π. If the slip rule took
       the step out of the unwrap, every later symbol would be turned by
       about 41 degrees, which no quarter-turn ambiguity resolution removes.
     - high
     - The unwrap adds every wrapped step and only counts slips. The CPR
       sends the FOE the sum of the steps of each word with the slips left
       out, and the decision-aided loop of the FOE adds GAIN/8192 of it to
       the NCO frequency D_FT = 60 valid words later. GAIN is limited to 96,
       below the stability limit of 216 for that delay. The fourth-power
       estimator acquires in FREQ_ACQ and is frozen from RADIUS on.
     - ``cprm``, ``cprm_l64``, ``cprm_q64`` and ``cprm_q64_l64`` compare
       the increment of every word with the model, and ``foem_da``,
       ``foem_da_on`` and ``foem_da_l64`` the loop with its freeze, writes
       and gaps. At LANES = 16, ``top_ft_slips`` injects jumps of the
       transmitter's carrier of +60 and −60 degrees while tracking near
       2 GHz, with CPR_SLIP.THRESH 0x1000. Both are counted on X and Y, the
       output turns by a quarter each time and the frequency stays within
       1.75 MHz of the offset. ``top_ft_gain96`` takes a 60 MHz step at
       GAIN 96 and settles without oscillation, within 4.01 MHz over the
       stretch. ``top_ft_step_p2g``, ``top_ft_step_m2g``,
       ``top_ft_ramp_p2g``, ``top_ft_ramp_m2g``, ``top_ft_freeze`` and
       ``top_ft_format`` pass, every word equal to the model's.
       ``top_ft_gaps`` equals the model and holds the frequency within
       1.60 MHz under 60 % gaps, but misses the SNR limit of its case
       (17.62 dB against 18.0 dB), so it is a known failure. The double
       chain gives 17.46 dB on its record, so the loss is of the record. Mutants m72
       to m74 (slip test of the increment, hold count, correction scale)
       are killed by ``cprm_q64`` and ``foem_da``. The loop pulls in over
       ±0.96 GHz only. With an estimate over 2^4 words of 16 lanes,
       ``acq_format_l16`` left FREQ_ACQ 1.5 GHz from the offset and did
       not lock; the 16QAM cases at LANES = 16 now take LOG2_AVG 6 and
       lock. The finding stays open for an acquisition estimate outside the
       pull-in range, which nothing detects.
   * - T4
     - Because of the N/4 centring, bulk output block b carries the content
       of words 2b − 1 and 2b, so a token joining at word 2b could give one
       word the new bank with the old section settings, or the reverse.
     - medium
     - No change. The bulk CD unit switches bank, trim and edge for a whole
       output block and places the token on the first output word of that
       block, so the sections switch on the same word as the bank.
     - ``seqtop_section_move_l16``: in LOCKED, with input gaps and a random
       sink, four commits move dispersion between the bulk and two sections
       with the link total unchanged. The lock holds without a quarter
       turn, every boundary word and beat equals the model's, and no bit is
       in error across any of the four seams or after them.
