Register block and shared pieces
================================

Register block
--------------

``ldb_regs`` is the APB4 slave of the block. It holds the host shadow bank,
the direct registers, the counters and the interrupt status, and it runs the
commit of the shadow bank. Every shadow field leaves it on a port named
``sh_<register>_<field>`` and every direct field on a port named
``cfg_<register>_<field>``. Where a register has a single field, the port
carries the register name alone (``sh_cd_disp``, ``cfg_cpr_slip``). Fields
that repeat over lanes, taps or sections are packed into one flat bus with
index 0 in the low bits. The register addresses, field positions and reset
values are in ``rtl/include/ldb_regmap.vh``, and the same map for software is
in ``sw/ldb_regs.h``.

The block is split along its register groups. Each group module holds the
storage of its registers and decodes its own read words, and the read mux
takes the one group that answers or, failing that, the counters and the
section and skew storage.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldb_regs``
     - Port samples, APB decode, access rules, write pulses and the group
       instances.
   * - ``ldb_regs_apb``
     - APB bus samples and the registered response.
   * - ``ldb_regs_ctrl``
     - ID, PARAMS, CTRL, COMMIT, STATUS, IRQ_ENABLE, STALL_CLOCKS and
       CTRL_EFF, with the effective sequencer fields.
   * - ``ldb_regs_ingress``
     - The ING_* registers except ING_SKEW_COEF, and the lane power and DC
       readback.
   * - ``ldb_regs_cd``
     - The CD_*, TR_* and SCAN_* registers.
   * - ``ldb_regs_recovery``
     - The MIMO_*, FOE_*, CPR_*, FORMAT and LLR_SCALE registers.
   * - ``ldb_regs_monitor``
     - The PMON_*, SEQ_* and CAP_* registers.
   * - ``ldb_regs_sections``
     - The SEC_* and ING_SKEW_COEF shadow storage.
   * - ``ldb_regs_read``
     - Read mux, with the section, skew coefficient and counter readback.
   * - ``ldb_regs_events``
     - The counters and IRQ_STATUS.
   * - ``ldb_regs_counter``
     - One saturating counter.
   * - ``ldb_regs_commit``
     - Commit state machine, token placement, stall detection and the bulk
       dispersion to commit.

APB access
~~~~~~~~~~

PWRITE, PADDR, PWDATA and PSTRB are registered in every clock, PSEL passes
two registers, and PRDATA, PREADY and PSLVERR leave registers. An access is
decoded in the second clock of its access phase, and it completes in the
third clock with PREADY high, so every access has two wait states. The read
value is that of the first access clock, because the status inputs are
sampled at the port, so a read sees the effect of the access before it as
soon as without the registers. PENABLE is not used, because a setup phase is
always followed by its access phase. The two clocks after a completing clock
are passed over, because the PSEL samples still show the completed access
in them.

The decoded write, its word address and its merged value are registered,
and the write takes effect at the clock edge that ends its access phase. A
read in the next access therefore sees it. An accepted COMMIT in its decode
clock keeps a sequencer bank update from starting in that clock, so that
the commit state machine is still in IDLE when the COMMIT reaches it.

A CAP_DATA read with CAP_STATUS.DONE set while ``st_cap_ready`` is low
(capture page, Read-out) is held. It is decoded again in every clock until
the sampled ``st_cap_ready`` is high, and it completes in the clock after
that. PRDATA is zero for a write, for an access with PSLVERR and in every
clock without PREADY. PREADY is low while the block is in reset. An access
whose access phase is in the first clock after reset, or was held through
the reset, is decoded in that clock and sees the reset values.

Port samples
~~~~~~~~~~~~

Every status, event and handshake input (``st_*``, ``inc_*``, ``ev_*``,
``scan_result``, ``scan_host_done``, ``cdc_busy``, ``cdc_done``,
``seq_bank_req`` and ``pk_token_out``) is registered at the port before any
logic. Status reads, counters, IRQ_STATUS and the commit state machine
therefore see their unit one clock late. A host scan result loads SCAN_EST
at the edge that ends the clock after ``scan_host_done``, which is the second
clock after ``scan_done`` (sequencer page), and it wins over a SCAN_EST write
that takes effect at the same edge. STATUS takes its own bits
(COMMIT_BUSY, STALL) one clock late as well, so that a read shows one
clock of the whole block. STATUS.CD_GEN_BUSY is set while ``cdc_busy`` is
high or the commit state machine waits for ``cdc_done`` (GEN and the bank
generation), because ``cdc_busy`` reaches the register block a few clocks
after ``cdc_start``. The early bin flags
(``cdb_bin_valid_early``, ``cdb_bin_half_early``) are sampled as well, so
the bank swap can be decided one clock ahead of the bins it applies to.
``adc_valid`` and the ``seq_*`` effective fields meet one gate before their
first register and are not sampled.

A byte lane is written only when its PSTRB bit is set. For TR_PHASE, FOE_FREQ
and MIMO_TAP_DATA, which read back a value of their unit, a byte without its
strobe takes the value that the register reads. A TR_PHASE or FOE_FREQ write
whose strobes cover no byte of the field (PSTRB[1:0] zero for TR_PHASE,
PSTRB[2:0] zero for FOE_FREQ) has no effect, because no write pulse leaves
for its unit. A counter is cleared by a write with any strobe set, and a
write without strobes has no effect on any register. A write without strobes
to a shadow or RO register still returns PSLVERR under the access rules,
because the rules look at the access and not at its data.

The command bits (COMMIT, SCAN_CTRL.START, MIMO_CTRL.INIT, CAP_CTRL.START)
act only when their byte strobe is set and the bit is one. COMMIT with bit 0
clear is not a commit request and is never refused.

Write pulses
~~~~~~~~~~~~

The commands and the writes that load unit state leave registers as
one-clock pulses in the completing clock of the access, together with the
merged write value. A unit therefore sees the pulse at the edge at which the
register fields of the same write change. ``tr_phase_wr`` is seen by the
timing unit at the edge that ends the access, and ``tr_phase`` shows the new
phase in the next clock. The bytes without their strobe take the unit value
of the first access clock.

Commit state machine
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Next state
   * - IDLE
     - COMMIT_BUSY is clear. A COMMIT that the access rules allow is
       accepted, and the state machine records whether the shadow FORMAT
       differs from the active format.
     - SETTLE
   * - SETTLE
     - Two clocks, in which the section sum and the bulk dispersion to
       commit settle from the shadow bank.
     - GEN if the bulk dispersion to commit differs from CD_ACTIVE, else
       PLACE
   * - GEN
     - ``cdc_start`` is high for one clock with ``cdc_disp``. If the bulk
       dispersion to commit changes, the start is repeated with the new
       value. ``cdc_done`` ends the state, except in a clock with
       ``cdc_start`` high.
     - PLACE
   * - PLACE
     - ``ing_token_in`` is driven with the next valid word of even index.
     - FLIGHT, or IDLE through ``commit_now``
   * - FLIGHT
     - The token travels. ``pk_token_out`` ends the commit.
     - IDLE, also through ``commit_now``

COMMIT_BUSY is high in every state except IDLE, and ``regs_commit_busy``
and ``regs_bank_busy`` are registered from the next state, so they change
with the state. When the accepting write completes at a clock edge,
COMMIT_BUSY is high from the clock that follows (clock 0). SETTLE covers
clocks 0 and 1, and the decision is taken at the end of clock
1. Without a bank, PLACE starts in clock 2. With a bank, ``cdc_start`` is
high in clock 2 and PLACE starts two clocks after ``cdc_done``, because
``cdc_done`` is sampled at the port. A ``cdc_done`` in the clock of a
``cdc_start`` or in the clock after it belongs to the run being restarted
and is ignored. In automatic mode a change of ``seq_scan_est`` or of
CTRL.AUTO reaches the bulk dispersion to commit two clocks later, so a
restart of the generator follows it by three clocks.

The commit ends with the clock of ``commit_now``, or with the clock after
``pk_token_out``, in which the sampled token reaches the state machine.
COMMIT_BUSY is low from the next clock. At the edge between them CD_ACTIVE takes the
committed bulk dispersion, CD_SECSUM takes the section sum of the shadow
bank, the active format takes the shadow FORMAT and IRQ_STATUS.COMMIT_DONE is
set. ``regs_format_done`` is high in the first clock with COMMIT_BUSY low
when the commit changed FORMAT.

A bank update starts in the clock after ``seq_bank_req`` is raised, since
the request is sampled at the port. The sequencer samples
``regs_bank_done`` as well, so its request falls two clocks after
``regs_bank_done``. The sampled request of the two clocks after
``regs_bank_done`` still shows the finished update and is not taken. These readbacks are kept in the register block and are not reported by
the units. CD_ACTIVE is the value that was generated, or the old value when
no bank was written. ``pk_token_out`` outside FLIGHT is ignored.

The bulk dispersion to commit is ``sh_cd_disp`` in manual mode. In automatic
mode it is the effective SCAN_EST minus the sum of SEC_DISP over the
sections of the shadow bank with BYPASS clear, formed at full width. In both
modes it is saturated to the bulk range ±B (bulk CD page, Bulk range), and
the comparison with CD_ACTIVE that decides on GEN uses the saturated value.
CD_SECSUM is the section sum saturated to 16 bits by the project rounding
rule, with no shift. The sum is pipelined over three clocks, which SETTLE
covers because a shadow write and the COMMIT that follows it are at least two
clocks apart. The difference and the two range tests are formed in parallel
from the sum and SCAN_EST in the third clock, so the saturation adds no
clock.

A sequencer bank update forms its target in the same way from SCAN_EST and
CD_SECSUM (sequencer page). A commit or bank update whose value was beyond
±B sets IRQ_STATUS.BULK_SAT at the edge at which COMMIT_BUSY falls,
together with CD_ACTIVE. This holds also when the saturated value equals
CD_ACTIVE and no bank is written.

Token placement and input stall
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block takes ``adc_valid`` at the port of the top, and the ADC
word reaches the ingress one clock later through a register at the top. The
token, ``commit_now`` and ``regs_stall`` are decided one clock ahead from
the port and leave registers, so they are aligned with the word at the
ingress input. In the description below a clock with a valid word is a
clock with ``adc_valid`` high at the ingress input.

A one-bit word index toggles on every valid word and is zero after reset,
so the first valid word after reset has index 0. ``ing_token_in`` is high
in the clock of the first valid word with index 0 at the ingress input from
the clock after PLACE starts (clock 3 without a bank) on. A word in the first
clock of PLACE never takes the token, because the token is decided a clock
ahead. The state machine enters FLIGHT at the end of the token clock.

A counter of consecutive clocks without a valid word restarts at zero in
every clock with a valid word and saturates at 65,535. STATUS.STALL and
``regs_stall`` are one while the counter is at or above STALL_CLOCKS, so
they are set once STALL_CLOCKS clocks have passed without a valid word, and
they clear in the clock after the next valid word. ``commit_now`` is high
for one clock in PLACE or FLIGHT while STALL is set and no valid word is
at the ingress input, from clock 9 of the commit on (clock 0 being the first
with COMMIT_BUSY high). The timing correction takes seven clocks to follow
``cdc_disp``, which changes as late as clock 2, so an earlier ``commit_now``
could load a stale correction. A commit without a bank that is accepted
during a stall therefore completes in clock 9. No token is placed in the
clock of ``commit_now``, and no valid word enters the chain in it.

Effective fields
~~~~~~~~~~~~~~~~

With CTRL.AUTO clear the ``cfg_eff_*`` outputs and CTRL_EFF are the host
values of the SEQ fields. With AUTO set they are the ``seq_*`` inputs. Each
is a register that follows its source one clock late.
``cfg_eff_llr_en`` is also held low from the clock after the accepting
write of a commit that changes FORMAT until the clock after COMMIT_BUSY
falls. While ``seq_llr_en`` is high the hold lasts two clocks longer,
because the sequencer samples ``regs_format_done`` and leaves LOCKED two
clocks after it (sequencer page, Format change and commits). In automatic mode ``cfg_foe_ctrl_acq`` follows ``seq_foe_acq`` in
the same way.

Interrupt
~~~~~~~~~

An IRQ_STATUS bit is set by its event and cleared by a write of one. An
event reaches IRQ_STATUS at the edge that ends the clock after it, and the
clearing write at the edge that ends its access. When both meet at one edge
the bit stays set, so an event in the second or third access clock of the
clearing write, or later, leaves the bit set. The events are listed below, and ``irq`` is the
registered OR of the enabled status bits, one clock after IRQ_STATUS.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0 OVERFLOW
     - ``inc_overflow``
   * - 1 LOCK_LOST
     - ``ev_lock_lost``
   * - 2 LOS
     - rising edge of ``st_los``
   * - 3 CMA_RESTART
     - ``inc_cma_restart``
   * - 4 CAP_DONE
     - ``ev_cap_done``
   * - 5 SLIP
     - ``inc_slip_x`` or ``inc_slip_y`` not zero
   * - 6 LOCKED
     - ``ev_locked``
   * - 7 PARTIAL
     - ``inc_partial``
   * - 8 COMMIT_DONE
     - completion of a commit
   * - 9 BULK_SAT
     - completion of a commit or bank update whose bulk value was saturated
       to ±B

Ports of ldb_regs
~~~~~~~~~~~~~~~~~

Parameter LANES sets PARAMS.LANES and the reset value of CD_EDGE. Inputs
from units that are not built yet can be tied to zero.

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
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 16
     - APB4 byte address.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Write strobes.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - Read data.
   * - ``pready``, ``pslverr``
     - out
     - 1
     - Ready and error response.
   * - ``irq``
     - out
     - 1
     - Interrupt.
   * - ``adc_valid``
     - in
     - 1
     - Valid word at the ADC port of the top, one clock ahead of the
       ingress input.
   * - ``ing_token_in``
     - out
     - 1
     - Commit token for the ingress, aligned with the valid of the ingress
       input.
   * - ``commit_now``
     - out
     - 1
     - Loads every active copy at once.
   * - ``pk_token_out``
     - in
     - 1
     - The token leaves the packer.
   * - ``cdc_start``
     - out
     - 1
     - Starts or restarts the coefficient generator.
   * - ``cdc_disp``
     - out
     - 16
     - Bulk dispersion for the generator, held from ``cdc_start`` until
       the next start.
   * - ``cdc_busy``, ``cdc_done``
     - in
     - 1
     - Generator busy (STATUS.CD_GEN_BUSY) and one-clock done.
   * - ``regs_commit_busy``
     - out
     - 1
     - STATUS.COMMIT_BUSY.
   * - ``regs_bank_busy``
     - out
     - 1
     - A sequencer bank update runs, from the clock after its request is
       taken through the clock of ``regs_bank_done``. Shadow writes are
       accepted meanwhile.
   * - ``regs_stall``
     - out
     - 1
     - STATUS.STALL.
   * - ``regs_cd_active``, ``regs_cd_secsum``
     - out
     - 16
     - CD_ACTIVE and CD_SECSUM.
   * - ``sh_ing_skew_int``
     - out
     - 15
     - ING_SKEW_INT bits 14:0, lane l at ``[4*l +: 3]``.
   * - ``sh_ing_skew_coef``
     - out
     - 384
     - ING_SKEW_COEF, lane l and tap t at ``[12*(8*l+t) +: 12]``.
   * - ``sh_cd_disp``
     - out
     - 16
     - CD_DISP.
   * - ``sh_cd_trim``
     - out
     - 5
     - CD_TRIM.
   * - ``sh_cd_edge``
     - out
     - 11
     - CD_EDGE.
   * - ``sh_sec_ctrl_bypass``, ``sh_sec_ctrl_taylor2``,
       ``sh_sec_ctrl_smooth_en``
     - out
     - 6
     - SEC_CTRL bits, section s at bit s.
   * - ``sh_sec_ctrl_taps``
     - out
     - 30
     - SEC_CTRL.TAPS as written, section s at ``[5*s +: 5]``.
   * - ``sh_sec_disp``, ``sh_sec_gamma``
     - out
     - 96
     - SEC_DISP and SEC_GAMMA, section s at ``[16*s +: 16]``.
   * - ``sh_sec_smooth``
     - out
     - 180
     - SEC_SMOOTH bits 29:0, section s at ``[30*s +: 30]``.
   * - ``sh_sec_coef``
     - out
     - 1560
     - SEC_COEF, section s and tap j at ``[20*(13*s+j) +: 20]``, RE in the
       low ten bits.
   * - ``sh_mimo_taps``
     - out
     - 4
     - MIMO_TAPS as written.
   * - ``sh_cpr_win``
     - out
     - 3
     - CPR_WIN.M1.
   * - ``sh_format``
     - out
     - 2
     - FORMAT.
   * - ``sh_llr_scale``
     - out
     - 12
     - LLR_SCALE.
   * - ``cfg_ctrl_auto``
     - out
     - 1
     - CTRL.AUTO.
   * - ``cfg_eff_llr_en``, ``cfg_eff_tr_en``, ``cfg_eff_foe_en``,
       ``cfg_eff_cpr_en``
     - out
     - 1
     - Effective CTRL fields.
   * - ``cfg_eff_mimo_mode``
     - out
     - 2
     - Effective MIMO_MODE.
   * - ``cfg_eff_scan_est``
     - out
     - 16
     - Effective SCAN_EST.
   * - ``cfg_ing_ctrl_dc_en``, ``cfg_ing_ctrl_iq_en``,
       ``cfg_ing_ctrl_iq_adapt``
     - out
     - 1
     - ING_CTRL bits.
   * - ``cfg_ing_ctrl_dc_shift``, ``cfg_ing_ctrl_iq_shift``
     - out
     - 4
     - ING_CTRL shifts.
   * - ``cfg_ing_ctrl_clip_freeze``
     - out
     - 8
     - ING_CTRL.CLIP_FREEZE.
   * - ``cfg_ing_pwr_win_log2_words``
     - out
     - 4
     - ING_PWR_WIN.
   * - ``cfg_ing_los_thresh``, ``cfg_ing_los_words``
     - out
     - 16
     - ING_LOS fields.
   * - ``cfg_ing_iq_host_x``, ``cfg_ing_iq_host_y``
     - out
     - 28
     - ING_IQ_HOST_X and ING_IQ_HOST_Y bits 27:0.
   * - ``cfg_tr_gain_kp_shift``, ``cfg_tr_gain_ki_shift``
     - out
     - 5
     - TR_GAIN fields.
   * - ``cfg_tr_phase``, ``tr_phase_wr``
     - out
     - 16, 1
     - TR_PHASE write value and pulse.
   * - ``cfg_scan_ctrl_log2_blocks``
     - out
     - 4
     - SCAN_CTRL.LOG2_BLOCKS.
   * - ``scan_start``
     - out
     - 1
     - SCAN_CTRL.START pulse.
   * - ``cfg_scan_step_coarse``, ``cfg_scan_step_fine``
     - out
     - 16
     - SCAN_STEP fields.
   * - ``cfg_mimo_ctrl_mu_shift``
     - out
     - 4
     - MIMO_CTRL.MU_SHIFT.
   * - ``cfg_mimo_ctrl_init_spike``
     - out
     - 1
     - MIMO_CTRL.INIT_SPIKE.
   * - ``mimo_init``
     - out
     - 1
     - MIMO_CTRL.INIT pulse.
   * - ``cfg_mimo_cma_r2``
     - out
     - 20
     - MIMO_CMA_R2.
   * - ``cfg_mimo_sing``
     - out
     - 16
     - MIMO_SING.
   * - ``cfg_mimo_tap_sel_filter``, ``cfg_mimo_tap_sel_tap``
     - out
     - 2, 4
     - MIMO_TAP_SEL fields.
   * - ``cfg_mimo_tap_data``, ``mimo_tap_wr``
     - out
     - 32, 1
     - MIMO_TAP_DATA write value (RE in the low half) and pulse.
   * - ``cfg_foe_ctrl_log2_avg``, ``cfg_foe_ctrl_gain_shift``
     - out
     - 4
     - FOE_CTRL fields.
   * - ``cfg_foe_ctrl_acq``
     - out
     - 1
     - FOE_CTRL.ACQ.
   * - ``cfg_foe_freq``, ``foe_freq_wr``
     - out
     - 24, 1
     - FOE_FREQ write value and pulse.
   * - ``cfg_cpr_slip``
     - out
     - 16
     - CPR_SLIP.
   * - ``cfg_pmon_ctrl_log2_symbols``
     - out
     - 5
     - PMON_CTRL.
   * - ``cfg_pmon_snr_min``
     - out
     - 16
     - PMON_SNR_MIN.
   * - ``pmon_ctrl_wr``
     - out
     - 1
     - A PMON_CTRL write with PSTRB[0] set, in the completing clock of its
       access.
   * - ``cfg_seq_to_signal``, ``cfg_seq_to_scan``, ``cfg_seq_to_timing``,
       ``cfg_seq_to_cma``, ``cfg_seq_to_freq``, ``cfg_seq_to_radius``,
       ``cfg_seq_to_dd``, ``cfg_seq_slip_max``, ``cfg_seq_tr_err_max``
     - out
     - 16
     - Sequencer registers.
   * - ``cfg_cap_ctrl_tap``, ``cfg_cap_ctrl_trig``
     - out
     - 4, 3
     - CAP_CTRL fields.
   * - ``cfg_cap_ctrl_pol``
     - out
     - 1
     - CAP_CTRL.POL.
   * - ``cap_start``
     - out
     - 1
     - CAP_CTRL.START pulse.
   * - ``cfg_cap_addr_word``, ``cfg_cap_addr_lane``
     - out
     - 6, 16
     - CAP_ADDR fields.
   * - ``seq_llr_en``, ``seq_tr_en``, ``seq_foe_en``, ``seq_cpr_en``
     - in
     - 1
     - Sequencer values of the CTRL fields.
   * - ``seq_foe_acq``
     - in
     - 1
     - Sequencer value of FOE_CTRL.ACQ, high in FREQ_ACQ.
   * - ``cdb_bin_valid_early``, ``cdb_bin_half_early``
     - in
     - 1
     - Forward FFT bin valid and clock of the block, two clocks ahead of
       the bins at the bank multiply.
   * - ``seq_mimo_mode``
     - in
     - 2
     - Sequencer MIMO_MODE.
   * - ``seq_scan_est``
     - in
     - 16
     - Sequencer SCAN_EST.
   * - ``st_seq_state``
     - in
     - 4
     - STATUS.SEQ_STATE.
   * - ``st_locked``, ``st_los``, ``st_cd_bank_sel``
     - in
     - 1
     - STATUS bits.
   * - ``st_cap_busy``, ``st_cap_done``
     - in
     - 1
     - Capture status.
   * - ``st_cap_data``
     - in
     - 24
     - CAP_DATA.
   * - ``st_ing_iq_x``, ``st_ing_iq_y``
     - in
     - 28
     - ING_IQ_X and ING_IQ_Y bits 27:0. Bits 15:12 are ignored.
   * - ``st_ing_power``
     - in
     - 80
     - ING_POWER, lane l at ``[20*l +: 20]``.
   * - ``st_ing_dc``
     - in
     - 64
     - ING_DC, lane l at ``[16*l +: 16]``.
   * - ``st_tr_phase``, ``st_tr_err``
     - in
     - 16
     - ``tr_phase`` and TR_ERR.
   * - ``st_scan_cost``
     - in
     - 32
     - SCAN_COST.
   * - ``st_mimo_tap``
     - in
     - 32
     - The selected tap in use, as MIMO_TAP_DATA.
   * - ``st_foe_est``, ``st_foe_freq``
     - in
     - 24
     - FOE_EST and the frequency in use, read at FOE_FREQ.
   * - ``st_cpr_phase_x``, ``st_cpr_phase_y``
     - in
     - 16
     - CPR_PHASE_X and CPR_PHASE_Y.
   * - ``st_pmon_sig_x``, ``st_pmon_err_x``, ``st_pmon_sig_y``,
       ``st_pmon_err_y``
     - in
     - 32
     - Monitor sums. PMON_ERR_X and PMON_ERR_Y read hold registers that a
       read of PMON_SIG_X or PMON_SIG_Y loads (performance monitor page).
   * - ``inc_clip_xi``, ``inc_clip_xq``, ``inc_clip_yi``, ``inc_clip_yq``
     - in
     - clog2(LANES)+1
     - Clipped samples in the word, 0 to LANES.
   * - ``inc_slip_x``, ``inc_slip_y``
     - in
     - 9
     - Slips in the word.
   * - ``inc_overflow``, ``inc_partial``, ``inc_reacq``,
       ``inc_cma_restart``
     - in
     - 1
     - One count each.
   * - ``ev_lock_lost``, ``ev_locked``, ``ev_cap_done``
     - in
     - 1
     - Interrupt events.

Counters
~~~~~~~~

Each counter adds its increment in every clock and saturates at 2^32-1. A
clear in the same clock loads the increment instead. The counter update is
one 33-bit add and a select.

Shared pieces
-------------

Reset synchronizer
~~~~~~~~~~~~~~~~~~

``ldb_rst_sync`` asserts its outputs asynchronously with ``rst_n_in`` and
releases them after three rising edges of ``clk``, through a chain of two
synchronizer flops and then one flop per copy (COPIES). Every copy is loaded
from the second stage, so all copies are released in the same clock even
when the first stage goes metastable.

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
   * - ``rst_n_in``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``rst_n_out``
     - out
     - COPIES
     - Synchronized reset, active low, one bit per copy.

Fan-out tree
~~~~~~~~~~~~

``ldb_fanout`` carries a setting or select from one register to many slice
inputs. It holds DEPTH register stages. The last stage has LEAVES copies of
``din``, and each earlier stage has one copy per BRANCH copies of the next,
so no register drives more than BRANCH loads (32 in every use). With
RESET = 1 every copy is reset to RESET_VALUE. With RESET = 0 the copies have
no reset and keep loading from their parents while the unit is held in
reset, so they equal a reset root after DEPTH clocks of reset. The settings
trees of the sections and of the skew filter are built this way, because
their copies grow with LANES and would put thousands of pins on the reset
net of their block. The copies are kept apart in synthesis. ``dout``
follows ``din`` by exactly DEPTH clocks, so a unit forms the value DEPTH
clocks before the slices use it, or delays its data to match.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Dir
     - Width
     - Description
   * - WIDTH, LEAVES, DEPTH, BRANCH, RESET, RESET_VALUE
     - param
     -
     - Value width, copies in the last stage, stages, copies fed by one
       register, whether the copies are reset, and the reset value.
       Defaults 1, 16, 2, 32, 1 and 0.
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and asynchronous reset, active low.
   * - ``din``
     - in
     - WIDTH
     - Value to copy.
   * - ``dout``
     - out
     - LEAVES·WIDTH
     - Copy k in bits WIDTH·k and up.

Round and saturate
~~~~~~~~~~~~~~~~~~

``ldb_round_sat`` is combinational. It adds ``2^(SHIFT-1)`` to the signed
input (nothing when SHIFT is 0) at IN_W+1 bits, shifts right arithmetically
by SHIFT and saturates to ``-(2^(OUT_W-1)-1)`` to ``2^(OUT_W-1)-1``.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Dir
     - Width
     - Description
   * - IN_W, SHIFT, OUT_W
     - param
     -
     - Input width, right shift and output width. Defaults 24, 8 and 16.
   * - ``din``
     - in
     - IN_W
     - Signed input.
   * - ``dout``
     - out
     - OUT_W
     - Signed result.

``ldb_floor_sat`` has the same ports and parameters and the same symmetric
limit, but truncates: it shifts the signed input right arithmetically by
SHIFT with no rounding term. The singularity test of the equalizer uses it
for its tree sums, determinants and row energies.

Complex multiplier
~~~~~~~~~~~~~~~~~~

``ldb_cmul`` forms ``p = a·b`` (``a·conj(b)`` with CONJ_B set) with four real
multipliers. It has three pipeline stages and no enable, so the product of
the inputs of clock t is on the outputs in clock t+3.

#. The four products ``a_re·b_re``, ``a_im·b_im``, ``a_re·b_im`` and
   ``a_im·b_re`` are registered at A_W+B_W bits.
#. The real part ``a_re·b_re - a_im·b_im`` and the imaginary part
   ``a_re·b_im + a_im·b_re`` are registered at A_W+B_W+1 bits, with the
   signs of the ``b_im`` terms swapped for CONJ_B.
#. Each part is rounded by ``ldb_round_sat`` with SHIFT and OUT_W and
   registered.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Dir
     - Width
     - Description
   * - A_W, B_W, OUT_W, SHIFT, CONJ_B
     - param
     -
     - Defaults 16, 16, 16, 15 and 0.
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``a_re``, ``a_im``
     - in
     - A_W
     - First factor, signed.
   * - ``b_re``, ``b_im``
     - in
     - B_W
     - Second factor, signed.
   * - ``p_re``, ``p_im``
     - out
     - OUT_W
     - Rounded product.

FIFO
~~~~

``ldb_fifo`` is a synchronous FIFO with the head word shown on ``pop_data``
while ``empty`` is low. A push is taken when the FIFO is not full or a pop is
taken in the same clock, and a pop is taken when it is not empty. A push
while full without a pop is dropped, and a pop while empty is ignored. The
checker flags both, except that a push at a full FIFO is allowed when its
parameter DROP_WHEN_FULL is set, for a user that drops words there on
purpose. ``count``, ``full`` and ``empty`` are registered. Each entry is its
own register, so synthesis infers no memory, and a wide FIFO (7,680 bits a
beat in the packer) is built from flops.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Dir
     - Width
     - Description
   * - DEPTH, WIDTH
     - param
     -
     - Entries (2 or more) and word width. Defaults 4 and 32.
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and reset. The reset empties the FIFO.
   * - ``push``, ``push_data``
     - in
     - 1, WIDTH
     - Write request and word.
   * - ``pop``
     - in
     - 1
     - Read request.
   * - ``pop_data``
     - out
     - WIDTH
     - Head word.
   * - ``count``
     - out
     - clog2(DEPTH+1)
     - Words held.
   * - ``full``, ``empty``
     - out
     - 1
     - Status.

RAM wrappers
~~~~~~~~~~~~

``ldb_ram_sp`` (one port) and ``ldb_ram_1r1w`` (one read and one write port)
read with a latency of one clock, and ``rdata`` holds its value in a clock
without a read. In ``ldb_ram_sp`` a write clock is not a read. In
``ldb_ram_1r1w`` a read of the address written in the same clock returns the
old word, so a delay line of DEPTH words can read and write one address. The
contents are not reset.

An array of DEPTH·WIDTH bits up to 4,096 is built from flops. A larger array
is tiled from ASAP7 macros, with columns of macros side by side for the width
and rows for the depth. The row of a read is registered with the read and
selects the output word.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - DEPTH
     - Macro
   * - ``ldb_ram_sp``
     - up to 64
     - fakeram7_64x256
   * - ``ldb_ram_sp``
     - 65 to 128
     - fakeram7_128x64
   * - ``ldb_ram_sp``
     - 129 to 256, WIDTH up to 34
     - fakeram7_256x34
   * - ``ldb_ram_sp``
     - 129 to 256, WIDTH over 34
     - fakeram7_256x256
   * - ``ldb_ram_sp``
     - over 256
     - fakeram7_2048x39
   * - ``ldb_ram_1r1w``
     - up to 32
     - fakeregfile_32x46
   * - ``ldb_ram_1r1w``
     - 33 to 64
     - fakeregfile_64x64
   * - ``ldb_ram_1r1w``
     - over 64
     - fakeregfile_128x64

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Dir
     - Width
     - Description
   * - DEPTH, WIDTH
     - param
     -
     - Words and word width.
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``en``, ``we``, ``addr``, ``wdata``
     - in
     - 1, 1, clog2(DEPTH), WIDTH
     - ``ldb_ram_sp`` only. Access enable, write, address and data.
   * - ``we``, ``waddr``, ``wdata``
     - in
     - 1, clog2(DEPTH), WIDTH
     - ``ldb_ram_1r1w`` only. Write port.
   * - ``re``, ``raddr``
     - in
     - 1, clog2(DEPTH)
     - ``ldb_ram_1r1w`` only. Read port.
   * - ``rdata``
     - out
     - WIDTH
     - Read word.

Macro simulation models
~~~~~~~~~~~~~~~~~~~~~~~

``rtl/macros/`` contains behavioural simulation models of the ASAP7 fakeram
and fakeregfile macros, with the pin names of the macros. They are written
for this project, are used only in simulation, and never go into synthesis,
where the macros are black boxes. A fakeram model reads ``rd_out`` at the
clock edge with ``ce_in`` high and ``we_in`` low. A fakeregfile model writes
the bits of ``wmask_in`` with ``wen_in`` high and reads with ``ren_in`` high,
returning the old word on a collision.

Checkers
--------

Bound SystemVerilog checkers in ``dv/checkers/`` carry the protocol and
invariant assertions. They are bound to a module or instance by the
testbench and stop the simulation on a failure.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Properties
   * - ``ldb_fifo_chk``
     - ``ldb_fifo``
     - No push while full without a pop (unless DROP_WHEN_FULL), no pop
       while empty, ``count``
       moves by the taken push and pop, ``full`` and ``empty`` agree with
       ``count``, the head word is the oldest word pushed.
   * - ``ldb_apb_chk``
     - APB4 slave
     - PREADY low in reset, PSLVERR and PRDATA zero outside the completing
       access phase or for writes, the master's address, control and data
       stable from setup to completion, no X on PREADY, PSLVERR or PRDATA
       in a completing access.
   * - ``ldb_commit_chk``
     - ``ldb_regs``
     - The token only in a commit and on a valid word, one token a commit,
       ``commit_now`` only in a stalled commit without a valid word,
       ``pk_token_out`` only with a token in flight, COMMIT_BUSY falls only
       after ``pk_token_out`` or ``commit_now``, ``cdc_start`` only in a
       commit.
   * - ``ldb_capture_chk``
     - ``ldb_capture``
     - BUSY and DONE never together, START sets BUSY and clears DONE,
       DONE rises and BUSY falls only after ``ev_cap_done``, the RAM written
       only while BUSY, rows written in order from 0 and the completion on
       row 63, read-out ready only with DONE, no unknown output after reset.
   * - ``ldb_axis_chk``
     - AXI4-Stream master
     - TVALID low in reset and never X after it, TVALID held until TREADY,
       TDATA and TUSER stable while TVALID is high and TREADY low.

Verification
------------

The tests are in ``dv/regs/``. Expected values are written from the
interface specification and this page, or computed by an independent model
in the testbench. Every test runs from a random initial state, and
``tb_regs`` runs with ``ldb_apb_chk`` and ``ldb_commit_chk`` bound to
``ldb_regs`` and a reset synchronizer in front of it.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``regs``, ``regs_seed7``, ``regs_l64``
     - Reset value of every register, access types, PSLVERR for every case
       of the access rules, PSTRB byte writes, the write pulses, W1C with an
       event in the clock of the clear, counter increments, clear with an
       increment in the same clock and saturation, effective fields in both
       modes, commits with and without a bank, two commits two clocks apart,
       shadow writes two clocks after a commit and to every shadow register
       during a commit, the token on the first valid even word after
       ``cdc_done``, generator restart on a new SCAN_EST, also with the start
       in the clock of the old run's done,
       commits during an input stall and with the token in flight, the
       format rules, reset in mid-traffic and accesses in the first clock
       after reset. A model of the generator, the stall counter and the
       packer checks ``ing_token_in``, ``commit_now``, STALL and
       COMMIT_BUSY in every clock. The last test runs at LANES = 64.
   * - ``round_sat``
     - Every input of eight parameter sets against floor division.
   * - ``cmul``
     - Random and extreme factors for four parameter sets, with and without
       CONJ_B.
   * - ``fifo``
     - Depths 2, 4 and 5 under random traffic to full and empty, depth 4
       with pushes at full that are dropped, and a reset with words inside,
       with ``ldb_fifo_chk`` bound.
   * - ``ram``
     - Both wrappers in flops and in every macro shape, with several rows,
       against an array model, including collisions on ``ldb_ram_1r1w``.

All seven tests pass in the simulator and, built with Verilator from a random
initial state, in Verilator. ``dv/regs/check_regmap.py`` compares every
address and field of the register tables of the interface specification with
``sw/ldb_regs.h`` and the addresses with ``rtl/include/ldb_regmap.vh``, and
passes.

At LANES = 256 the register block synthesizes to about 15,000 cells, 3,382
of them flops, and meets the 2,083 ps clock at the slow corner with 400 ps
of input and output delay. Its longest path runs from PADDR to PRDATA. The
netlist synthesized at LANES = 16 was proved equivalent to the RTL. The
complex multiplier at 16 by 16 bits and the FIFO at the packer's width of
7,680 bits also meet the clock at the slow corner.
