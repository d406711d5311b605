Sample ingress
==============

The ingress (``ldb_ingress``) takes the four ADC lanes XI, XQ, YI and YQ,
LANES 8-bit samples each per clock, and delivers one X word and one Y word
of 10-bit samples. Each lane is corrected on its own for DC and skew, and
then each polarization is corrected for IQ gain and phase imbalance. The
unit also counts clipped samples, measures the power of every lane and
raises loss of signal.

The datapath, in order:

#. DC removal. A leaky mean of the lane is subtracted from every sample,
   and the result is scaled to units of a quarter ADC LSB.
#. Skew. Each lane is delayed by a whole number of samples (0 to 7) and
   filtered by an 8-tap fractional-delay FIR with host coefficients.
#. IQ correction. Q is orthogonalized against I and scaled, in
   Gram-Schmidt form, with coefficients held at the host values or adapted
   by LMS.
#. Output. I and Q are rounded to 10 bits.

The clip counts and the power are taken from the raw ADC samples. The unit
never stalls. History (the skew window, the DC mean, the IQ coefficients and
the power window) advances only on valid words, so a gap in the input valid
changes the output timing and nothing else.

The submodules are ``ldb_ing_skew`` (skew window and FIR of one lane, with
one ``ldb_ing_skew_sample`` per output sample),
``ldb_ing_iq`` (IQ correction and its statistics for one polarization),
``ldb_ing_stats`` (clip counts, word sums, power and loss of signal),
``ldb_ing_tree`` (pipelined adder tree) and ``ldb_ing_queue`` (the
word-ordered queues of the two loops).

Ports
-----

``ldb_ingress`` has the parameter LANES. ``ADC_BUS_W`` is ``8*LANES`` and
``SMP_BUS_W`` is ``20*LANES``. ``CLIP_W`` is ``log2(LANES)+1``.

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
     - 1
     - Synchronized active-low reset.
   * - ``ing_xi_in``, ``ing_xq_in``, ``ing_yi_in``, ``ing_yq_in``
     - in
     - ADC_BUS_W
     - ADC lane words, sample l in ``[8*l +: 8]``.
   * - ``ing_valid_in``
     - in
     - 1
     - The lane words are valid.
   * - ``ing_token_in``
     - in
     - 1
     - The input word carries the commit token.
   * - ``commit_now``
     - in
     - 1
     - Loads the active skew settings at once and drops a token in flight.
   * - ``sh_ing_skew_int``
     - in
     - 15
     - ING_SKEW_INT, lane k delay in ``[4*k +: 3]``.
   * - ``sh_ing_skew_coef``
     - in
     - 384
     - ING_SKEW_COEF, lane k tap j in ``[(8*k+j)*12 +: 12]``.
   * - ``cfg_ing_ctrl_dc_en``
     - in
     - 1
     - ING_CTRL.DC_EN.
   * - ``cfg_ing_ctrl_iq_en``
     - in
     - 1
     - ING_CTRL.IQ_EN.
   * - ``cfg_ing_ctrl_iq_adapt``
     - in
     - 1
     - ING_CTRL.IQ_ADAPT.
   * - ``cfg_ing_ctrl_dc_shift``
     - in
     - 4
     - ING_CTRL.DC_SHIFT.
   * - ``cfg_ing_ctrl_iq_shift``
     - in
     - 4
     - ING_CTRL.IQ_SHIFT.
   * - ``cfg_ing_ctrl_clip_freeze``
     - in
     - 8
     - ING_CTRL.CLIP_FREEZE.
   * - ``cfg_ing_pwr_win_log2_words``
     - in
     - 4
     - ING_PWR_WIN.LOG2_WORDS.
   * - ``cfg_ing_los_thresh``
     - in
     - 16
     - ING_LOS.THRESH.
   * - ``cfg_ing_los_words``
     - in
     - 16
     - ING_LOS.WORDS.
   * - ``cfg_ing_iq_host_x``, ``cfg_ing_iq_host_y``
     - in
     - 28
     - ING_IQ_HOST_X and ING_IQ_HOST_Y in register layout (GAIN in [11:0],
       PHASE in [27:16]).
   * - ``ing_x_out``, ``ing_y_out``
     - out
     - SMP_BUS_W
     - Output words, I of lane l in ``[20*l +: 10]``, Q in
       ``[20*l+10 +: 10]``.
   * - ``ing_valid_out``
     - out
     - 1
     - The output words are valid.
   * - ``ing_token_out``
     - out
     - 1
     - The output word carries the commit token.
   * - ``st_ing_iq_x``, ``st_ing_iq_y``
     - out
     - 28
     - ING_IQ_X and ING_IQ_Y in register layout.
   * - ``st_ing_power``
     - out
     - 80
     - ING_POWER, lane k in ``[20*k +: 20]``.
   * - ``st_ing_dc``
     - out
     - 64
     - ING_DC, lane k in ``[16*k +: 16]``.
   * - ``st_los``
     - out
     - 1
     - Loss of signal.
   * - ``inc_clip_xi``, ``inc_clip_xq``, ``inc_clip_yi``, ``inc_clip_yq``
     - out
     - CLIP_W
     - Clipped samples of one valid word of the lane, zero in other clocks.

Lanes are numbered k = 0 (XI), 1 (XQ), 2 (YI), 3 (YQ) wherever a bus holds
all four.

Notation
--------

All values are integers. ``rnd(v, s)`` is ``(v + 2^(s-1)) >> s`` with an
arithmetic shift (just v when s is 0). ``sat_W(v)`` limits v to
``-(2^(W-1)-1)`` ... ``2^(W-1)-1``. ``>>`` on a signed value is arithmetic
and rounds toward minus infinity. ``L2`` is ``log2(LANES)``. Word n is the
n-th valid word after reset, counted from 0, and sample ``LANES·n + l`` of a
lane is lane l of word n. ``x_k[i]`` is raw ADC sample i of lane k.

DC removal
----------

Each lane k has a DC state ``E_k``, signed 32 bits, in ADC LSB with 24
fraction bits. The sample after DC removal is

``d_k[i] = 4·x_k[i] - rnd(E_k, 22)``

with DC_EN set, and ``4·x_k[i]`` with DC_EN clear. A word takes the DC_EN in
force in the clock in which it is at the input. ``d`` is in units of a
quarter ADC LSB (the output LSB), signed 11 bits, and lies within ±1020, so
it needs no saturation. All samples of word n use the same ``E_k``, the
state after the updates from words 0 to ``n - D_DC``, with ``D_DC = 13``.

The update from word n uses the word sum ``S_k(n) = Σ x_k[LANES·n + l]``
over l, with ``K = DC_SHIFT``:

``E_k ← E_k + S_k(n)·2^(24 - L2 - K) - (E_k >> K)``

The product is exact because ``24 - L2 - K`` is at least 1. The update
from word m runs when word m + D_DC − 1 arrives, under the DC_SHIFT in
force in that clock. The update is skipped for a word whose clip total
(below) exceeds CLIP_FREEZE, and for that word all four lanes hold. The
freeze of a word is decided by the CLIP_FREEZE in force L2 + 2 clocks after
the clock in which the word is at the input, for the DC and the IQ loop
alike. E stays within the 32-bit range without saturation. The state runs
with DC_EN clear as well, and DC_EN only selects whether it is subtracted.
``E_k`` is reset to 0.

``st_ing_dc`` carries ``sat_16(rnd(E_k, 16))`` for every lane (ADC LSB with
8 fraction bits), taken from the state of the previous clock. During an input
gap it shows the state that the next word will use. With word n the last word
received, that is the state after the updates from words 0 to n − D_DC + 1,
and the updates of the later words wait in the queue until more words arrive.

Skew
----

Each lane k has an integer delay ``τ_k`` (0 to 7) and coefficients
``c_k,j`` (j = 0 to 7, signed 12 bits, 1024 = 1.0). The filter output of
sample i is

``a_k[i] = Σ c_k,j · d_k[i + 3 - j - τ_k]`` over j = 0 to 7

``f_k[i] = sat_13(rnd(a_k[i], 8))``

The sum is exact in 26 bits. ``f`` is in units of a sixteenth ADC LSB
(a quarter of the output LSB), signed 13 bits. With the reset settings
(τ = 0, ``c_3 = 1024``, other taps 0) ``f_k[i] = 4·d_k[i]``.

Output sample l of word n reads ``d`` from sample ``LANES·n + l - 11``
(tap 7, delay 7) to ``LANES·n + l + 3`` (tap 0, delay 0). The window of word
n therefore reaches 11 samples into word n-1 and 3 samples into word n+1,
and the unit holds word n as look-ahead until word n+1 arrives. Samples
before word 0 are taken as zero. The first valid word after reset produces
no output word, and every later valid input word n+1 releases output word
n. The output word keeps the index of its input word, so output word n
carries the token of input word n.

IQ correction
-------------

Per polarization, ``I = f`` of lane XI (YI) and ``Q = f`` of lane XQ (YQ)
for the same sample. With the gain G (unsigned 12 bits, 2048 = 1.0) and
the phase coefficient P (signed 12 bits, 2048 = 1.0) in use for the word:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Format
   * - Phase product
     - ``m = P·I``
     - signed 25 bits
   * - Orthogonal Q
     - ``q0 = sat_14(rnd(2048·Q - m, 11))``
     - signed 14 bits, sixteenth LSB (never saturates)
   * - Gain product
     - ``g = G·q0``
     - signed 27 bits
   * - Output Q
     - ``Q' = sat_10(rnd(g, 13))``
     - signed 10 bits
   * - Output I
     - ``I' = sat_10(rnd(I, 2))``
     - signed 10 bits

With IQ_EN clear the datapath uses G = 2048 and P = 0, which gives
``Q' = sat_10(rnd(Q, 2))``. The output sample l of the X word is
``(I', Q')`` of X, and likewise for Y.

IQ coefficients
~~~~~~~~~~~~~~~

Each polarization holds ``GA`` (unsigned 28 bits) and ``PA`` (signed 28
bits), G and P with 16 more fraction bits. The values in use are
``G = GA >> 16`` and ``P = PA >> 16`` (truncated). ``st_ing_iq_x`` and
``st_ing_iq_y`` report G in [11:0] and P in [27:16], taken from the state
of the previous clock.

While IQ_ADAPT is clear, ``GA = GAIN·2^16`` and ``PA = PHASE·2^16`` are
loaded from the host register in every clock, so the host values are in
use. While IQ_ADAPT is set, the LMS updates below are applied, except while
IQ_EN is clear, when both hold. After reset ``GA = 2048·2^16`` and
``PA = 0``.

Counted at the ports, output word n passes the coefficients in the clock 5
clocks before it leaves the unit. It is corrected with the coefficients as
they were at the start of that clock and under the IQ_EN in force in it, and
the load or step of that clock follows the IQ_ADAPT, IQ_EN and host values
in force in the same clock.

The update from output word n is formed from its own outputs, over the
LANES samples of the polarization:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - Sums
     - ``Sii = Σ I'²``, ``Sqq = Σ Q'²``, ``Siq = Σ I'·Q'``
   * - Step shift
     - ``r = L2 + IQ_SHIFT``
   * - Gain step
     - ``ΔG = sat_28(rnd((Sii - Sqq)·2^13, r))``
   * - Phase step
     - ``ΔP = sat_28(rnd(Siq·2^13, r))``
   * - Gain update
     - ``GA ← min(max(GA + ΔG, 0), 2^28 - 1)``
   * - Phase update
     - ``PA ← min(max(PA + ΔP, -2047·2^16), 2047·2^16 + 65535)``

This is a step of ``2^-IQ_SHIFT`` per word, normalized to a nominal power of
2^14 squared output LSB. The step of output word n uses the IQ_SHIFT in
force in the clock in which output word n leaves the unit (``ing_valid_out``
high), that is the value sampled at the rising edge that ends that clock.
The value travels with the word to the step, so a change in any other clock
does not reach the step of word n, whatever the gaps and LANES. The gain moves toward equal I and Q power and the
phase coefficient toward zero I-Q correlation. Both steps are zero for an
output word whose input word (same index) has a clip total above
CLIP_FREEZE. The coefficients in use for output word n are the state after
the updates from output words 0 to ``n - D_IQ``, with ``D_IQ = 19``.

Steps are formed from every output word, whatever the settings. The step of
word m is applied as word ``m + D_IQ - 1`` passes the coefficients, and only
if IQ_ADAPT and IQ_EN are set in that clock. Note that a small IQ_SHIFT
(below about 5 at the nominal power) makes the loop unstable, because the
step acts 19 words late. The coefficients then swing between their limits.

Clip counts
-----------

A raw sample is clipped when it is -128 or 127. For each valid input word
the count of clipped samples of each lane (0 to LANES) is presented on
``inc_clip_*`` for one clock. The clip total of a word is the sum of the
four counts, and it is compared with CLIP_FREEZE for the DC and IQ freeze.

Power and loss of signal
------------------------

The power window is ``2^LOG2_WORDS`` consecutive valid input words. The
first window starts with word 0, and each window starts with the word after
the previous one. A window takes the LOG2_WORDS in force L2 + 1 clocks after
the clock in which its first word is at the input. At the end of a window,
for every lane,

``POWER_k = rnd(Σ x_k[i]², L2 + LOG2_WORDS - 4)``

summed over the raw samples of the window. This is the mean square in ADC
LSB² with 4 fraction bits, at most 262144, so it needs no saturation. The
four values are presented on ``st_ing_power`` and held until the next window
ends. They reset to 0.

A window is low when all four POWER values are below THRESH. THRESH and
WORDS are those in force L2 + 4 clocks after the clock in which the last
word of the window is at the input. At the end of every window, a low window
increments a count of consecutive low windows (saturating at 65535) and a
window that is not low clears the count and clears ``st_los``. ``st_los`` is
set when the count, this window included, reaches WORDS (WORDS = 0 acts as
1). ``st_los`` and the count reset to 0.

Commit token and skew settings
------------------------------

The skew settings (all ``τ_k`` and ``c_k,j``) are the only shadow fields of
the unit. The active copy resets to the reset value of the shadow (τ = 0,
``c_3 = 1024``, other taps 0). Output word n carries the token when input
word n did. That output word, and every later one, is computed entirely with
the new settings, and every earlier one entirely with the old ones. A window
that straddles the boundary uses the settings of its output word.

The delays are loaded when the token word enters the look-ahead register,
and the coefficients one stage later, when the window of the token word
reaches the tap products. The shadow inputs must not change while the token
is in the unit. They are registered at the port, so a load takes the shadow
of the clock before. For ``commit_now`` this is the value written, because
the APB write of a shadow field ends at least two clocks before the COMMIT
write that raises ``commit_now``. A pulse on ``commit_now`` loads both and drops the token in
flight, if any. Any later output word, including the one formed from the
word waiting in the look-ahead register, uses the new settings.

The active delays and coefficients reach the window and the sample slices
through fan-out trees (``ldb_fanout``) of two register stages, with one leaf
copy per group of 32 window samples or 8 sample slices of a lane. To keep
the loads on the words given above, the active copy that feeds the trees is
kept one clock ahead. It is loaded from the valid and token of the DC
removal stage, which reach the skew one clock later, and its next value
enters the tree two clocks before the window that uses it. A ``commit_now``
load therefore reaches the window one clock later than a token load. No
word can tell, because ``commit_now`` comes only after an input stall longer
than the pipeline latency (STALL_CLOCKS, interface page). The unit then
holds no word but the look-ahead word, and the next word reaches the skew
three clocks after the pulse at the earliest. The tree copies are not reset
(common page, Fan-out tree). They follow the active copy while the unit is
held in reset, so the first word after the release sees the reset settings.

Direct settings
---------------

The DC, IQ, power and loss-of-signal settings are direct registers. A
setting is in force in the clocks in which it is on its ``cfg_ing_*`` port,
and the sections above give the clock in which each is taken. A field
written over APB reaches its port at the edge that ends the completing
clock W of the write (register block page, APB access), so it is in force
from clock W + 1. A value written while words flow is therefore first used
as the table gives, with input words counted at the ingress input and
output words at ``ing_valid_out``.

.. list-table::
   :header-rows: 1

   * - Field
     - First use of a value written while words flow
   * - DC_EN
     - The first input word in clock W + 1 or later.
   * - DC_SHIFT
     - The DC update run with the first input word in clock W + 1 or later.
   * - CLIP_FREEZE
     - The freeze of the first input word in clock W − L2 − 1 or later.
   * - IQ_EN, IQ_ADAPT, ING_IQ_HOST_X, ING_IQ_HOST_Y
     - The first output word that leaves in clock W + 6 or later, as it
       passes the coefficients.
   * - IQ_SHIFT
     - The step of the first output word that leaves in clock W + 1 or
       later.
   * - LOG2_WORDS
     - The first window whose first word is at the input in clock W − L2 or
       later.
   * - THRESH, WORDS
     - The first window whose last word is at the input in clock W − L2 − 3
       or later.

Reset
-----

While ``rst_n`` is low, ``ing_valid_out``, ``ing_token_out`` and every
``inc_clip_*`` are low and input words are ignored. Reset returns the unit
to a fresh start: the word count, the power window, the loop queues and the
look-ahead restart, so the first valid word after reset is word 0 again, and
it is accepted in the first clock after the release. The reset values of the
DC state, the IQ coefficients, the power, the loss-of-signal flag and the
skew settings are given in their sections.

Latency and loop delays
-----------------------

If input word n+1 is presented with its valid bit in clock c, output word n
is presented with ``ing_valid_out`` in clock c + 9 at every LANES. The unit
delay is one valid word.

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
     - Valid words
   * - Input word n+1 to output word n
     - 9
     - 1
   * - DC loop delay ``D_DC``
     -
     - 13
   * - IQ loop delay ``D_IQ``
     -
     - 19

The loop delays are the same at every LANES. An update that is ready before
the word it applies to has arrived, as happens after a gap or at a smaller
LANES, waits in a queue. The status outputs follow the data by a number of
clocks that depends on LANES and is not specified. ``inc_clip_*`` of word n
is presented ``L2 + 1`` clocks after the input word, and the power and loss
of signal of a window are presented within ``L2 + 8`` clocks after its last
word.

Implementation notes
--------------------

Every pipeline stage holds one multiplier or one carry-propagate addition
with a carry-save reduction ahead of it, and a saturation follows the
addition in the same stage. The adder trees of the word sums take one level
per stage. The DC recurrence is one three-operand addition per valid word,
and each IQ recurrence one addition followed by its limit. The skew FIR uses
eight 11 by 12 products per sample and lane, summed in pairs in the product
stage. The window register is held in the sample slices, each of which
registers its own eight window samples, so a window register drives the
products of one slice only. A tap leaf feeds 8 slices, because synthesis
shares the recoding of a coefficient among the products that it feeds. The IQ correction uses a 12 by 13 and a 12 by 14 product per sample
and polarization, and its statistics three 10 by 10 products.

The updates of the two loops wait in queues of 16 (DC) and 32 (IQ) entries,
and the freeze flag of every input word waits in a queue of 16 entries until
the IQ step of its output word is formed. None of them can fill, because an
entry is removed for every word that passes the point where it is used.

Synthesis at LANES = 16 against the slow-corner library meets the 2083 ps
clock with 24 ps to spare, by the estimate before placement, with 208,000
cells. The latest path is the tap-pair product of the skew FIR. The unit has
not been synthesized flat at LANES = 256. It is laid out at LANES = 16 with
``ldb_ing_skew`` placed as a macro (``make pnr``, layout page). The IQ correction with the
IQ_SHIFT that travels with the word has 61,119 cells at LANES = 16 and meets
the clock by 45 ps on its gain product (``make synth UNIT=ldb_ing_iq
LANES=16``).

Verification
------------

The testbench (``dv/ingress/tb_ingress.sv``) drives the unit with the words
of a case, inserts random gaps of one to four clocks before a share of the
words, and compares every output word, token, clip count, window power,
loss-of-signal flag and the final DC and IQ readback with a word-level NumPy
model written from this page (``dv/ingress/ing_model.py``). It also checks
the latency of every output word. The cases are written by
``dv/ingress/gen_cases.py`` into ``dv/tests/cases/ingress``.

.. list-table::
   :header-rows: 1

   * - Test
     - LANES
     - Gaps
     - Content
   * - ``ing_skew``, ``ing_skew_nogap``
     - 16
     - 30 %, none
     - Random delays and taps with -2048 and 2047, full-range codes
   * - ``ing_dc``
     - 16
     - 25 %
     - DC removal with DC_SHIFT = 3, lane offsets from -35 to 21 LSB
   * - ``ing_iq_hold``
     - 16
     - 25 %
     - IQ correction at host values
   * - ``ing_iq_adapt``
     - 16
     - 30 %
     - LMS adaptation of both polarizations over 1000 words
   * - ``ing_iq_limits``
     - 16
     - 30 %
     - Unstable step, all four coefficient limits reached
   * - ``ing_clip``
     - 16
     - 30 %
     - Clipping bursts freezing the DC and IQ loops
   * - ``ing_power``
     - 16
     - 30 %
     - Power windows of 8 words, loss of signal set and cleared
   * - ``ing_commit``, ``ing_commit_nogap``
     - 16
     - 30 %, none
     - Two token commits under traffic and two ``commit_now`` loads after
       a stall
   * - ``ing_l64_mixed``
     - 64
     - 30 %
     - Commits, DC, LMS and loss of signal together
   * - ``ing_reset_dc``, ``ing_reset_commit``
     - 16
     - 25 %, 30 %
     - Reset in mid-traffic with words offered during reset, then the
       case again from word 0 in the first clock after the release

Each pair of a gapped and a gap-free run of the same case compares with the
same expected words, so the output does not depend on the gaps.

``ingm_shift_walk`` and ``ingm_shift_walk_l64`` compare the unit with the
bit-true model while IQ_SHIFT takes a new value from 5 to 9 in every clock.
The model takes IQ_SHIFT of the clock in which each output word leaves, and
at least 200 output words must have a value that differs from both
neighbouring clocks.
