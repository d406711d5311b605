Soft demapper and LLR output
============================

The soft demapper (``ldb_demap``) turns every symbol of the CPR output into
2, 4 or 6 max-log LLRs of 5 bits, and the packer (``ldb_llr_pack``) collects
them densely into beats of 6·LANES LLRs on an AXI4-Stream master with a
skid FIFO of four beats. Neither unit holds look-ahead, so both delay the
stream by zero valid words.

Labelling
---------

Square QAM is labelled as two Gray PAM axes with the same labels on I and
Q. The first bit of an axis is its sign bit and is 0 for positive values.
With levels in units of the grid step g (512, 256 and 128 for QPSK, 16QAM
and 64QAM), the labels of the positive levels are:

.. list-table::
   :header-rows: 1

   * - Format
     - Bits per axis
     - Labels of the positive levels
   * - QPSK
     - 1
     - +1: 0
   * - 16QAM
     - 2
     - +1: 01, +3: 00
   * - 64QAM
     - 3
     - +1: 010, +3: 011, +5: 001, +7: 000

A negative level has the label of its mirror with the first bit set. The
bits of a symbol are ordered I bits first, then Q bits, each axis from its
first bit, so 16QAM gives i0 i1 q0 q1 and 64QAM gives i0 i1 i2 q0 q1 q2.

LLR formulas
------------

Each axis value x (I or Q of the symbol, 12 bits signed) gives the max-log
metric L, the difference of the smallest squared distances to the levels
with the bit at 1 and at 0, divided by 4g. With t = |x| and σ = +1 for
x ≥ 0 and −1 otherwise, the metrics are:

.. list-table::
   :header-rows: 1

   * - Format
     - Bit
     - L
   * - QPSK
     - 0
     - x
   * - 16QAM
     - 0
     - σ·t for t ≤ 2g, σ·(2t − 2g) above
   * - 16QAM
     - 1
     - t − 2g
   * - 64QAM
     - 0
     - σ·t for t ≤ 2g, σ·(2t − 2g) for t ≤ 4g, σ·(3t − 6g) for t ≤ 6g,
       σ·(4t − 12g) above
   * - 64QAM
     - 1
     - 2t − 6g for t ≤ 2g, t − 4g for t ≤ 6g, 2t − 10g above
   * - 64QAM
     - 2
     - 2g − t for t ≤ 4g, t − 6g above

Every piece meets its neighbour at the breakpoint, so the choice of
inequality there does not matter. L fits in 14 bits signed. The LLR is

.. code-block:: text

   llr = round_sat(L * SCALE, 6 + log2(g), 5)

with SCALE the 12-bit unsigned LLR_SCALE, that is
``(L*SCALE + 2^(5+log2 g)) >>> (6 + log2 g)`` saturated to −15 to 15. At
SCALE = 256 a value one grid step from a decision boundary gives an LLR of
4. A positive LLR favours bit value 0.

Demapper
--------

The demapper output is one dense LLR word per input word. LLR j of the word
is at ``[5*j +: 5]`` with ``j = B*s + k``, where B is 2, 4 or 6 LLRs per
symbol, s is the symbol index (X symbols 0 to SYMS−1 in lane order, then Y
symbols SYMS to 2·SYMS−1) and k the bit index within the symbol. A word
holds ``B*LANES`` LLRs, and the positions above them are zero.

Every input of the demapper is registered at the port before any logic,
the shadow fields and ``commit_now`` with the words, so the unit acts on all
of them one clock after its ports. FORMAT and LLR_SCALE are taken with the
token and carried down the pipeline with the word, so the word that carries
the token, and every later word, uses the new values. ``commit_now`` loads
both at once. The demapper takes 5 clocks: the port stage, the magnitude t,
the metrics L, the product with SCALE, and the rounding with the dense
placement.

The format and the scale of each stage reach the axis and LLR slices
through registered fan-out trees (``ldb_fanout``), each copy loaded in the
clock of the register it stands for, so the timing of the words does not
change. There is one copy of the stage 1 format and one of the stage 2
scale for every 32 axes, and one copy of the stage 3 format for every 32
axes (rounding) and every 32 output LLRs (placement), the last through two
levels. No register drives more than 32 of these slices.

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
   * - ``commit_now``
     - in
     - 1
     - Loads both active copies at once.
   * - ``sh_format``
     - in
     - 2
     - FORMAT.
   * - ``sh_llr_scale``
     - in
     - 12
     - LLR_SCALE.
   * - ``dmp_x_in``, ``dmp_y_in``
     - in
     - ``24*SYMS``
     - Symbol words from the CPR.
   * - ``dmp_valid_in``, ``dmp_token_in``
     - in
     - 1
     - Valid and commit token of the input words.
   * - ``dmp_llr_out``
     - out
     - ``30*LANES``
     - Dense LLR word.
   * - ``dmp_format_out``
     - out
     - 2
     - Format of the LLR word.
   * - ``dmp_valid_out``, ``dmp_token_out``
     - out
     - 1
     - Valid and commit token of the LLR word.

Packing
-------

A beat holds three chunks of ``2*LANES`` LLRs, and a word gives B/2 chunks
(one for QPSK, two for 16QAM, three for 64QAM). The packer appends the
chunks of every accepted word, in order, to the beat it is filling. When the
third chunk arrives the beat is complete, and any chunk left over starts
the next beat. LLR i of a beat is at ``m_axis_tdata[5*i +: 5]``, so chunk c
of the beat occupies bits ``[10*LANES*c +: 10*LANES]``. QPSK gives one beat
per three words, 16QAM two beats per three words and 64QAM one beat per
word.

``m_axis_tuser[1:0]`` is the format of the word that completed the beat, and
``m_axis_tuser[2]`` is set on the first beat completed after LLR enable
rose.

The beat and the chunks held for the next beat are built in groups of 32
lanes. Each group takes the accept, the format and the fill state that
select its chunks from its own copies, registered in the clock before the
word is packed, so no register drives the selects of more than 32 lanes.
The accept copies are loaded from ``pk_valid_in`` and ``cfg_eff_llr_en``,
the format copies from ``pk_format_in`` and the fill copies from the fill
that the next word starts from. The copies take no clock of their own.

Enable
------

The packer registers the LLR word, its format and valid and
``cfg_eff_llr_en`` at its port, and works on them one clock later. It
therefore takes CTRL_EFF.LLR_EN of the clock in which a word reaches its
port. A word is accepted only while the enable is set. When the enable
rises, the packer starts empty and marks the next completed beat as first.
When it falls, a partially filled beat is dropped and ``inc_partial`` pulses
for one clock. A word that reaches the port in the clock of a rise is
accepted into the empty beat, and one that reaches it in the clock of a fall
is not. ``inc_partial`` is high two clocks after the clock of the fall at
the port.

Output FIFO
-----------

Completed beats enter a four-beat FIFO (``ldb_fifo``) whose head drives
``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tuser``. A beat leaves in
every clock with TVALID and TREADY high. The head is a register that is
loaded with the entry that the read pointer selects next, and every register
of the FIFO has its next value formed both with and without a pop, so
TREADY picks between them in the last level of logic and the AXI outputs
leave registers. A completed beat is written in the
clock after it completes. If the FIFO then holds four beats and none leaves
in that clock, the beat is dropped whole and ``inc_overflow`` is high in the
next clock. The register block counts it in CNT_OVERFLOW and sets
IRQ_STATUS.OVERFLOW from the same pulse.

``pk_token_out`` pulses in the clock after a word that carries the token
reaches the port of the packer, whether or not the word is accepted.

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
   * - ``cfg_eff_llr_en``
     - in
     - 1
     - CTRL_EFF.LLR_EN.
   * - ``pk_llr_in``
     - in
     - ``30*LANES``
     - Dense LLR word from the demapper.
   * - ``pk_format_in``
     - in
     - 2
     - Format of the LLR word.
   * - ``pk_valid_in``, ``pk_token_in``
     - in
     - 1
     - Valid and commit token of the LLR word.
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``,
       ``m_axis_tuser``
     - out, in, out, out
     - 1, 1, ``30*LANES``, 3
     - AXI4-Stream master.
   * - ``pk_token_out``
     - out
     - 1
     - The token has left the last unit.
   * - ``inc_partial``
     - out
     - 1
     - A partial beat was dropped when LLR enable fell.
   * - ``inc_overflow``
     - out
     - 1
     - A beat was dropped at a full FIFO.

Reset and latency
-----------------

Reset empties the packer and the FIFO, clears the first-beat mark and holds
TVALID low. It also clears the valid and token tags of the demapper and sets
its active copies to QPSK and a scale of 256, the reset values of FORMAT and
LLR_SCALE. The clock after reset accepts a word, and a beat completed then
is presented normally.

From a word at the demapper input to TVALID of the beat it completes takes
8 clocks: 5 in the demapper, 1 in the port stage of the packer, 1 to complete
the beat and 1 in the FIFO. This meets the budget of 8 clocks.

Synthesis
---------

Each module was synthesized alone for the slow corner of ASAP7 (RVT cells,
SS) with a clock of 2,083 ps, 150 ps of input delay and 400 ps of output
delay. The slack is the synthesis estimate of the layout.

.. list-table::
   :header-rows: 1

   * - Module
     - LANES
     - Cells
     - Slack (ps)
     - Longest path
   * - ``ldb_demap``
     - 256
     - 692,123
     - +44
     - LLR_SCALE copy of 32 axes to their products
   * - ``ldb_llr_pack``
     - 256
     - 132,000
     - +61
     - FIFO read pointer to TDATA

Tests
-----

The test ``output`` drives ``ldb_demap`` and ``ldb_llr_pack`` together at
LANES = 16 and compares, in every clock, TVALID, ``pk_token_out``,
``inc_partial``, ``inc_overflow`` and the demapper valid with a clock-level
NumPy model written from this page (``dv/cpr/output_model.py``), and every
demapper word and every beat taken exactly. ``dv/cpr/gen_output.py`` writes
the cases into ``build/cases/cpr``. The AXI4-Stream and FIFO checkers
are bound to the packer.

.. list-table::
   :header-rows: 1

   * - Part
     - Stimulus
     - Checked
   * - QPSK, scale 256
     - Words in every clock, TREADY one clock in three
     - No beat dropped
   * - 16QAM, scale 4095
     - Words in every clock, TREADY two clocks in three
     - No beat dropped
   * - 64QAM, scales 256, 1, 0 and 700
     - TREADY held high, scale commits under traffic
     - No beat dropped
   * - 64QAM
     - TREADY high in 60% of clocks at random
     - Every drop and its ``inc_overflow`` pulse
   * - QPSK and 16QAM
     - LLR enable falling after 1 to 5 words and rising again
     - Partial beats counted, first beat marked
   * - Format commits
     - Shadow changed before the token, LLRs off around it
     - Format switches exactly at the token word
   * - Reset
     - Reset for 3 clocks with beats in the FIFO, traffic straight after
     - TVALID low in reset, first beat after reset

Every format is driven with the axis values 0, ±1, ±2047, −2048 and every
multiple of g up to 7g with its neighbours, so every piece of every formula
and both LLR limits are reached. ``commit_now`` is not exercised.

The test ``outm`` (``outm_l64`` at LANES = 64) drives the same two units
against the bit-true C model (``dv/model/ldbm_output.c``), which holds the
packer and the output FIFO. In every clock it compares TVALID, the head
beat with its TUSER and ``inc_overflow`` with the model, which is given
TREADY of that clock. The sink changes every 60 to 260 clocks between a
random pattern that keeps the duty of the format, the minimum duty of the
format with a word in every clock, and for 64QAM TREADY high in 60 % of
the clocks at random, also with a word in every clock. The run fails when
a QPSK or 16QAM beat is dropped or when no 64QAM beat is dropped.
