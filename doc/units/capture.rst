Capture buffer
==============

The capture buffer (``ldb_capture``) records 64 valid words of one
polarization at a chosen unit boundary into a RAM of 64 rows, one row per
word, and lets the host read them back by word and lane over APB. A capture
starts at once or waits for an event. The registers are CAP_CTRL, CAP_STATUS,
CAP_ADDR and CAP_DATA (interface specification, Capture).

Taps
----

CAP_CTRL.TAP selects the boundary and CAP_CTRL.POL the polarization (0 X,
1 Y). A boundary is named by the signals it has in ``ldb_top``. A word "on
the boundary in clock c" is a word with the boundary's valid high in clock c.

.. list-table::
   :header-rows: 1

   * - TAP
     - Boundary
     - Words (X, Y) and valid
     - Entries per word
     - Width
   * - 12
     - Ingress input (ADC)
     - ``adc_xi`` and ``adc_xq``, ``adc_yi`` and ``adc_yq``, ``adc_valid``
     - LANES samples
     - 8
   * - 0
     - Ingress output
     - ``ing_x_out``, ``ing_y_out``, ``ing_valid_out``
     - LANES samples
     - 10
   * - 1
     - Bulk CD output
     - ``cdb_x_out``, ``cdb_y_out``, ``cdb_valid_out``
     - LANES samples
     - 10
   * - 2 + s
     - Output of section s (0 to 5, section 5 is the chain output)
     - ``sec_x_out``, ``sec_y_out``, ``sec_valid_out`` of section s in
       ``ldb_dbp_chain``
     - LANES samples
     - 10
   * - 8
     - MIMO output
     - ``mimo_x_out``, ``mimo_y_out``, ``mimo_valid_out``
     - LANES/2 symbols
     - 12
   * - 9
     - FOE output
     - ``foe_x_out``, ``foe_y_out``, ``foe_valid_out``
     - LANES/2 symbols
     - 12
   * - 10
     - CPR output
     - ``cpr_x_out``, ``cpr_y_out``, ``cpr_valid_out``
     - LANES/2 symbols
     - 12
   * - 11
     - Demapper output
     - ``dmp_llr_out`` with ``dmp_format_out``, ``dmp_valid_out``
     - B·LANES/8 lanes of four LLRs
     - 5 per LLR
   * - 13 to 15
     - Reserved
     - zero words, ``adc_valid``
     - none
     -

Samples before the MIMO are at two samples per symbol and symbols after it
at one. A bypassed section still has an output (its matched delay), so every
section tap works with any bypass setting.

Entry format
------------

A row holds LANES entries of 24 bits, entry l in bits ``[24*l +: 24]``.
CAP_DATA returns one entry. For every tap but the demapper output, entry l
holds sample or symbol l of the word, I in bits [11:0] and Q in bits [23:12].
The ADC input takes I from ``adc_xi`` (or ``adc_yi``) and Q from ``adc_xq``
(or ``adc_yq``), lane l at ``[8*l +: 8]``. The word buses take I and Q of
lane l from ``[2*W*l +: W]`` and ``[2*W*l+W +: W]``. No boundary is wider
than 12 bits, so every value is kept exactly.

.. list-table::
   :header-rows: 1

   * - Boundary width
     - To 12 bits
   * - 8 (ADC input)
     - Sign-extended, bits [11:8] copy bit 7
   * - 10 (ingress, bulk CD and section outputs)
     - Sign-extended, bits [11:10] copy bit 9
   * - 12 (MIMO, FOE and CPR outputs)
     - Taken as they are

Entries that the word does not have are zero: entries LANES/2 and above at
the MIMO, FOE and CPR outputs, and every entry of a reserved tap.

At the demapper output a word holds B LLRs per symbol (B is 2, 4 or 6 for
QPSK, 16QAM and 64QAM, from ``dmp_format_out`` of the word). The LLRs of the
selected polarization are numbered i = B·s + k, with s the symbol of that
polarization (0 to LANES/2−1) and k the bit within the symbol, as on the
output page. Entry l holds LLRs 4·l to 4·l+3 in bits ``[5*j +: 5]`` for
LLR 4·l + j, as the 5-bit values of the demapper, and bits [23:20] are zero.
Entries B·LANES/8 and above are zero, so a 64QAM word fills 3·LANES/4
entries and a QPSK word LANES/4.

Tap chain
---------

Every boundary has its own tap (``ldb_capture_tap``, and
``ldb_capture_llr`` at the demapper output). The tap gates the X and Y words
and the valid of its boundary with its own decoded enables, ORs the gated
word into the capture bus coming from the tap before it, and registers the
result. The taps are chained in the order of the table below, from the ADC
input to the demapper output, and the last tap feeds the input register of
``ldb_capture``. One bus of ``24*LANES`` bits and one valid bit therefore
reach the capture RAM, and only the selected tap drives them.

The delay D is the number of clocks from a word on its boundary to the write
of that word into the RAM. A word on the boundary in clock c is written in
clock c+D, whatever the tap, gaps and settings. The longest delay is 14
clocks (ADC input) and the shortest 3 (CPR output).

.. list-table::
   :header-rows: 1

   * - TAP
     - Boundary
     - D (clocks)
   * - 12
     - Ingress input (ADC)
     - 14
   * - 0
     - Ingress output
     - 13
   * - 1
     - Bulk CD output
     - 12
   * - 2 to 7
     - Output of section s (TAP 2 + s)
     - 11 − s
   * - 8
     - MIMO output
     - 5
   * - 9
     - FOE output
     - 4
   * - 10
     - CPR output
     - 3
   * - 11
     - Demapper output
     - 4
   * - 13 to 15
     - Reserved (zero words at the valids of the ADC input)
     - 14

The enables follow the stored CAP_CTRL.TAP and CAP_CTRL.POL at all times,
not only during a capture. After a change, words of the old tap are still on
the bus for up to the longest delay, so a capture must wait until they have
left it.

Settling
--------

A change is a CAP_CTRL write, with or without START, whose TAP or POL differs
from the stored value. Let w be the clock of the access phase of the last
change. The tap chain is settled from clock w+18 (CAP_SETTLE, the longest
delay of 14 clocks and the 4 clocks the decoded enables take to reach the
taps). Reset counts as a change whose access phase is the first clock after
reset, so a START in that clock is held for 18 clocks. A write of the same
TAP and POL is not a change, and neither is a write with PSTRB[0] clear,
since TAP and POL sit in byte 0.

A change is accepted only while BUSY is clear. A CAP_CTRL write that would
change TAP or POL while BUSY is set (armed, running, or a START held for
settling) returns PSLVERR and nothing of it is written, neither START, TAP,
POL nor TRIG. The capture in progress continues.

A START that comes before the chain is settled is held until it is. BUSY is
set and DONE cleared from the clock after the START as usual, and the
capture then behaves as if it had been started in clock w+18.

Starting a capture
------------------

A write of CAP_CTRL with START set starts a capture with the TAP, POL and
TRIG of the same write. Let s be the clock of the access phase of that
write, and r the later of s and the first settled clock (r = max(s, w+18)).
BUSY is set and DONE cleared from clock s+1.

With TRIG zero the capture takes the first valid word on the boundary in
clock r+2 or later. With TRIG bits set the capture is armed and fires on the
first enabled event in clock r+1 or later. An event in clock e makes the
first valid word on the boundary in clock e+2 or later the first captured
word. Events during the capture are ignored, and a capture that is armed
stays armed until its event or a new START. On a settled chain r = s.

Completion and interrupt
------------------------

Let c be the clock of the 64th captured word on the boundary and D the delay
of its tap. BUSY is cleared and DONE set in clock c+D+1.
IRQ_STATUS.CAP_DONE is set one clock later, in clock c+D+2, because the
register block samples the event at its port, and ``irq`` rises in clock
c+D+3 if IRQ_ENABLE bit 4 is set. STATUS.CAP_BUSY and STATUS.CAP_DONE read
the same bits as CAP_STATUS. DONE stays set until the next START or reset,
and reading the buffer does not clear it.

Read-out
--------

CAP_ADDR selects a row (WORD) and an entry of it (LANE). CAP_DATA returns
that entry while DONE is set. While neither BUSY nor DONE is set (after
reset) it reads zero, and an entry with LANE at or above LANES reads zero.
A read of CAP_DATA while BUSY is set, armed or running, returns PSLVERR and
zero.

The read-out is pipelined. With L the number of 4:1 select levels over the
entries, ⌈log4 LANES⌉ (2, 3 and 4 at LANES = 16, 64 and 256), CAP_DATA holds
the selected entry from clock t+2+L, where t is the last clock of the
access of the last CAP_ADDR write (the clock of ``cap_addr_wr``), and from
clock d+1+L, where d is the clock in which DONE is first read as set. A
CAP_DATA read whose access phase comes earlier is held with PREADY low and
completes two clocks after that clock, because the register block samples
the ready flag at its port and answers from a register. A read right after a
CAP_ADDR write therefore waits L + 2 clocks, and every other access has the
two wait states of the register block.

Requests during a capture
-------------------------

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
   * - START while BUSY (armed, running or held), same TAP and POL
     - The capture in progress is abandoned and a new one starts with the
       TRIG of the new write, timed from it as from idle. No CAP_DONE
       event is raised for the abandoned capture, and its rows are
       overwritten by the new one.
   * - CAP_CTRL write while BUSY that changes TAP or POL, with or without
       START
     - PSLVERR. Nothing is written and the capture in progress continues.
   * - START while DONE
     - DONE is cleared and the buffer is captured again.
   * - CAP_CTRL write without START while BUSY, same TAP and POL
     - TRIG is stored and read back, and takes effect at the next START.
       The capture in progress keeps the TRIG of its own START.
   * - START before the chain is settled
     - Held until the chain is settled, with BUSY set (Settling).
   * - CAP_ADDR write while BUSY
     - Stored. It selects the entry read once DONE is set.
   * - Read of CAP_DATA while BUSY
     - PSLVERR, read data zero.
   * - START and the 64th word's completion in one clock
     - The START wins: DONE stays clear and no CAP_DONE event is raised.

Reset
-----

Reset clears BUSY, DONE, the armed state, a held START and the in-flight
writes, and no CAP_DONE event is raised for a capture cut by reset. The
chain settles again after reset (Settling). The registers of the tap
chain (the enable copies, the OR stages and their valid) are not reset,
because they only carry the enables of the capture unit, which are reset,
and they hold the words of the chosen tap by the time the chain is settled.
This keeps them off the reset tree. The RAM is not reset,
and CAP_DATA reads zero until a capture completes. The stored TAP, POL,
TRIG and CAP_ADDR return to zero with the register block.

Structure
---------

The capture unit decodes the stored TAP and POL into three enables per tap
(X word, Y word and valid) and registers them. Each tap takes its enables
through its own ``ldb_fanout`` tree of two levels, so no register drives
more than 32 gates. A tap widens its words to rows next to its source (sign
extension and zero entries are wiring), ANDs each row with its enable, ORs
the two polarizations and the incoming bus, and registers the sum. Every
boundary word thus leaves its unit register and passes one AND-OR level
before the tap register. For a reserved code only the valid enable of the
ADC tap is set, so zero words are taken at the ADC valids. The section taps
sit in ``ldb_dbp_chain``, which takes the bus from the bulk CD tap and
returns it after section 5, and the other taps are placed in ``ldb_top``.

The demapper tap needs the format of each word to find the Y LLRs, so it
runs the format and the enables through a fan-out tree of two levels and
delays the word by two registers to match. The first level copies them as
they arrive and the second decodes them into the selects, so no logic sits
between the ports and a register. It then picks the
polarization and, for Y, the offset B·LANES/2 of its LLRs, and ORs the bus
from the CPR tap in its last register.

The control counts in the time of the RAM. A START or an event opens the
capture window at the tap as before, and the opening is delayed by the D of
the tap before it reaches the RAM side. There the valid bit of the bus marks
the words to write, the count gives the row, and the 64th write ends the
capture. The events are registered once before they arm the capture. The
slip counts are registered as ORs of three bits each, and these are joined
after the register, so the slip event keeps the clock of the others.

The RAM is one ``ldb_ram_sp`` of 64 words of ``24*LANES`` bits. It is
written during a capture. With DONE set it is read at CAP_ADDR.WORD until the
read-out is ready, and then left idle until the next CAP_ADDR write, since
the wrapper holds its last read word. The lane select is L registered levels of 4:1 over the entries, padded
with zeros to a power of four, and the last level zeroes the entry when the
lane is out of range or no capture is held. CAP_DATA and the ready flag
leave registers.

.. list-table::
   :header-rows: 1

   * - LANES
     - Row (bits)
     - Macros (fakeram7_64x256)
     - Bits left unused
   * - 16
     - 384
     - 2
     - 128 per row
   * - 64
     - 1,536
     - 6
     - none
   * - 256
     - 6,144
     - 24 side by side
     - none

At LANES = 256 the buffer is 64 × 6,144 bits, 24 columns of 64 × 256 macros
with one shared address and enable.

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
     - Clock and synchronized active-low reset.
   * - ``cap_start``
     - in
     - 1
     - START write pulse.
   * - ``cfg_cap_ctrl_tap``, ``cfg_cap_ctrl_pol``, ``cfg_cap_ctrl_trig``
     - in
     - 4, 1, 4
     - Stored CAP_CTRL fields.
   * - ``cfg_cap_addr_word``, ``cfg_cap_addr_lane``
     - in
     - 6, 16
     - Stored CAP_ADDR fields.
   * - ``st_los``, ``ev_lock_lost``, ``inc_cma_restart``, ``inc_slip_x``,
       ``inc_slip_y``
     - in
     - 1, 1, 1, 9, 9
     - Trigger events.
   * - ``cap_bus``, ``cap_bus_valid``
     - in
     - ``24*LANES``, 1
     - Capture bus and its valid from the demapper tap.
   * - ``cap_tap_en``
     - out
     - 39
     - Decoded enables, tap k at ``[3*k +: 3]`` (bit 0 X word, bit 1 Y word,
       bit 2 valid), k in chain order from 0 (ADC input) to 12 (demapper
       output).
   * - ``st_cap_busy``, ``st_cap_done``
     - out
     - 1
     - BUSY and DONE.
   * - ``st_cap_data``
     - out
     - 24
     - CAP_DATA.
   * - ``st_cap_ready``
     - out
     - 1
     - CAP_DATA holds the entry of the current CAP_ADDR. The register
       block holds PREADY low on a CAP_DATA read with DONE set until it is
       high.
   * - ``ev_cap_done``
     - out
     - 1
     - Completion pulse to IRQ_STATUS.CAP_DONE, high in clock c+D. BUSY
       and DONE change at the end of that clock, and the status bit one
       clock later.

The taps have the ports below. ``ldb_dbp_chain`` has the bus ports
``dbp_cap_in``, ``dbp_cap_valid_in``, ``dbp_cap_out`` and
``dbp_cap_valid_out`` and the enables of its six taps, ``dbp_cap_en``
(18 bits, section s at ``[3*s +: 3]``), in place of full-width section
outputs.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cap_x``, ``cap_y``
     - in
     - ``2*SAMPLE_W*ENTRIES``
     - Boundary words in the layout of the word buses, lane l at
       ``[2*SAMPLE_W*l +: 2*SAMPLE_W]`` with I in the lower half. The ADC
       tap takes lane l of ``adc_xi`` and ``adc_xq`` (or ``adc_yi`` and
       ``adc_yq``) as such a pair. ``ldb_capture_llr`` has ``cap_llr`` and
       ``cap_llr_format`` instead.
   * - ``cap_valid``
     - in
     - 1
     - Boundary valid.
   * - ``cap_en``
     - in
     - 3
     - The three enables of this tap from ``cap_tap_en``.
   * - ``cap_bus_in``, ``cap_valid_in``
     - in
     - ``24*LANES``, 1
     - Bus from the tap before, zero at the ADC tap.
   * - ``cap_bus_out``, ``cap_valid_out``
     - out
     - ``24*LANES``, 1
     - Registered bus to the next tap.

Synthesis
---------

Synthesis at the slow corner with the constraints of the other units gives
the figures below. The capture unit holds the control, the RAM and the
read-out, and its input is the bus of the last tap. Its worst path at every
width runs from ``cap_start`` to ``ev_cap_done``, a path through the unit
between two port budgets.

.. list-table::
   :header-rows: 1

   * - Module
     - LANES
     - Cells
     - Registers
     - Area (µm², macros included)
     - Port bits
     - Worst slack (ps)
     - Measured by
   * - ``ldb_capture``
     - 16
     - 1,586
     - 632
     - 3,307
     - 508
     - +1,068
     - ``make synth UNIT=ldb_capture LANES=16``
   * - ``ldb_capture``
     - 64
     - 5,160
     - 2,173
     - 9,985
     - 1,660
     - +978
     - ``make synth UNIT=ldb_capture LANES=64``
   * - ``ldb_capture``
     - 256
     - 19,430
     - 8,325
     - 39,730
     - 6,268
     - +1,052
     - ``make synth UNIT=ldb_capture LANES=256``
   * - ``ldb_capture_tap``
     - 16
     - 1,236
     - 409
     - 194
     - 1,416
     - +1,400
     - ``make synth UNIT=ldb_capture_tap LANES=16``
   * - ``ldb_capture_tap``
     - 256
     - 19,612
     - 6,477
     - 3,067
     - 22,536
     - +1,317
     - ``make synth UNIT=ldb_capture_tap LANES=256``
   * - ``ldb_capture_llr``
     - 16
     - 3,080
     - 1,397
     - 546
     - 1,258
     - +1,361
     - ``make synth UNIT=ldb_capture_llr LANES=16``
   * - ``ldb_capture_llr``
     - 256
     - 48,356
     - 22,013
     - 8,575
     - 19,978
     - +1,272
     - ``make synth UNIT=ldb_capture_llr LANES=256``

The tap rows are for a section tap (10-bit samples). The macros take 3,035,
9,104 and 36,418 µm² of the capture unit at 16, 64 and 256 lanes.

Tests
-----

``capture`` (LANES = 16) and ``capture_l64`` drive ``ldb_capture`` with its
tap chain built around it (the 12 boundary taps and ``ldb_capture_llr``),
with random words and independent random valids on every boundary, random
LLR formats and random events, and compare it in every clock with a golden
model of this page written in the testbench (``dv/capture/capture_model.svh``).
The model checks BUSY, DONE and ``ev_cap_done`` in every clock and CAP_DATA
while no capture is held. After each capture every entry is read back (or four
lanes of every word, for the second polarization at 64 lanes), and each
read checks that the read-out is not ready for L clocks and then returns the
model's entry. ``capture_top`` and ``capture_top_l64`` run the same model
inside ``ldb_top`` at LANES = 16 and 64, on the boundary nets of the top and
the section instances, with every access over APB. The checker ``ldb_capture_chk`` is bound in both.

.. list-table::
   :header-rows: 1

   * - Part
     - Checked in
   * - Every TAP code and both polarizations, 30 % to 100 % valid words
     - ``capture``, ``capture_l64``, ``capture_top`` and ``capture_top_l64``
       (codes 0 to 12, one polarization each)
   * - Each TRIG bit alone and together, with other events around
     - ``capture``, ``capture_l64``, ``capture_top`` (forced on the event
       nets, with IRQ_STATUS)
   * - An event in the START clock ignored, one in the next clock taken
     - ``capture``, ``capture_l64``
   * - START while running, while armed and in the clock of completion
     - ``capture``, ``capture_l64``, ``capture_top`` (while running)
   * - A change of TAP or POL refused while running (PSLVERR)
     - ``capture_top``
   * - TRIG written without START during a capture
     - ``capture``, ``capture_l64``
   * - Reset while running and while armed
     - ``capture``, ``capture_l64``, ``capture_top`` (while running)
   * - CAP_DATA read during a capture (PSLVERR, zero), wait states after a
       CAP_ADDR write, CAP_DONE interrupt and its clear
     - ``capture_top``
   * - Read-out latency after DONE and after CAP_ADDR, lanes out of range
     - ``capture``, ``capture_l64``, ``capture_top``

The ``mon_cap_*`` tests run the whole chain on a recorded channel and compare
every captured entry with the bit-true model of the chain (``dv/model``,
``ldbm_capture.c``), which keeps the words of every boundary, including each
section output and the demapper LLRs. The capture control is modelled clock
by clock from this page, so BUSY, DONE, the completion pulse, every
CAP_DATA read with its wait states and the PSLVERR of every CAP_CTRL write
are compared in the clock they occur.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``mon_cap_taps_l16``
     - Every tap code 0 to 12 on both polarizations and the reserved code 14,
       started at once under 0 % and 20 % gaps, every entry of every row read
       back, CAP_DATA refused during each capture, the CAP_DONE interrupt.
   * - ``mon_cap_taps_l64``
     - Taps 12, 5, 8, 10 and 11 at LANES = 64, one polarization each.
   * - ``mon_cap_llr_16qam_l16``, ``mon_cap_llr_64qam_l16``
     - The CPR and LLR taps on both polarizations in 16QAM and 64QAM.
   * - ``mon_cap_los_l16``, ``mon_cap_los_held_l16``
     - Armed on loss of signal, and armed while it is already high, which
       fires only at the rise of a second silence.
   * - ``mon_snr_low_l16``
     - Armed on lock loss in automatic mode, fired by the SNR-low cause.
   * - ``mon_cap_cma_l16``, ``mon_cap_slip_l16``
     - Armed on a CMA restart (singular start) and on a cycle slip, with the
       counters compared with the model.
   * - ``mon_cap_reset_l16``
     - Reset during a capture, then a new capture, and a START held across
       the release so that it completes in the first clock after reset,
       once idle at the reset TAP and POL and once after traffic with a
       change to the ADC input.
   * - ``mon_cap_restart_l16``
     - START while running and while armed, CAP_CTRL without START that
       changes TRIG, a change of TAP or POL refused while running, START
       on a held capture, and CAP_STATUS, IRQ_STATUS and CAP_DATA read in
       clocks c+3 and c+4 at the CPR output.
   * - ``mon_cap_settle_l16``
     - A change of tap with START in the same write and with START in the
       next access, from the ADC input to the CPR output and back with the
       stream running, and changes of TAP or POL, with and without START,
       refused while armed and while running.
   * - ``mon_cap_addr_l16``
     - CAP_DATA read right after a CAP_ADDR write of the address it already
       holds.
