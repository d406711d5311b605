Carrier phase recovery
======================

The carrier phase recovery (``ldb_cpr``) follows the frequency-offset
derotator. It estimates the carrier phase of each polarization by a blind
phase search with 32 test phases over a quarter turn, one estimate per group
of 8 symbols, unwraps the estimates across groups and words, and derotates
every symbol by the phase of its group. For 64QAM a second,
decision-aided pass refines the phase of every group before the
derotation. Steps of the unwrapped phase that come close to an eighth of a
turn are counted as cycle slips. The unit also returns the
decision-directed error of the MIMO update symbols, turned back by the exact
conjugate of the FOE and CPR rotations applied to them, and the phase
increment of every word, on which the FOE tracks the frequency.

The two polarizations are estimated independently with the same
arithmetic. A word holds SYMS = LANES/2 symbols per polarization, so it
holds GROUPS = SYMS/8 groups. Group k of a word is symbols 8k to 8k+7. The
window of a group reaches into the next word in both passes. The first pass
holds one word of look-ahead, and the refinement needs the first-pass phases
of the next word, so it holds one more. Output word n leaves with input word
n+2.

Ports
-----

``ldb_cpr`` has the parameters in the first table. ``SYM_BUS_W`` is
``24*SYMS``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``
     - 256
     - Samples per polarization per clock.
   * - ``UPD``
     - min(16, LANES/4)
     - Update symbols per word (U of the MIMO page), symbols 0 to UPD−1 of
       each word.
   * - ``ROT_W``
     - 13
     - Width of the FOE rotation values passed with each word.
   * - ``ROT_SHIFT``
     - 11
     - The FOE rotation values are scaled by ``2^ROT_SHIFT``.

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
   * - ``commit_now``
     - in
     - 1
     - Loads both active copies from the shadow inputs at once.
   * - ``sh_cpr_win``
     - in
     - 3
     - CPR_WIN.M1.
   * - ``sh_format``
     - in
     - 2
     - FORMAT.
   * - ``cfg_eff_cpr_en``
     - in
     - 1
     - CTRL_EFF.CPR_EN.
   * - ``cfg_cpr_slip``
     - in
     - 16
     - CPR_SLIP.THRESH.
   * - ``cpr_x_in``, ``cpr_y_in``
     - in
     - SYM_BUS_W
     - Symbol words from the FOE derotator.
   * - ``cpr_rot_in``
     - in
     - ``2*ROT_W*UPD``
     - FOE rotation of each update symbol of the input word, the same for X
       and Y (``foe_rot_out`` of the FOE). Update symbol u has its cosine
       at ``[2*ROT_W*u +: ROT_W]`` and its sine above it.
   * - ``cpr_valid_in``
     - in
     - 1
     - The input words are valid.
   * - ``cpr_token_in``
     - in
     - 1
     - Commit token of the input word.
   * - ``cpr_x_out``, ``cpr_y_out``
     - out
     - SYM_BUS_W
     - Derotated symbol words.
   * - ``cpr_valid_out``
     - out
     - 1
     - The output words are valid.
   * - ``cpr_token_out``
     - out
     - 1
     - Commit token of the output word.
   * - ``cpr_err_x``, ``cpr_err_y``
     - out
     - ``24*UPD``
     - Decision-directed error of each update symbol, I at
       ``[24*u +: 12]`` and Q at ``[24*u+12 +: 12]``.
   * - ``cpr_err_valid``
     - out
     - 1
     - The error words are valid. They belong to the output word that left
       six clocks earlier.
   * - ``st_cpr_phase_x``, ``st_cpr_phase_y``
     - out
     - 16
     - Carried phase of each polarization, for CPR_PHASE_X and CPR_PHASE_Y.
   * - ``inc_slip_x``, ``inc_slip_y``
     - out
     - 9
     - Cycle slips of the output word, for CNT_SLIP_X and CNT_SLIP_Y (see
       `Cycle slips`_).
   * - ``cpr_ft_inc``
     - out
     - 10
     - Phase increment of a word, signed, in 2^−7 turn (see `Frequency
       increment`_).
   * - ``cpr_ft_valid``
     - out
     - 1
     - ``cpr_ft_inc`` holds a new increment.

Phase search
------------

Test phase b (0 to 31) is the angle (b−16)/128 turn, so the test phases
cover −45° to 43.6° in steps of 2.8125°. Its table values are

.. code-block:: text

   c_b = round(128 * cos(2*pi*(b-16)/128))
   s_b = round(128 * sin(2*pi*(b-16)/128))

as 9-bit signed numbers (c_16 = 128, s_16 = 0). For every symbol z and test
phase b the rotated symbol u = z·(c_b − j·s_b)/128 is

.. code-block:: text

   u_i = (z_i*c_b + z_q*s_b + 64) >>> 7
   u_q = (z_q*c_b - z_i*s_b + 64) >>> 7

without saturation, because |u| stays below 2,900 (14 bits signed are
kept). Because c_b is even and s_b odd in b−16, the products of z_i and z_q
with the 17 cosines and 16 sines of k = |b−16| are formed once per symbol
and shared by all test phases (stage 1 below).

The slicer uses the grid step g of the word's format and K levels on each
side of zero:

.. list-table::
   :header-rows: 1

   * - Format
     - g
     - log2(g)
     - K
     - Outermost level
     - Error shift s
   * - QPSK (0)
     - 512
     - 9
     - 1
     - 512
     - 4
   * - 16QAM (1)
     - 256
     - 8
     - 2
     - 768
     - 3
   * - 64QAM (2)
     - 128
     - 7
     - 4
     - 896
     - 2

On each axis the decision is ``a = (2*k+1)*g`` with
``k = u >>> (log2(g)+1)`` clamped to the range −K to K−1, so a value on a
decision boundary goes to the level above it. The quantized error is

.. code-block:: text

   e = round_sat(u - a, s, 7)

that is ``(u − a + 2^(s−1)) >>> s`` saturated to −63 to 63, in units of
g/32 for every format. The distance of the symbol at test phase b is
``d = e_i² + e_q²`` (13 bits unsigned, at most 7938).

The group sum ``G_k(b)`` is the sum of d over the 8 symbols of group k
(16 bits). The window uses m = M1+1 groups, capped at LANES/8 so that it
never exceeds LANES symbols. Group k takes the window sum

.. code-block:: text

   S_k(b) = sum of G_j(b) for j = k - floor((m-1)/2) ... k - floor((m-1)/2) + m - 1

(19 bits), where j counts groups across word boundaries: j < 0 is in the
previous word and j ≥ GROUPS in the next word. For example m = 2 takes groups
k and k+1, and m = 8 takes groups k−3 to k+4. A group is left out of the
sum when its word has a different format from the output word, or when it
lies in a word before the first valid word after reset.

The first phase index ``b_k`` is the b with the smallest ``S_k(b)``. When
several b share the minimum, the smallest b wins. The compare tree takes
one level per stage and, at each pair, keeps the higher index only when its
sum is strictly smaller.

Unwrap
------

Phases are 16-bit fractions of a turn in two's complement (2^-16 turn).
The step between neighbouring groups is the difference of their indices
wrapped to a quarter turn,

.. code-block:: text

   delta_k = ((b_k - b_(k-1) + 16) mod 32) - 16      (-16 to 15)

where ``b_(−1)`` is the index of the last group of the previous output word
of the same polarization. A step of exactly 45° therefore counts as −45°.
The prefix ``P_k = (delta_0 + ... + delta_k) mod 128`` is formed by a
Hillis-Steele prefix network of four levels, one level per stage (levels
beyond log2(GROUPS) pass their input). The phase of group k is

.. code-block:: text

   theta_k = (theta_c + 512*P_k) mod 2^16

where ``theta_c`` is the carried phase. On every valid output word the
carried phase becomes ``theta_(GROUPS-1)`` and ``b_(−1)`` becomes
``b_(GROUPS-1)``, so the recurrence across words is a single addition.
After reset ``theta_c`` is 0 and ``b_(−1)`` is 16 (phase zero), so the first
group takes its own first phase. ``st_cpr_phase_x`` and ``st_cpr_phase_y``
show ``theta_c``. The carried phase of word n is shown from 20 clocks after
input word n+1. The refinement never changes ``theta_c`` or ``b_(−1)``.

Refinement
----------

For 64QAM the phase of each group is refined by a decision-aided pass over
the unwrapped first-pass phases. Every word goes through this pass, and its
result is applied only when the output word is 64QAM. For QPSK and 16QAM the
applied phase is ``theta_k`` itself.

First, each symbol z of group j is derotated by ``theta_j`` exactly as in
`Derotation`_, but with the angle always ``theta_j`` whatever CPR_EN. This
gives ``y`` (12 bits per part). Each part of y is decided on the 64QAM grid
as an odd level

.. code-block:: text

   a = 2*clamp(y >>> 8, -4, 3) + 1      (-7 to 7, odd)

so a value on a decision boundary goes to the level above it, as in the
slicer of `Phase search`_. The product of the input symbol with the
conjugate of its decision, in units of the grid step 128, is

.. code-block:: text

   p_i = z_i*a_i + z_q*a_q
   p_q = z_q*a_i - z_i*a_q

(16 bits signed each, at most 28,672 in magnitude). Because the decision is
taken at the unwrapped phase of the symbol's own group, every product of a
window lies near the carrier phase on the branch of the first pass, and
products of groups on either side of the ±45° wrap of the test phases add
coherently.

The group sum ``C_j`` is the sum of p over the 8 symbols of group j (19 bits
signed per part). The refinement sum of group k is

.. code-block:: text

   R_k = sum of C_j for j = k - floor((m-1)/2) ... k - floor((m-1)/2) + m - 1

over the groups of the first-pass window (22 bits signed per part, exact).
The window is the same as in `Phase search`_ at every position in the word,
so it reaches into the previous and the next word in the same way. A group
of that window is left out of R_k when its word has a different format from
the output word, or when it lies in a word before the first valid word after
reset. The products of a group in the next word are formed with that word's
own first-pass phases. For example, at LANES = 64 with m = 8 group 3 sums
groups 0 to 3 of its own word and groups 0 to 3 of the next word, and at
LANES = 16 with m = 2 the refinement sums its own group and the group of
the next word.

The sums of output word n are formed when word n+1 has passed the group
sums. Because the first pass of word n+1 waits for input word n+2, the
refinement holds one word of look-ahead of its own. The history of group
sums advances only on valid words, so a gap does not change R_k.

The angle of R_k is taken by a CORDIC in vectoring mode with 24-bit signed
registers X and Y and a 16-bit angle A in 2^-16 turn. It starts with a half
turn when the real part is negative,

.. code-block:: text

   R_i >= 0:  X = R_i,   Y = R_q,   A = 0
   R_i <  0:  X = -R_i,  Y = -R_q,  A = 0x8000

and then runs 12 iterations, i = 0 to 11:

.. code-block:: text

   Y >= 0:  X' = X + (Y >>> i),  Y' = Y - (X >>> i),  A' = A + T_i
   Y <  0:  X' = X - (Y >>> i),  Y' = Y + (X >>> i),  A' = A - T_i

with A taken modulo 2^16 and the shifts arithmetic (rounded toward minus
infinity). The constants are ``T_i = round(65536*atan(2^-i)/(2*pi))``:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - T_i
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

X and Y stay below 2^23 in magnitude, so nothing saturates. An all-zero
sum gives A = 18,177 (every iteration sees Y = 0). The refined phase of
group k keeps the branch of ``theta_k``:

.. code-block:: text

   d     = (A - theta_k) mod 2^16
   e     = d[13:0] as a signed number            (-8192 to 8191)
   phi_k = (theta_k + e) mod 2^16

so ``phi_k`` is the angle of R_k moved by whole quarter turns into the eighth
of a turn on either side of ``theta_k``. Because ``theta_k`` is already
unwrapped, ``phi_k`` needs no unwrap of its own, and it is not carried to the
next word.

Cycle slips
-----------

A cycle slip is counted on the first-pass steps of `Unwrap`_ for every
format. Group k of a valid output word counts as a slip when

.. code-block:: text

   512*|delta_k| >= THRESH

with ``|delta_k|`` from 0 to 16 (a step of −16 counts as 16) and THRESH the
unsigned CPR_SLIP.THRESH. At the reset value 0x1C00 steps of 14 to 16
(39.4° to 45°) count. A THRESH of 0 counts every group, and one above
0x2000 counts none. The step of group 0 of the first output word after
reset is not tested, because it starts from ``b_(−1)`` = 16. THRESH is
registered at the port, and THRESH for word n is the value on the port 13
clocks after input word n+1, one clock before the steps of its groups are
formed. The count then waits with the word for the
refinement. Slips are counted whether CPR_EN is set or not, because the
phase search runs in both cases.

The refined phase is not tested. It lies within an eighth of a turn of
``theta_k`` and cannot change the branch, so any slip already shows in the
first pass.

``inc_slip_x`` and ``inc_slip_y`` carry the number of groups of the output
word that count as slips on X and Y, as 9-bit unsigned numbers, in the clock
in which the output word leaves (``cpr_valid_out`` high), and are zero in
every other clock. They are gated with the valid on the way into their last
register, so they leave the unit from a register. They are at most GROUPS (16 at LANES = 256), so they never
saturate. The register block adds them to CNT_SLIP_X and CNT_SLIP_Y, which
saturate at 2^32−1, and sets IRQ_STATUS.SLIP in the next clock when either
is non-zero.

Each group step is counted at most once. A carrier jump of J appears in the
first pass as J wrapped to the quarter turn, and the output turns by J minus
that step, a whole number of quarter turns. A jump of +50° is taken as a
step of −40°, so it counts once and turns the output by +90°. A jump of
+140° is also taken as −40°, so it counts once and turns the output by a
half turn. A jump of an exact multiple of a quarter turn, 180° included, is
not seen and not counted, because every format is symmetric under a quarter
turn. The quarter-turn ambiguity is left to the FEC framer.

A jump is taken in one step when it is sharp at the unit and falls between
two groups. A jump of the receiver's carrier reaches the bulk CD filter after
it has happened, and the filter spreads it over the memory of the link
(about ten symbols at 300 ps/nm), so two groups usually share it. Each of
their steps is then tested on its own. A share below THRESH is not counted
and enters the frequency increment, and the shares decide the quarter turn
between them. A jump of the transmitter's carrier passes the dispersion with
the signal and stays sharp after the compensation.

Frequency increment
-------------------

For every valid output word the unit sends the FOE the phase the carrier
has turned through over the word, measured on the first-pass steps of
`Unwrap`_. For each polarization it adds the steps ``delta_k`` of groups
k = 0 to GROUPS−1 of the word, group 0 stepping from the last group of the
previous output word, so the word boundary is counted once in every word. A
step is left out (counts zero) when

- it counts as a cycle slip, ``512*|delta_k| >= THRESH`` with the THRESH of
  `Cycle slips`_, sampled in the same clock, or
- it is the step of group 0 of the first output word after reset.

The sums of X and Y are 9 bits signed (−256 to 240), and the increment is
their sum

.. code-block:: text

   I = sum_x + sum_y      (10 bits signed, -512 to 480, in 2^-7 turn)

A residual frequency of f turn per symbol gives I of about 2·SYMS·128·f.
The unwrap is not changed: ``theta`` adds every step, slips included, and
a slip is only counted. Leaving a step out of the unwrap would turn every
later symbol by an angle that is not a quarter turn, which no ambiguity
resolution removes.

The increment does not depend on CPR_EN or on the format. The test phases
and the carried phase are the same for every format, so the step across a
format commit is taken like any other. The window of the groups next to the
commit is shorter (see `Phase search`_), which makes their steps noisier
but not biased. Gaps in ``cpr_valid_in`` do not change the increments.

The increment of output word n is on ``cpr_ft_inc`` with ``cpr_ft_valid``
high in the clock 18 clocks after input word n+1 was on ``cpr_x_in``, 31
clocks before the output word leaves. ``cpr_ft_valid`` is high for one
clock per output word, and ``cpr_ft_inc`` holds its value until the next
increment. Both leave registers.

Derotation
----------

The applied angle of group k is ``phi_k`` of `Refinement`_ for a 64QAM
output word and ``theta_k`` for the other formats when CTRL_EFF.CPR_EN is
set, and 0 when it is clear. It is reduced to a 10-bit index
``a = ((theta + 32) >> 6) mod 1024``, with quadrant ``q = a[9:8]`` and fine
index ``f = a[7:0]``. The fine table holds, for f = 0 to 255,

.. code-block:: text

   C_f = round(2048 * cos(2*pi*f/1024))
   S_f = round(2048 * sin(2*pi*f/1024))

as 13-bit signed numbers (C_0 = 2048). ``rtl/include/gen_cpr_tables.py``
writes this table into ``ldb_cpr_fine_table.vh`` and the test phases into
``ldb_cpr_test_table.vh``. Each symbol z of group k becomes

.. code-block:: text

   v_i = round_sat(z_i*C_f + z_q*S_f, 11, 12)
   v_q = round_sat(z_q*C_f - z_i*S_f, 11, 12)

and the output y is v turned by (−j)^q:

.. list-table::
   :header-rows: 1

   * - q
     - y_i
     - y_q
   * - 0
     - v_i
     - v_q
   * - 1
     - v_q
     - −v_i
   * - 2
     - −v_i
     - −v_q
   * - 3
     - −v_q
     - v_i

With CPR_EN clear the output equals the input, except that an input of
−2048 leaves as −2047. CPR_EN is not tied to words. It is sampled in the
clock in which the applied angles are formed, 4 clocks before the output
word leaves.

Decision-directed error
-----------------------

For each update symbol y of the output word (per polarization), the
decision â uses the slicer of `Phase search`_ with the word's format, and
the error is ``ε = â − y`` (13 bits signed, no saturation). It is turned
back by the exact conjugate of the CPR rotation, quadrant first:

.. list-table::
   :header-rows: 1

   * - q
     - r_i
     - r_q
   * - 0
     - ε_i
     - ε_q
   * - 1
     - −ε_q
     - ε_i
   * - 2
     - −ε_i
     - −ε_q
   * - 3
     - ε_q
     - −ε_i

then by the fine table values of the same group,

.. code-block:: text

   w_i = round_sat(r_i*C_f - r_q*S_f, 11, 13)
   w_q = round_sat(r_q*C_f + r_i*S_f, 11, 13)

and last by the conjugate of the FOE rotation (c, s) that came with the
symbol on ``cpr_rot_in``,

.. code-block:: text

   err_i = round_sat(w_i*c - w_q*s, ROT_SHIFT, 12)
   err_q = round_sat(w_q*c + w_i*s, ROT_SHIFT, 12)

The FOE derotated the symbol as ``round_sat(z·(c − j·s), 11, 12)``, so this
is its exact conjugate with the same table values. For 64QAM the decision
and both rotations are those of the refined phase that was applied to the
output word. The error of output word n leaves on ``cpr_err_x`` and
``cpr_err_y`` six clocks after output word n, with ``cpr_err_valid`` high,
in the layout of the MIMO error port. That is 55 clocks after input word
n+2 and, with the 7 clocks of the FOE, 62 clocks after the MIMO output word
n+2, inside the 80 clocks that the MIMO update allows. The update delay of
the MIMO therefore stays at D_UPD = 103 valid words. With CPR_EN clear the
CPR part is the identity (q = 0, C = 2048, S = 0), so only the FOE rotation
is undone.

Commit token
------------

FORMAT and CPR_WIN are taken at the input with the word that carries the
token. Both are registered at the port and sampled in the clock in which
that word is on ``cpr_x_in``. The word that carries the token,
and every later word, is sliced with the new format and its window uses the
new m, and each word keeps both through the unit. Because a window never
mixes formats (see `Phase search`_), the output word that carries the
token, and every later one, is computed entirely with the new format. The
refinement of an output word uses the m of its own first-pass window.

``commit_now`` loads both active copies at once, gives every word that
has not reached the window sums the new m, and clears the token of every
word inside the unit. A word held for look-ahead keeps the format it was
sliced with. The word held for the refinement has already passed its
first-pass window, so it also keeps its m. The window copies of the
estimator groups (see `Fan-out`_) take the new m one clock after
``commit_now``. This is exact because the register block issues
``commit_now`` only while the input is stalled, when the unit holds no
valid word but the two held for look-ahead, and the next word reaches the
window stage at least 7 clocks later.

Delay line and latency
----------------------

The symbols of each valid input word are written into two delay lines at
the next address of a 6-bit counter. The first holds 32 words of
``48*SYMS`` bits at the low five bits of the address and is read for the
first-pass derotation, at most 20 words after the write. The second holds
64 words of ``48*SYMS + 2*ROT_W*UPD`` bits, the FOE rotation values
included, and is read for the output derotation, at most 46 words after the
write. Neither wraps. The address counter is reset to 0 and advances on
valid words.

Each line is built from 1R1W RAMs (``ldb_ram_1r1w``) of at most 32 symbols
of one polarization, and the second line has one more RAM for the rotation
values. Each RAM has its own registered copy of the write enable, write
address, read enable and read address. The read takes place one clock
before the data is used, and the read data is registered, so the row select
inside the RAM wrapper does not lead into the derotation products.

Stages are counted in clocks from the arriving input word, which is on
``cpr_x_in`` in the clock before stage 0. Stages 0 to 6 work on that word,
stages 7 to 28 on the word held for look-ahead before it, and stages 29 to
54 on the word held for the refinement. For output word n, stages 7 to 28
therefore follow input word n+1, and stages 29 to 54 follow input word n+2.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Input register, delay-line writes. Each symbol of the estimator
       (``ldb_cpr_dist``) holds its own copy of the input register, so the
       products of stage 1 start next to it.
   * - 1
     - Products of each component with the cosine and sine of the 17 steps
       k = |b−16| (the rounding half is added to the cosine products).
   * - 2
     - Test rotation u for every test phase, one sum of two products.
   * - 3
     - Slice and quantized error e.
   * - 4
     - Distance d.
   * - 5, 6
     - Group sums, then the group history advances.
   * - 7, 8
     - Window sums.
   * - 9 to 13
     - Argmin over 32 test phases.
   * - 14
     - Wrapped steps delta, slip test of every group, steps kept for the
       increment.
   * - 15
     - Prefix level 1, slips of the word counted, increment sums of four
       groups.
   * - 16
     - Prefix level 2, increment sum of each polarization.
   * - 17
     - Prefix level 3, increment of the word into ``cpr_ft_inc``.
   * - 18
     - Prefix level 4. First delay-line read.
   * - 19
     - Group phases theta and the carried phase. First delay-line data
       registered.
   * - 20 to 23
     - First-pass derotation by theta (table, products, rounding, quadrant).
   * - 24
     - 64QAM decision levels a.
   * - 25
     - Products of z with the levels.
   * - 26
     - Products p.
   * - 27, 28
     - Group sums C, then the refinement history advances and the word is
       held for the refinement.
   * - 29, 30
     - Refinement sums R of the held word, with the group sums C of the
       word behind it as the next word.
   * - 31
     - CORDIC half turn.
   * - 32 to 43
     - CORDIC iterations 0 to 11, which give the difference d. Second
       delay-line read in stage 43.
   * - 44
     - Refined phase phi and the choice of the applied phase. Second
       delay-line data registered.
   * - 45
     - Applied angle and table look-up.
   * - 46
     - Derotation products.
   * - 47
     - Round and saturate.
   * - 48
     - Quadrant turn, output register, slip increments.
   * - 49 to 54
     - Decision-directed error.

The latency is 49 clocks from input word n+2 to output word n, and the
delay is two valid words, for every LANES, format and window. With
back-to-back words output word n leaves 51 clocks after input word n. The
decision-directed error of output word n follows 6 clocks later. The budget
at LANES = 256 is 56 clocks.

After reset no word leaves until the third valid input word has arrived.
Gaps in ``cpr_valid_in`` do not change the output words. Reset clears the
valid and token tags, the word history, the presence marks of both held
words, the active copies (QPSK and M1 = 7), the delay-line address,
``theta_c``, ``b_(−1)``, the mark of the first step, ``cpr_ft_inc`` and
``cpr_ft_valid``.

Fan-out
-------

Settings and selects reach the symbol and group slices through registered
fan-out trees (``ldb_fanout``), in which no register drives more than 32
slices. Each copy is loaded in the same clock as the register it replaces,
from the tag of the stage before, so the latency and every word's settings
are unchanged.

.. list-table::
   :header-rows: 1

   * - Signal
     - Copies per polarization at LANES = 256
     - Slices per copy
   * - FORMAT of the word, stage 1, to the distance slices
     - 4
     - 32 symbols
   * - Valid, window terms and format match of the arriving word, stage 6,
       with ``commit_now``
     - 16
     - one group of 32 test phases
   * - Write enable and address of the delay lines, stage 0
     - 8 (and 1 for the rotation values)
     - 32 symbols
   * - Read enable and address of each delay line
     - 4 per line (and 1 for the rotation values)
     - 32 symbols

Each estimator group keeps its own copy of the window terms and the format
match of the word held for look-ahead, loaded when its copy of the stage 6
valid is set. The refinement, the output derotation and the
decision-directed error have at most 16 groups or 16 update symbols per
polarization, so they take their settings straight from the tag registers.

Synthesis
---------

The unit is synthesized alone at reduced LANES for the slow corner of
ASAP7 with the constraints of the synthesis page. The slack is the
synthesis estimate of the layout, not a routed result.

.. list-table::
   :header-rows: 1

   * - LANES
     - Cells
     - Registers
     - Area (µm²)
     - Slack (ps)
     - Longest path
     - Measured by
   * - 16
     - 393,032
     - 70,104
     - 60,039
     - +5
     - Format copy of a symbol to the slicer of a test phase
     - ``make synth UNIT=ldb_cpr LANES=16``
   * - 64
     - 1,615,515
     - 274,684
     - 243,203
     - +33
     - First delay-line read to the first-pass derotation products
     - ``make synth UNIT=ldb_cpr LANES=64``

The products of the conjugate fine rotation in the error return are split
at bit 6 of the table value and joined with the rounding in the next stage,
as the FOE products are. Without the split, one table word drives the
products of eight lanes and the path missed the clock by 34 ps at 64
lanes. Full width was not run. The row at 64 lanes was measured before the
fan-out trees and the registered delay-line reads. At 16 lanes, with the
trees and with the delay lines read straight into the derotation, the
worst path ran from the row select of a RAM wrapper to the derotation
products with 7 ps to spare. The row at 16 lanes is with the registered
reads and the frequency increment.

At 256 lanes the unit was built from its blocks as in the full-width
synthesis, with the estimator and the refinement timed from their models
(``make synth LANES=256 SYN_TREE="ldb_cpr_dist ldb_cpr_est:ldb_cpr_dist
ldb_cpr_refine ldb_cpr:ldb_cpr_est,ldb_cpr_refine"``). The run builds and
times every block of that tree and then stops at the link, which needs
``ldb_top``. The slack with the units is that of the netlist linked with the
models of its units, with ideal clocks and no buffering.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 256
     - Cells
     - Slack (ps)
     - Slack with its units (ps)
     - Worst path
   * - ``ldb_cpr_dist``
     - 15,071
     - +9
     -
     - ``format_s2`` to the error of a test phase
   * - ``ldb_cpr_est``
     - 437,142
     - +83
     - +527
     - A group copy of the window settings to the window sums
   * - ``ldb_cpr_refine``
     - 171,698
     - +15
     -
     - ``term_en_s28`` to the refinement sums
   * - ``ldb_cpr``
     - 928,827
     - +30
     - +219
     - Table value of a derotation group to the products of its symbols

Before the fan-out trees, the same slack of ``ldb_cpr`` with its units was
−8,059 ps, from the row select of the first delay line to the first-pass
derotation products.

The row of ``ldb_cpr_refine`` is with the held word of the refinement
(``make synth UNIT=ldb_cpr_refine LANES=256``). Before it the block had
167,924 cells and +22 ps on the same path. At 16 lanes the block alone has
10,086 cells and +188 ps (``make synth UNIT=ldb_cpr_refine LANES=16``). The
other rows of the table were measured before the held word and were not run
again.

Tests
-----

The unit tests in ``dv/cpr`` compare every output word, token, phase
readback, slip increment and error word, and the clock in which each
leaves, exactly with a NumPy model written from this page
(``dv/cpr/cpr_model.py``). ``dv/cpr/gen_cases.py`` and
``dv/cpr/gen_phase_cases.py`` write the cases into ``build/cases/cpr`` when
``make cases`` runs, and check on the model itself what each case is meant
to show. A symbol error rate is taken once
the quarter-turn ambiguity of each stretch without a slip is removed
against the transmitted symbols.

The ``cpr``, ``cpr_l32``, ``cpr_l64`` and ``cpr_l128`` cases have a carrier phase drifting through
several quarter turns with a random walk and noise, random gaps in
``cpr_valid_in``, commits of every format and window under traffic, CPR_EN
cleared over a stretch, a commit by ``commit_now`` in an input stall, and a
reset for two clocks in the middle of back-to-back words. CPR_SLIP is 0
around the reset, so that every group step counts but the first after it,
and 0x0C00 over another stretch. Their symbol
error rate must stay at or below 2% in every segment of format and window.
The other cases are 64QAM at LANES = 64 with random gaps and the reset
value of CPR_SLIP. Each of them also requires that, in every stretch between
counted slips (two words on either side of a slip left out), the output
keeps its quarter turn and its symbol error rate is at most 1% above that of
a receiver that knows the carrier.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked on the model
   * - ``cpr``
     - LANES = 16, M1 from 0 to 7 (capped at m = 2), every format.
     - Symbol error rate.
   * - ``cpr_l32``
     - LANES = 32, M1 from 0 to 7 (capped at m = 4), every format.
     - Symbol error rate.
   * - ``cpr_l64``
     - LANES = 64, M1 from 0 to 7, every format.
     - Symbol error rate.
   * - ``cpr_l128``
     - LANES = 128, M1 from 0 to 7, every format.
     - Symbol error rate.
   * - ``cpr_drift45``
     - M1 = 7 (W = 64), 22 dB, carrier drifting from 30° to 60° on X and
       from 60° to 30° on Y across the wrap of the test phases.
     - No slip counted.
   * - ``cpr_boundary``
     - M1 = 7, 22 dB, static carrier at the midpoint between neighbouring
       test phases, each of the 32 held for 8 words in turn.
     - No slip counted.
   * - ``cpr_walk``
     - M1 = 3, 22 dB, carrier random walk of 0.004 rad RMS per symbol.
     - The stretch rule only.
   * - ``cpr_jumps``
     - M1 = 7, 22 dB, carrier steps of +50°, −50° and +140° at words 60,
       120 and 180.
     - Each step counted exactly once, within two words, and the output
       turned by +90°, −90° and 180° after it.
   * - ``cpr_clean``
     - M1 = 7, 20 dB, static carrier.
     - No slip counted.
   * - ``cpr_windows``
     - M1 from 0 to 7 for 25 words each, set by commits under traffic,
       22 dB, slow drift.
     - No slip counted, and the symbol error rate of every window within
       1% of the known carrier (3% for m = 1, because 8 symbols are too
       few for 64QAM at this SNR).
   * - ``cpr_last_groups``
     - M1 = 7 (W = 64), 20 dB, carrier drifting by 25° on X and by −20° on
       Y over 160 words.
     - The RMS phase error of the applied phases differs by at most 10 %
       between the four group positions of a word.
   * - ``cpr_drift45_l16``, ``cpr_boundary_l16``
     - The drift and boundary cases at LANES = 16 (m = 2), with four times
       the words.
     - As at LANES = 64. The quarter turn is judged over four words.

The model-comparison tests (``cprm``, ``cprm_q64``, ``cprm_q64_l64`` and
``cprm_q64_w64_l64`` with M1 = 7 at LANES = 64) compare every output word,
slip count and error word with the bit-true model. A token dropped by
``commit_now`` is not exercised by these tests.
