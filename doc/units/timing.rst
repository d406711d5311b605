Timing recovery
===============

The timing recovery (``ldb_timing``) estimates the sampling error with a
Godard detector on the forward-FFT bins of the bulk CD compensator, filters
it with a proportional-integral loop once per valid block, and drives the
absolute sampling phase ``tr_phase`` to the ADC clock phase interpolator.
The interpolator is a testbench model, and the loop closes through it in
clock time. The symbols L, N and A_q and the sine and cosine table are those
of the bulk CD page. The parts are ``ldb_tr_corr`` (dispersion correction)
and ``ldb_tr_tree`` (pipelined adder tree).

The unit registers every input at its port, the settings included, before
any logic. The clocks on this page are those of the inputs at the port, and
the port stage is counted in every latency.

Detector
--------

The clock tone of a signal at two samples per symbol lies at ±Rs/2, which is
bin ±N/4. The detector uses N/8 bins, the N/16 bins around −N/4 and the N/16
bins around +N/4, and pairs them by the offset δ from the band centre:

    k1(δ) = −L + δ,  k2(δ) = L + δ,  δ = −L/8 to L/8 − 1.

For each polarization and δ the product P(δ) = X(k1)·X*(k2) is corrected by
c(δ) for the dispersion that is still in the bins, and the error is

    e = Im Σ_pol Σ_δ P(δ)·c(δ).

Bins k and k + 1 with k even share a lane and bin word of the forward FFT and
differ in the clock (FFT page, Block and bin order), and k1 and k2 of one δ
lie in the same clock. The band therefore occupies L/8 fixed positions per
bin pair. Slot s (0 to L/8 − 1) carries δ = −L/8 + 2·s in clock 0 of the
block and δ = −L/8 + 2·s + 1 in clock 1. The bulk CD unit hands the band over
on ``cdb_band_x`` and ``cdb_band_y``, slot s with X(k1) in bits
``[64*s +: 32]`` and X(k2) in bits ``[64*s+32 +: 32]``, real part in the low
16 bits.

The bins come before the bank multiply, so they carry the whole link
dispersion D_t, which is the bulk dispersion plus the section sum. A link of
dispersion D turns P(δ) by +A·D·δ/N turns (bulk CD page, Coefficient
generator), and c(δ) turns it back by the phase index

    θ(δ) = ⌊(−A_q·D_t·δ + 2^(13 + log2 N)) / 2^(14 + log2 N)⌋ mod 1024

in units of 2^−10 turn. c(δ) is the (cos, sin) pair of θ(δ) from the table.

Dispersion correction
~~~~~~~~~~~~~~~~~~~~~

D_t is the dispersion in effect in the data path, the active bulk
dispersion plus the active section sum, and it changes only at the block that
a commit or a bank swap applies to. The unit forms the next value as
``cdc_disp`` plus a section sum S, at full width. S is the sum of
``sh_sec_disp`` over the sections whose ``sh_sec_ctrl_bypass`` bit is clear,
saturated to 16 bits, while ``regs_bank_busy`` is low, and ``regs_cd_secsum``
(CD_SECSUM) while it is high. All of these hold the link dispersion with the
sign of CD_DISP, and the unit multiplies D_t by −A_q.

.. list-table::
   :header-rows: 1

   * - Event
     - Loads at
     - D_t after the load
   * - Host commit (manual or automatic mode)
     - the bins of the token block, or ``commit_now``
     - ``cdc_disp`` plus the shadow section sum being committed
   * - Sequencer bank update with a swap
     - the bins that come with ``tr_swap``
     - the bank target plus CD_SECSUM
   * - Bank update with an unchanged target, or none
     - nothing
     - unchanged

The shadow fields and ``cdc_disp`` do not change while a host commit is in
flight, and ``regs_bank_busy`` covers a whole bank update, so a host edit of
the shadow section fields during a bank update does not reach the
correction. The active copy is reset to c(δ) = (1024, 0), which is D_t = 0.

The computed values follow a change of these inputs in clock t from clock
t + 8 on. A token block whose clock 0 is at ``tr_bin_valid`` in clock t + 6
or later therefore loads the new values, and a token reaches the detector far
later than that after the COMMIT write is accepted. The register block gives
``commit_now`` no earlier than clock 9 of a commit, seven clocks after the
last change of ``cdc_disp`` and of the shadow sections (register block page,
Token placement and input stall). The copy loaded in the clock of
``commit_now`` therefore holds the committed dispersion, and the correction
follows the dispersion in effect however soon the input resumes, also when a
section change was made just before the COMMIT. The unit reloads the copy in
each of the seven clocks after ``commit_now`` as well, up to the first
``tr_bin_valid``, so that at the unit boundary a ``commit_now`` closer to a
change of its inputs is followed while the stall lasts.

A ``commit_now`` can find detector blocks in flight, because the stall that
allows it may be as short as STALL_CLOCKS. A block takes the new correction
in both of its clocks when its clock-1 bins reach the unit in the clock of
``commit_now`` or later. Its clock-0 bins may come in the clock before
``commit_now`` and still take it, because the correction of a bin pair is
chosen one clock after the bins arrive. The words of such a block are still
in the bulk CD unit at ``commit_now``, so they pass the sections with the
committed settings, and the correction follows the dispersion in effect on
them. A block whose clock 1 came earlier keeps the old correction in both
clocks, because its products are already past the correction. No block
mixes two corrections.

A bank update raises ``regs_bank_busy`` and sets
``cdc_disp`` at least the generator latency before its swap (17 clocks at
L = 16, bulk CD page).

Fixed point
~~~~~~~~~~~

The bins are the 16-bit outputs of the forward FFT, used as they are.

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
     - Result
   * - Clock tone product
     - ``pr = ur·vr + ui·vi`` and ``pi = ui·vr − ur·vi`` with u = X(k1)
       and v = X(k2), exact, then rounded after a shift of 12 − log2(N)
     - pr, pi, 16 bits
   * - Correction
     - ``q = pr·ci + pi·cr``, exact, then rounded after a shift of 10
     - q, 16 bits
   * - Sum
     - Σ q over the slots and both polarizations of each clock, then the
       sum of the two clocks of the block, exact
     - S, 16 + log2(L/2) bits
   * - Error
     - S rounded after a shift of log2(L) − 3
     - e, 16 bits

Every rounding is the project rule (add half an LSB, shift, saturate
symmetrically). The shift of the tone product grows the product for large N,
because the FFT scales its bins by 32/N. e is shown in TR_ERR and updated once
per valid block, whether or not the loop is enabled.

Loop filter
-----------

The loop holds a phase φ (32 bits, unsigned, 2^−32 sample, modulo one
sample) and an integrator I (32 bits signed, 2^−32 sample per block). The
gain term of a shift K is

    t(e, K) = ⌊(e·2^16 + h) / 2^K⌋,  h = 2^(K−1) for K ≥ 1, h = 0 for K = 0,

which equals e·2^(16−K) for K up to 16. With CTRL_EFF.TR_EN set, each
valid block updates

    I ← sat(I + t(e, KI_SHIFT)),  φ ← φ + t(e, KP_SHIFT) + I,

where sat limits to ±(2^31 − 1) and φ uses the new I and wraps. ``tr_phase``
is φ[31:16]. A block updates the loop if TR_EN is set in the clock before
the one in which its e first shows in TR_ERR (clock t), and its gain terms
take the KP_SHIFT and KI_SHIFT of that same clock. I takes its new value at
the edge that ends clock t + 1 and φ at the edge that ends clock t + 2, and
``tr_valid`` is high in clock t + 3, the first clock in which ``tr_phase``
shows the new value. With TR_EN clear, e is still computed and I and φ
hold. Reset clears φ, I and TR_ERR. A TR_GAIN write is on the port from the
clock after its completing clock, and in manual mode a CTRL write of TR_EN
one clock later, through the register of CTRL_EFF (register block page,
Effective fields).

A TR_PHASE write (``tr_phase_wr`` high in clock w) loads φ with
``cfg_tr_phase``·2^16 and clears I at the edge that ends clock w + 1, and it
is shown on ``tr_phase`` in clock w + 2 with ``tr_valid`` high. The write
cancels the whole update of each block whose e first showed in TR_ERR in
clock w + 1, w or w − 1, so a write in the clock before a phase step wins.

Sign convention
---------------

An increase of ``tr_phase`` delays the sampling instant. The ADC takes
sample n at the time (n + φ_u)·Ts, where φ_u is the unwrapped phase. Each
change of ``tr_phase`` is taken the short way round (a step of at most half
a sample) and added to φ_u. When the samples are late by τ, the clock tone
product turns by −π·τ, so e is negative and the loop reduces φ. The detector
has a period of two samples (one symbol), so the loop locks to the nearest
stable point, and a frequency offset moves that point by a constant fraction
of a sample, which the MIMO equalizer absorbs.

Latency
-------

The detector has the port stage, four registers (tone products, rounded
tone product, correction products, rounded term), log2(L/4) adder levels,
one register for the sum of the two clocks and one for e. The loop filter
takes three more registers (gain terms, integrator, phase). ``tr_valid``
rises LF + log2(L) + 9 clocks after the clock in which input word 2b + 1
entered the bulk CD unit, with LF the forward FFT latency of the FFT page,
and e shows in TR_ERR three clocks earlier. The loop delay is 24 clocks at
L = 16 and 36 at L = 256. It
is counted in clocks, because the loop runs through the ADC.

The active correction is loaded when clock 0 of the token block passes the
detector, so both clocks of that block and all later blocks use it.

Verification
------------

The unit tests at L = 16, and one at L = 64, run the bulk CD unit and the
timing unit against a testbench ADC that resamples a QPSK signal
(root-raised cosine, roll-off 0.1, optionally dispersed) at the instants set
by ``tr_phase`` with the sign convention above. Each test starts from a written phase and a symbol timing
offset, runs 1,000 blocks with KP_SHIFT = 5 and KI_SHIFT = 12, and requires
the mean timing error over the last 200 blocks within 0.03 sample and every
value within 0.1 sample. Every loop update is checked for the loop delay.

.. list-table::
   :header-rows: 1

   * - Test
     - Dispersion (ps/nm)
     - Input gaps
     - Mean error (sample)
     - Largest error (sample)
   * - ``tr_lock``
     - 0
     - none
     - 0.020
     - 0.026
   * - ``tr_lock_cd``
     - 234
     - none
     - 0.013
     - 0.021
   * - ``tr_lock_cd_full``
     - 468
     - none
     - 0.021
     - 0.029
   * - ``tr_lock_gap``
     - 0
     - 30 %
     - 0.011
     - 0.022
   * - ``tr_lock_kick``
     - 0
     - none
     - −0.016
     - 0.069
   * - ``tr_lock_l64`` (L = 64)
     - 468
     - none
     - −0.002
     - 0.004
   * - ``tr_lock_sfo`` (+50 ppm)
     - 0
     - none
     - 0.020
     - 0.027
   * - ``tr_lock_sfo_neg`` (−80 ppm)
     - 0
     - none
     - 0.018
     - 0.026

The two ``sfo`` tests add a sampling frequency offset, so the true sampling
delay grows linearly with time. The loop has two integrations, so it tracks
the ramp with no steady-state phase error once its integrator holds the
drift, and the same bounds apply. They also require the mean error of the
last 100 blocks to differ from that of the 100 before by less than 0.02
sample, which an integrator that has not caught up fails.

``tr_lock_kick`` also writes TR_PHASE 0.375 sample away from the locked
phase in the clock before a loop update, checks that the written value is
shown two clocks after the write, and relocks.

Without the correction, or with its sign reversed, the loop does not lock at
234 ps/nm. At 468 ps/nm and L = 16 the correction advances about 0.44 turn
per bin, so a reversed sign nearly aliases onto the right one, and the sign
is checked at 234 ps/nm.

Two tests check which dispersion the correction follows. ``tr_bank_hold``
drives the unit with random bins, host commits and bank swaps, and changes
the shadow section fields while each bank update runs. ``seq_bank_hold`` runs
the top level in automatic mode from a manual commit of the sections through
the sequencer bank update, with shadow section edits written before and
during the update and held uncommitted. Both compare every TR_ERR value and
every ``tr_phase`` update with the bit-true detector and loop, loaded with the
dispersion in effect that the testbench forms itself (bank target plus the
active section sum, or the committed fields). ``seq_bank_hold`` also compares
the active correction with c(δ) computed from CD_ACTIVE plus CD_SECSUM, and
checks that the next host commit brings the edits into use. On its seed the
scan estimate gives a bank target equal to CD_ACTIVE, so the update writes no
bank and must end two clocks after its request is taken, without a swap.
``seq_bank_swap`` runs the same testbench on a seed whose update swaps, and
there ``regs_bank_done`` must come in the clock of the swap.
``tr_commit_now_late`` changes the settings three clocks before each
``commit_now`` and holds the stall for ten clocks after it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 3
     - Synchronized reset, one leaf of the reset tree for the loop (bit 0)
       and two for the correction.
   * - ``tr_band_x``, ``tr_band_y``
     - in
     - 8·L
     - Clock tone bins from ``cdb_band_x`` and ``cdb_band_y``.
   * - ``tr_bin_valid``, ``tr_bin_half``, ``tr_bin_token``
     - in
     - 1
     - Bin valid, clock of the block and token, from the bulk CD unit.
   * - ``commit_now``
     - in
     - 1
     - Loads the active correction at once.
   * - ``tr_swap``
     - in
     - 1
     - Loads the active correction for the bins of this clock, as a token
       block does.
   * - ``cdc_disp``
     - in
     - 16
     - Bulk dispersion to commit, from the register block.
   * - ``sh_sec_disp``, ``sh_sec_ctrl_bypass``
     - in
     - 96, 6
     - Shadow section dispersions and bypass bits.
   * - ``regs_cd_secsum``
     - in
     - 16
     - Active section sum (CD_SECSUM).
   * - ``regs_bank_busy``
     - in
     - 1
     - A sequencer bank update runs.
   * - ``cfg_eff_tr_en``
     - in
     - 1
     - Loop enable (CTRL_EFF.TR_EN).
   * - ``cfg_tr_gain_kp_shift``, ``cfg_tr_gain_ki_shift``
     - in
     - 5
     - TR_GAIN fields.
   * - ``cfg_tr_phase``, ``tr_phase_wr``
     - in
     - 16, 1
     - TR_PHASE write value and pulse.
   * - ``tr_phase``, ``tr_valid``
     - out
     - 16, 1
     - Sampling phase and update strobe (interface specification, Timing
       port).
   * - ``st_tr_err``
     - out
     - 16
     - TR_ERR.
