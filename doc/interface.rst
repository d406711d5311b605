Lorne-DBP interface specification
=================================

This page specifies what is seen at the ports and registers of ``ldb_top``.
The unit boundaries, the word format and the commit token are specified in
the design description (``design.rst``), and the numerics of each unit on its
own page under ``units/``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - LANES
     - 256
     - Samples per polarization per clock, a power of two from 16 to 256.

The sample rate is 122.88 GS/s per polarization (two samples per symbol at
61.44 GBd) for every LANES. The FFT size is N = 4·LANES, so smaller LANES
scale the dispersion range by LANES/256 and cap the phase-search window at
LANES symbols. The run-time ranges of this page hold at LANES = 256.

Ports
-----

All ports are synchronous to the rising edge of ``clk`` except ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The one clock, 480 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released through a two-register
       synchronizer and a reset tree (`Reset`_).
   * - ``adc_valid``
     - in
     - 1
     - The four lane words are valid in this clock.
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 8·LANES
     - ADC lane words. Sample l (0 = earliest) is in bits ``[8*l +: 8]``,
       signed two's complement. The code -128 is full scale, as is 127.
   * - ``tr_phase``
     - out
     - 16
     - Sampling phase for the ADC clock phase interpolator, unsigned, in
       units of 2^-16 of a sample period, modulo one sample. A step across
       the wrap is the short way round.
   * - ``tr_valid``
     - out
     - 1
     - ``tr_phase`` was updated in this clock (once per valid block while
       the timing loop is enabled).
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream beat valid.
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream sink ready.
   * - ``m_axis_tdata``
     - out
     - 30·LANES
     - 6·LANES LLRs of 5 bits. LLR i of the beat is in bits ``[5*i +: 5]``.
   * - ``m_axis_tuser``
     - out
     - 3
     - Bits [1:0] the format of every LLR in the beat (0 QPSK, 1 16QAM,
       2 64QAM). Bit 2 marks the first beat after the LLRs were enabled.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 16
     - APB4 byte address. Bits [1:0] are ignored.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes. Only the bytes with their strobe set are written.
   * - ``pprot``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data, zero for a write and for an access with PSLVERR.
   * - ``pready``
     - out
     - 1
     - Low in the first two clocks of the access phase and high in the
       third, so every access has two wait states. Low while the block is in
       reset. A CAP_DATA read is held longer, with PREADY low until the
       capture read-out is ready (`Capture`_).
   * - ``pslverr``
     - out
     - 1
     - Error response, valid with PREADY, for the cases listed under
       `Access rules`_.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled bits of IRQ_STATUS.

Reset
-----

While the synchronized reset is active, PREADY is low, TVALID is low,
``tr_valid`` is low, ``irq`` is low and ADC words are ignored. Every register
holds its reset value, no commit is pending and every active copy holds the
reset value of its shadow field. The CD banks hold no defined value after
reset, and the bulk CD unit passes its input with the all-pass response
(dispersion 0, no trim, no band edge) until the first bank has been written.

The release is counted in rising edges of ``clk``, edge 1 being the first
edge at which ``rst_n`` is high. Two synchronizer registers and the two
stages of the reset tree take edges 1 to 4, and every unit leaves reset at
edge 4. The clock that starts at edge 4 is the first clock out of reset. An
APB access whose access phase was held through the release is decoded in
that clock and completes with PREADY high at edge 6, and an ADC word
presented in that clock is accepted at edge 5. A
COMMIT write or a capture START in that clock is taken like any later one.
From the assertion of ``rst_n`` up to edge 4, PREADY, TVALID, ``tr_valid``
and ``irq`` are low.

The reset tree is a registered tree of copies of the synchronized reset.
Every copy is cleared by ``rst_n`` directly and released one clock after
the copy that feeds it, and the path from the synchronizer to every unit has
the same number of stages. A copy drives at most 32 loads. A load is the
reset input of a unit, the reset input of a part of a unit that is
synthesized on its own (a block listed on the synthesis page), or the reset
pin of one register outside these. Inside a block the reset input is a net
of that block, buffered by its synthesis and layout like its other inputs,
and it may reach at most 1,024 reset pins. A block with more reset registers
takes one leaf for each group of at most 1,024 reset pins, as one bit of a
wider ``rst_n``, so every clear inside a block comes from one of its inputs.

There is one clock domain, so a reset of one domain alone is the reset of
the whole block.

ADC input
---------

A word is taken in every clock with ``adc_valid`` high, and there is no
backpressure. The sink for the LLRs is the only flow control of the block.
A gap in ``adc_valid`` is transparent: the LLRs equal those of the same input
with the gap removed, except that the timing loop, which runs through the
ADC, sees the gap in clock time. No valid word for STALL_CLOCKS clocks is an
input stall.

Timing port
-----------

``tr_phase`` starts at zero after reset. With the timing loop enabled it is
updated once per valid block, and ``tr_valid`` is high in the clock of the
update. A host write of TR_PHASE loads the phase and is shown on
``tr_phase`` with ``tr_valid`` high two clocks after the write pulse of the
register block (timing page, Loop filter).

LLR output
----------

The packer collects the LLRs of the demapper in symbol order into beats of
6·LANES LLRs. In each word, the LANES/2 X symbols come first in lane order,
then the LANES/2 Y symbols. Each symbol gives 2, 4 or 6 LLRs in the order of
its label bits as the output page (``units/output.rst``) defines them. A
positive LLR favours bit value 0. One word gives a third of a beat for QPSK,
two thirds for 16QAM and a whole beat for 64QAM.

LLRs leave only while the effective LLR enable (CTRL_EFF.LLR_EN) is set. The
packer restarts empty whenever LLR enable rises, and the first beat after the
rise has TUSER bit 2 set. When LLR enable falls, LLRs stop at a beat
boundary: a partial beat in the packer is dropped and CNT_PARTIAL counts it.

TVALID stays high until TREADY is seen, and TDATA and TUSER are stable while
TVALID is high and TREADY low. Behind the packer is a skid FIFO of four
beats. When it is full, a beat that completes is dropped whole, CNT_OVERFLOW
counts it and IRQ_STATUS.OVERFLOW is set. The sink must hold TREADY high for
at least one clock in three for QPSK, two clocks in three for 16QAM, and
continuously for 64QAM, where the FIFO absorbs TREADY gaps only until it
fills and drains again during input gaps.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Bits not listed
read as zero and ignore writes. The access types are:

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RW
     - Read and write, takes effect at once.
   * - SH
     - Shadow field. Written into the host shadow bank, taken into use by the
       next commit (see the design description, Commit token). Reads return
       the shadow value. A write is refused while a host commit is pending
       or in flight, and accepted during a sequencer bank update.
   * - RO
     - Read only. A write returns PSLVERR and changes nothing.
   * - WO
     - Write only, a command. Reads return zero.
   * - W1C
     - Read, write one to clear.
   * - CNT
     - Saturating 32-bit counter. Any write clears it.
   * - SEQ
     - Host copy of a field that the sequencer owns in automatic mode. The
       host value is kept, and it takes effect in manual mode.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0000
     - ID
     - 31:0
     - ID
     - RO
     - 0x4C444250
     - Block identifier.
   * - 0x0004
     - PARAMS
     - 8:0
     - LANES
     - RO
     - LANES
     - Lanes of this build.
   * -
     -
     - 31:16
     - VERSION
     - RO
     - 0x0001
     - Register map version.
   * - 0x0008
     - CTRL
     - 0
     - AUTO
     - RW
     - 0
     - 1 lets the sequencer run acquisition (automatic mode).
   * -
     -
     - 1
     - LLR_EN
     - SEQ
     - 0
     - LLR output enable.
   * -
     -
     - 2
     - TR_EN
     - SEQ
     - 0
     - Timing loop enable.
   * -
     -
     - 3
     - FOE_EN
     - SEQ
     - 0
     - Frequency loop and derotator enable.
   * -
     -
     - 4
     - CPR_EN
     - SEQ
     - 0
     - Carrier phase recovery enable. When clear the CPR passes symbols
       with phase zero.
   * -
     -
     - 6:5
     - MIMO_MODE
     - SEQ
     - 0
     - 0 taps held, 1 CMA, 2 radius-directed, 3 decision-directed.
   * - 0x000C
     - COMMIT
     - 0
     - COMMIT
     - WO
     - 0
     - Writing 1 requests a commit of the shadow bank.
   * - 0x0010
     - STATUS
     - 0
     - COMMIT_BUSY
     - RO
     - 0
     - A commit is pending or its token has not left the last unit, or a
       sequencer bank update runs (sequencer page).
   * -
     -
     - 1
     - CD_GEN_BUSY
     - RO
     - 0
     - The coefficient generator is writing a CD bank, or the register
       block has started it and waits for its end.
   * -
     -
     - 2
     - CD_BANK_SEL
     - RO
     - 0
     - CD bank in use by the bank multiply. A commit or sequencer bank
       update that writes a bank changes it. A swap made by the token is
       read before COMMIT_BUSY falls. A swap made by ``commit_now`` or by
       the bank update is read from the second clock with COMMIT_BUSY low,
       and a read in the first such clock still shows the old bank.
   * -
     -
     - 3
     - LOS
     - RO
     - 0
     - Loss of signal.
   * -
     -
     - 4
     - LOCKED
     - RO
     - 0
     - Sequencer in LOCKED.
   * -
     -
     - 5
     - STALL
     - RO
     - 0
     - Input stall: no valid word for STALL_CLOCKS clocks.
   * -
     -
     - 11:8
     - SEQ_STATE
     - RO
     - 0
     - Sequencer state (0 IDLE, 1 SIGNAL_DETECT, 2 CD_SCAN, 3 TIMING_LOCK,
       4 CMA, 5 FREQ_ACQ, 6 RADIUS, 7 DD, 8 LOCKED).
   * -
     -
     - 12
     - CAP_BUSY
     - RO
     - 0
     - A capture is running.
   * -
     -
     - 13
     - CAP_DONE
     - RO
     - 0
     - The capture RAM holds a finished capture.
   * - 0x0014
     - IRQ_STATUS
     - 9:0
     - see below
     - W1C
     - 0
     - Sticky status bits.
   * - 0x0018
     - IRQ_ENABLE
     - 9:0
     - see below
     - RW
     - 0
     - Interrupt enables, one per IRQ_STATUS bit.
   * - 0x001C
     - STALL_CLOCKS
     - 15:0
     - CLOCKS
     - RW
     - 1024
     - Clocks without a valid word that make an input stall. Must be larger
       than the pipeline latency in clocks.
   * - 0x0020
     - CTRL_EFF
     - 6:1
     - as CTRL
     - RO
     - 0
     - Values in effect of the sequencer-owned fields: the host's in manual
       mode, the sequencer's in automatic mode. LLR_EN also reads 0 while a
       commit that changes the format is in flight.

IRQ_STATUS and IRQ_ENABLE bits: 0 OVERFLOW (beat dropped at a full FIFO),
1 LOCK_LOST, 2 LOS (loss of signal asserted), 3 CMA_RESTART, 4 CAP_DONE,
5 SLIP (a cycle slip counted), 6 LOCKED (lock reached), 7 PARTIAL (partial beat dropped),
8 COMMIT_DONE (a commit completed), 9 BULK_SAT (a bulk dispersion beyond the
range was saturated at a commit or a sequencer bank update).

Counters
~~~~~~~~

Every counter is of type CNT: it saturates at 2^32-1, and any write with a
strobe set clears it. The increments of a clock are added at the edge that
ends the next clock, and a write takes effect at the edge that ends its
access. A clear and an increment added at the same edge leave the increment
as the new value.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - 0x0080
     - CNT_CLIP_XI
     - Samples of lane XI at -128 or 127 (the word's count is added).
   * - 0x0084
     - CNT_CLIP_XQ
     - The same for lane XQ.
   * - 0x0088
     - CNT_CLIP_YI
     - The same for lane YI.
   * - 0x008C
     - CNT_CLIP_YQ
     - The same for lane YQ.
   * - 0x0090
     - CNT_OVERFLOW
     - Beats dropped at a full output FIFO.
   * - 0x0094
     - CNT_PARTIAL
     - Partial beats dropped when LLR enable fell.
   * - 0x0098
     - CNT_REACQ
     - Reacquisitions.
   * - 0x009C
     - CNT_CMA_RESTART
     - CMA singularity restarts.
   * - 0x00A0
     - CNT_SLIP_X
     - Cycle slips on X (the word's count is added).
   * - 0x00A4
     - CNT_SLIP_Y
     - The same for Y.
   * - 0x00A8
     - CNT_MIMO_DROP
     - MIMO centering shifts that dropped one symbol per polarization.
   * - 0x00AC
     - CNT_MIMO_REPEAT
     - MIMO centering shifts that repeated one symbol per polarization.

Let t be the clock in which the word at which a tap check of the equalizer
acts (MIMO page, Tap checks) is at the MIMO input ports. The check acts in
clock t+1, after the port stage of the unit, the event pulse leaves the unit
in clock t+2, and the register block registers it at its port. A restart or
centering shift is therefore counted in CNT_CMA_RESTART, CNT_MIMO_DROP or
CNT_MIMO_REPEAT, and a restart sets IRQ_STATUS.CMA_RESTART, at the edge that
ends clock t+3, so the registers hold the event from clock t+4.

Sample ingress
~~~~~~~~~~~~~~

Lanes are numbered 0 XI, 1 XQ, 2 YI, 3 YQ. Formats are given on the ingress
page.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0100
     - ING_CTRL
     - 0
     - DC_EN
     - RW
     - 1
     - DC removal on.
   * -
     -
     - 1
     - IQ_EN
     - RW
     - 1
     - IQ gain and phase correction on.
   * -
     -
     - 2
     - IQ_ADAPT
     - RW
     - 0
     - 1 adapts the IQ coefficients by LMS, 0 holds the host values.
   * -
     -
     - 7:4
     - DC_SHIFT
     - RW
     - 10
     - Leak of the DC mean, 2^-DC_SHIFT per word.
   * -
     -
     - 11:8
     - IQ_SHIFT
     - RW
     - 12
     - LMS step of the IQ coefficients, 2^-IQ_SHIFT.
   * -
     -
     - 23:16
     - CLIP_FREEZE
     - RW
     - 4
     - DC and IQ updates freeze for a word with more clipped samples than
       this, over the four lanes.
   * - 0x0104
     - ING_PWR_WIN
     - 3:0
     - LOG2_WORDS
     - RW
     - 6
     - Power window of 2^LOG2_WORDS valid words.
   * - 0x0108
     - ING_LOS
     - 15:0
     - THRESH
     - RW
     - 0x0100
     - Loss of signal when the power of every lane is below THRESH (ING_POWER
       units) ...
   * -
     -
     - 31:16
     - WORDS
     - RW
     - 64
     - ... for WORDS consecutive power windows ending, cleared by the first
       window at or above it.
   * - 0x0110
     - ING_IQ_HOST_X
     - 11:0
     - GAIN
     - RW
     - 2048
     - Host Q gain of X, unsigned, 2048 = 1.0.
   * -
     -
     - 27:16
     - PHASE
     - RW
     - 0
     - Host IQ phase coefficient of X, signed, 2048 = 1.0.
   * - 0x0114
     - ING_IQ_HOST_Y
     - 27:0
     - as X
     - RW
     - as X
     - Host IQ coefficients of Y.
   * - 0x0118
     - ING_IQ_X
     - 27:0
     - as host
     - RO
     - as host
     - IQ coefficients of X in use.
   * - 0x011C
     - ING_IQ_Y
     - 27:0
     - as host
     - RO
     - as host
     - IQ coefficients of Y in use.
   * - 0x0120 + 4·lane
     - ING_POWER
     - 19:0
     - POWER
     - RO
     - 0
     - Mean square of the lane's samples over the last window, in ADC LSB²
       with 4 fraction bits.
   * - 0x0130 + 4·lane
     - ING_DC
     - 15:0
     - DC
     - RO
     - 0
     - DC estimate of the lane, signed, ADC LSB with 8 fraction bits.
   * - 0x0140
     - ING_SKEW_INT
     - 14:0
     - DELAY
     - SH
     - 0
     - Integer delay of each lane, 0 to 7 samples, in bits [2:0], [6:4],
       [10:8], [14:12].
   * - 0x0180 + 4·(8·lane + tap)
     - ING_SKEW_COEF
     - 11:0
     - COEF
     - SH
     - 1024 at tap 3, else 0
     - Fractional-delay FIR coefficient, signed, 1024 = 1.0.

Bulk CD and timing
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0200
     - CD_DISP
     - 15:0
     - DISP
     - SH
     - 0
     - Bulk dispersion to compensate in manual mode, signed, ps/nm. The
       range is ±B with B = ⌊7,500·LANES/256⌋, and a commit saturates a
       value beyond it (``units/cd.rst``, Bulk range). The value is the
       accumulated dispersion D·L of the link, positive for standard fibre.
       SEC_DISP, SCAN_EST, CD_ACTIVE and CD_SECSUM use the same sign.
   * - 0x0204
     - CD_TRIM
     - 4:0
     - TRIM
     - SH
     - 0
     - Delay trim of the response, signed, samples.
   * - 0x0208
     - CD_EDGE
     - 10:0
     - EDGE
     - SH
     - 2·LANES
     - Bins with |k| > EDGE are zeroed (k from -2·LANES to 2·LANES-1).
   * - 0x0210
     - CD_ACTIVE
     - 15:0
     - DISP
     - RO
     - 0
     - Bulk dispersion of the bank in use, signed, ps/nm.
   * - 0x0214
     - CD_SECSUM
     - 15:0
     - DISP
     - RO
     - 0
     - Sum of SEC_DISP over the active sections that are not bypassed.
   * - 0x0220
     - TR_GAIN
     - 4:0
     - KP_SHIFT
     - RW
     - 6
     - Proportional gain 2^-KP_SHIFT.
   * -
     -
     - 12:8
     - KI_SHIFT
     - RW
     - 14
     - Integral gain 2^-KI_SHIFT.
   * - 0x0224
     - TR_PHASE
     - 15:0
     - PHASE
     - RW
     - 0
     - Reads ``tr_phase``. A write loads the phase and clears the loop
       integrator.
   * - 0x0228
     - TR_ERR
     - 15:0
     - ERR
     - RO
     - 0
     - Last timing detector output, signed, timing page format.
   * - 0x0240
     - SCAN_CTRL
     - 0
     - START
     - WO
     - 0
     - Starts a blind CD scan in manual mode. Ignored in automatic mode.
   * -
     -
     - 11:8
     - LOG2_BLOCKS
     - RW
     - 7
     - Blocks accumulated per coarse candidate, 2^LOG2_BLOCKS. The fine
       pass accumulates 2^(LOG2_BLOCKS + 4) blocks (scan page).
   * - 0x0244
     - SCAN_STEP
     - 15:0
     - COARSE
     - RW
     - 150
     - Coarse step, ps/nm.
   * -
     -
     - 31:16
     - FINE
     - RW
     - 25
     - Fine step, ps/nm.
   * - 0x0248
     - SCAN_EST
     - 15:0
     - EST
     - SEQ
     - 0
     - Link dispersion estimate, signed, ps/nm. In automatic mode the bulk
       dispersion of every commit is SCAN_EST minus the sum of SEC_DISP over
       the sections being committed that are not bypassed, saturated to ±B.
       A scan started by the host writes its estimate into the host value.
   * - 0x024C
     - SCAN_COST
     - 31:0
     - COST
     - RO
     - 0
     - Cost of the scan winner.

Back-propagation sections
~~~~~~~~~~~~~~~~~~~~~~~~~

Section s (0 to 5, section 0 first after the bulk filter) has its registers
at 0x0400 + 0x80·s. Formats are given on the back-propagation page.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x00
     - SEC_CTRL
     - 0
     - BYPASS
     - SH
     - 1
     - Section passes its input through a matched delay.
   * -
     -
     - 1
     - TAYLOR2
     - SH
     - 0
     - 1 second-order, 0 first-order Taylor rotation.
   * -
     -
     - 2
     - SMOOTH_EN
     - SH
     - 0
     - Power smoothing FIR on.
   * -
     -
     - 12:8
     - TAPS
     - SH
     - 25
     - Dispersion FIR taps, odd, 5 to 25. Other values are taken as the
       nearest odd value in range above them, so 4 and 0 give 5 and 26 and
       over give 25.
   * - 0x04
     - SEC_DISP
     - 15:0
     - DISP
     - SH
     - 0
     - Dispersion of the section FIR, signed, ps/nm. Used only for the
       section sum.
   * - 0x08
     - SEC_GAMMA
     - 15:0
     - GAMMA
     - SH
     - 0
     - Nonlinear coefficient, unsigned.
   * - 0x0C
     - SEC_SMOOTH
     - 9:0
     - C0
     - SH
     - 512
     - Centre smoothing coefficient, unsigned, 512 = 1.0.
   * -
     -
     - 19:10
     - C1
     - SH
     - 0
     - Coefficient at ±1 sample.
   * -
     -
     - 29:20
     - C2
     - SH
     - 0
     - Coefficient at ±2 samples.
   * - 0x40 + 4·j
     - SEC_COEF
     - 9:0
     - RE
     - SH
     - 256 for j = 0, else 0
     - Real part of FIR tap ±j (j = 0 to 12), signed, 256 = 1.0.
   * -
     -
     - 25:16
     - IM
     - SH
     - 0
     - Imaginary part.

MIMO equalizer
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0800
     - MIMO_CTRL
     - 3:0
     - MU_SHIFT
     - RW
     - 10
     - Adaptation step 2^-MU_SHIFT.
   * -
     -
     - 8
     - INIT
     - WO
     - 0
     - Writing 1 loads the taps (centre spike or host image) at the next
       valid word.
   * -
     -
     - 9
     - INIT_SPIKE
     - RW
     - 1
     - 1 loads a centre spike on XX and YY, 0 loads the host tap image.
   * - 0x0804
     - MIMO_TAPS
     - 3:0
     - TAPS
     - SH
     - 15
     - Taps per filter, odd, 7 to 15, taken as SEC_CTRL.TAPS is.
   * - 0x0808
     - MIMO_CMA_R2
     - 19:0
     - R2
     - RW
     - 524288
     - CMA radius squared, output LSB².
   * - 0x080C
     - MIMO_SING
     - 15:0
     - THRESH
     - RW
     - 4096
     - CMA singularity threshold on |det|² over the product of the row
       energies, in units of 2^-16, applied at each of the three test
       frequencies of the equalizer. 0 turns the check off.
   * - 0x0810
     - MIMO_TAP_SEL
     - 1:0
     - FILTER
     - RW
     - 0
     - 0 XX, 1 XY, 2 YX, 3 YY.
   * -
     -
     - 11:8
     - TAP
     - RW
     - 0
     - Tap index, 0 to 14.
   * - 0x0814
     - MIMO_TAP_DATA
     - 15:0
     - RE
     - RW
     - 0
     - A write sets the host tap image entry selected by MIMO_TAP_SEL. A
       read returns the selected tap in use.
   * -
     -
     - 31:16
     - IM
     - RW
     - 0
     - Imaginary part.
   * - 0x0818
     - MIMO_CENTRE
     - 7:0
     - THRESH
     - RW
     - 16
     - Tap centering threshold on the offset of the centre of gravity of
       the tap energy, in units of 1/8 tap.
   * -
     -
     - 8
     - EN
     - RW
     - 1
     - Tap centering on in CMA and radius-directed modes.

Frequency offset and carrier phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0900
     - FOE_CTRL
     - 3:0
     - LOG2_AVG
     - RW
     - 4
     - Estimator average over 2^LOG2_AVG valid words.
   * -
     -
     - 11:8
     - GAIN_SHIFT
     - RW
     - 4
     - Tracking gain 2^-GAIN_SHIFT.
   * -
     -
     - 16
     - ACQ
     - RW
     - 1
     - 1 sets the frequency from each estimate (open loop), 0 tracks. In
       automatic mode the sequencer's value is used instead (sequencer
       page, Effective fields).
   * -
     -
     - 17
     - TRACK
     - RW
     - 0
     - 1 freezes the estimator and lets the decision-aided loop follow the
       CPR's phase increments. In automatic mode the sequencer's value is
       used instead.
   * -
     -
     - 18
     - FREEZE
     - RW
     - 0
     - 1 holds the frequency in manual mode, where only a FOE_FREQ write
       changes it. No effect in automatic mode.
   * - 0x0904
     - FOE_FREQ
     - 23:0
     - FREQ
     - RW
     - 0
     - NCO phase step per symbol, signed, in 2^-24 turn. A write loads it
       at the next valid word.
   * - 0x0908
     - FOE_EST
     - 23:0
     - EST
     - RO
     - 0
     - Last frequency estimate, same units.
   * - 0x090C
     - FOE_TRACK
     - 7:0
     - GAIN
     - RW
     - 32
     - Gain of the decision-aided loop, GAIN/8192 of the measured residual
       per word, 0 to 96. A write of a larger value stores 96.
   * - 0x0910
     - FOE_TRACK_SUM
     - 27:0
     - SUM
     - RO
     - 0
     - Sum of the corrections the decision-aided loop has applied since
       the frequency was last set by a write or the estimator, signed, in
       2^-28 turn per symbol.
   * - 0x0A00
     - CPR_WIN
     - 2:0
     - M1
     - SH
     - 7
     - Window of 8·(M1+1) symbols, capped at LANES symbols.
   * - 0x0A04
     - CPR_SLIP
     - 15:0
     - THRESH
     - RW
     - 0x1C00
     - Slip threshold, 2^-16 turn. A group whose first-pass phase step
       from the group before it is at least THRESH in magnitude counts as
       a cycle slip (see the CPR page).
   * - 0x0A08
     - CPR_PHASE_X
     - 15:0
     - PHASE
     - RO
     - 0
     - Carried phase of X, 2^-16 turn.
   * - 0x0A0C
     - CPR_PHASE_Y
     - 15:0
     - PHASE
     - RO
     - 0
     - Carried phase of Y.

Demapper and output
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0B00
     - FORMAT
     - 1:0
     - FORMAT
     - SH
     - 0
     - 0 QPSK, 1 16QAM, 2 64QAM. A write of 3 returns PSLVERR and is not
       stored.
   * - 0x0B04
     - LLR_SCALE
     - 11:0
     - SCALE
     - SH
     - 256
     - LLR scale, unsigned, 256 = 1.0.

Performance monitor
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0C00
     - PMON_CTRL
     - 4:0
     - LOG2_SYMBOLS
     - RW
     - 12
     - Window of 2^LOG2_SYMBOLS symbols per polarization, taken in the
       range log2(LANES/2) to 24. A write restarts the window.
   * - 0x0C04
     - PMON_SIG_X
     - 31:0
     - SUM
     - RO
     - 0
     - Sum of |â|² over the last window of X, divided by the symbols
       counted, output LSB² with 8 fraction bits. A read also holds the
       PMON_ERR_X value of the same window.
   * - 0x0C08
     - PMON_ERR_X
     - 31:0
     - SUM
     - RO
     - 0
     - Sum of |z − â|² of the window held by the last PMON_SIG_X read, in
       the same units.
   * - 0x0C0C
     - PMON_SIG_Y
     - 31:0
     - SUM
     - RO
     - 0
     - As PMON_SIG_X for Y.
   * - 0x0C10
     - PMON_ERR_Y
     - 31:0
     - SUM
     - RO
     - 0
     - As PMON_ERR_X for Y, held by the last PMON_SIG_Y read.
   * - 0x0C14
     - PMON_SNR_MIN
     - 15:0
     - RATIO
     - RW
     - 1024
     - Lock is lost when SIG·256 < ERR·RATIO on either polarization at a
       window end (RATIO is the SNR with 8 fraction bits).
   * - 0x0C18
     - PMON_SCAN_EST
     - 15:0
     - EST
     - RO
     - 0
     - Scan estimate in effect, signed, ps/nm: the sequencer's in automatic
       mode, the host SCAN_EST in manual mode.

The windows, the decisions, the read order of a pair and the SNR-low flag
are specified on the performance monitor page (``units/pmon.rst``).

Sequencer
~~~~~~~~~

Timeouts count valid words in the state.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Type
     - Reset
     - Description
   * - 0x0D00
     - SEQ_TO_SIGNAL
     - 15:0
     - RW
     - 512
     - SIGNAL_DETECT timeout.
   * - 0x0D04
     - SEQ_TO_SCAN
     - 15:0
     - RW
     - 9000
     - CD_SCAN timeout.
   * - 0x0D08
     - SEQ_TO_TIMING
     - 15:0
     - RW
     - 6000
     - TIMING_LOCK timeout.
   * - 0x0D0C
     - SEQ_TO_CMA
     - 15:0
     - RW
     - 10000
     - CMA timeout.
   * - 0x0D10
     - SEQ_TO_FREQ
     - 15:0
     - RW
     - 2000
     - FREQ_ACQ timeout.
   * - 0x0D14
     - SEQ_TO_RADIUS
     - 15:0
     - RW
     - 5000
     - RADIUS timeout.
   * - 0x0D18
     - SEQ_TO_DD
     - 15:0
     - RW
     - 5000
     - DD timeout.
   * - 0x0D1C
     - SEQ_SLIP_MAX
     - 15:0
     - RW
     - 16
     - Slips per 65,536 valid words that count as lock lost.
   * - 0x0D20
     - SEQ_TR_ERR_MAX
     - 15:0
     - RW
     - 0x2000
     - Timing error magnitude that counts as lock lost.

Capture
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0E00
     - CAP_CTRL
     - 0
     - START
     - WO
     - 0
     - Starts a capture with the TAP, POL and TRIG of the same write. A
       START during a capture abandons it and starts anew. A START within
       18 clocks of a change of TAP or POL is held until the tap chain has
       settled (``units/capture.rst``, Settling).
   * -
     -
     - 4:1
     - TAP
     - RW
     - 0
     - 0 ingress out, 1 bulk CD out, 2 to 7 section 0 to 5 out, 8 MIMO out,
       9 FOE out, 10 CPR out, 11 LLR out (demapper), 12 ingress in (ADC).
       13 to 15 are reserved and capture zeros.
   * -
     -
     - 5
     - POL
     - RW
     - 0
     - 0 X, 1 Y.
   * -
     -
     - 11:8
     - TRIG
     - RW
     - 0
     - 0 captures at once. Otherwise the capture is armed and starts on the
       first enabled event: loss of signal (bit 8), lock loss (bit 9), CMA
       restart (bit 10), cycle slip on either polarization (bit 11).
   * - 0x0E04
     - CAP_STATUS
     - 1:0
     - BUSY, DONE
     - RO
     - 0
     - Bit 0 busy (armed, running, or a START held for settling), bit 1
       done (the RAM holds a finished capture).
   * - 0x0E08
     - CAP_ADDR
     - 5:0
     - WORD
     - RW
     - 0
     - Captured word to read, 0 the first.
   * -
     -
     - 23:8
     - LANE
     - RW
     - 0
     - Entry of that word.
   * - 0x0E0C
     - CAP_DATA
     - 23:0
     - DATA
     - RO
     - 0
     - I in [11:0] and Q in [23:12], sign-extended to 12 bits, or four LLRs
       in [19:0] at the LLR tap. Zero for an entry the word does not have
       and while no capture is held.

The performance monitor is specified on its own page (``units/pmon.rst``)
and the capture buffer on its page (``units/capture.rst``), which gives the
boundary of each tap, the timing of START and of the events, and the
read-out latency. The sequencer is specified on its
own page (``units/seq.rst``) and the blind CD scan on the scan page
(``units/scan.rst``).

Access rules
------------

PSLVERR is returned, and nothing is written, for:

- an address outside the map;
- a write to an RO field's register;
- a shadow write while a host commit is pending or in flight;
- a COMMIT while COMMIT_BUSY is set;
- a COMMIT that changes FORMAT while CTRL_EFF.LLR_EN is set;
- a write of 3 to FORMAT;
- a read of CAP_DATA while a capture is running;
- a CAP_CTRL write that changes TAP or POL while CAP_STATUS.BUSY is set.

Where requests meet on one register or resource, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - COMMIT while COMMIT_BUSY
     - PSLVERR, the request is dropped.
   * - Shadow write while a host commit is pending or in flight
     - PSLVERR, the shadow is unchanged.
   * - Shadow write during a sequencer bank update
     - The shadow is written. The bank update and the timing correction
       keep the active values, and the next host commit takes the edit.
   * - Bulk dispersion change while the generator runs (automatic mode, a
       new SCAN_EST)
     - The generator restarts with the new value, and the token waits for
       the bank.
   * - COMMIT that changes FORMAT while LLRs are enabled
     - PSLVERR, the request is dropped.
   * - LLR enable rising while a commit that changes FORMAT is in flight
     - CTRL_EFF.LLR_EN stays low until the token has left the last unit, so
       no LLR of the old format is sent under the new one.
   * - Counter clear in the clock of an increment
     - The counter holds the increment.
   * - IRQ_STATUS write of one in the clock a new event sets the bit
     - The bit stays set.
   * - Read of CAP_DATA during a capture
     - PSLVERR, read data zero.
   * - Read of CAP_DATA with DONE set, before the read-out of the last
       CAP_ADDR write is ready
     - PREADY is held low until it is ready, at most L+1 clocks
       (``units/capture.rst``, Read-out).
   * - START during a capture, same TAP and POL
     - The capture in progress is abandoned without CAP_DONE, and a new
       one starts with the TRIG of the new write.
   * - CAP_CTRL write during a capture that changes TAP or POL
     - PSLVERR, the write is dropped and the capture continues.
   * - CAP_CTRL write without START during a capture, same TAP and POL
     - TRIG is stored and takes effect at the next START.
   * - START within 18 clocks of a change of TAP or POL, or of reset
     - BUSY is set, and the capture is held until the tap chain has settled.
   * - START in the clock a capture completes
     - The START wins, DONE stays clear and no CAP_DONE event is raised.
   * - Host write of a SEQ field in automatic mode
     - The host value is stored and read back, and the sequencer's value
       stays in effect until AUTO is cleared.
   * - TR_PHASE write in the clock of a loop update
     - The write wins.
   * - FOE_FREQ write in the clock of a tracking update
     - The write wins. The decision-aided loop drops its corrections in
       the update of that word and of the next D_FT valid words
       (``units/foe.rst``).
   * - PMON_SIG_X or PMON_SIG_Y read in the clock before the monitor sums
       load
     - The read returns the old signal sum and holds the old error sum.
   * - PMON_SNR_MIN write in the clock the monitor sums load
     - The new RATIO is first used at the next window end.
   * - MIMO_TAP_DATA write while the taps adapt
     - Only the host image changes, and the taps change at INIT.
   * - COMMIT while the input is stalled
     - The commit completes through ``commit_now`` once any CD bank is
       written and no earlier than clock 9 of the commit
       (``units/common.rst``, Token placement and input stall), so
       COMMIT_BUSY always ends.
   * - Access in the first clock after reset
     - Completes normally with the reset values.
   * - Any other pair of APB writes and hardware updates to different
       fields
     - The order is free.

Commit
------

A COMMIT is accepted when COMMIT_BUSY is clear and the rules above allow it.
COMMIT_BUSY rises in the clock after the accepting write. If the bulk
dispersion to commit differs from the active one, the coefficient generator
writes the inactive bank first (CD_GEN_BUSY). The token is then placed on the
next valid even word at the ingress input, travels with the data, and
COMMIT_BUSY falls two clocks after the token leaves the packer, or after
``commit_now`` when the input is stalled. IRQ_STATUS.COMMIT_DONE is set at
the same time.
