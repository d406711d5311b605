Carrier phase recovery
======================

The carrier phase recovery (``ldb_cpr``) follows the frequency-offset
derotator. It estimates the carrier phase of each polarization by a blind
phase search with 32 test phases over a quarter turn, one estimate per group
of 8 symbols, unwraps the estimates across groups and words, and derotates
every symbol by the phase of its group. It also returns the
decision-directed error of the MIMO update symbols, turned back by the exact
conjugate of the FOE and CPR rotations applied to them.

The two polarizations are estimated independently with the same
arithmetic. A word holds SYMS = LANES/2 symbols per polarization, so it
holds GROUPS = SYMS/8 groups. Group k of a word is symbols 8k to 8k+7. The
window of a group reaches into the next word, so the unit holds one word of
look-ahead and output word n leaves with input word n+1.

The 64QAM refinement pass and the slip counter are not built yet. How the
refinement will use the first-pass phases is given under `Refinement`_.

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
input word n+1, which is 4 clocks before output word n leaves.

Derotation
----------

The applied angle of group k is ``theta_k`` when CTRL_EFF.CPR_EN is set and
0 when it is clear. It is reduced to a 10-bit index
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
clock in which the group phases are formed, 4 clocks before the output word
leaves.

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
is its exact conjugate with the same table values. The error of output word
n leaves on ``cpr_err_x`` and ``cpr_err_y`` six clocks after output word n,
with ``cpr_err_valid`` high, in the layout of the MIMO error port. It leaves
30 clocks after input word n+1, well inside the 87 clocks that the MIMO
update allows after its output word n+1. With CPR_EN clear the CPR part is
the identity (q = 0, C = 2048, S = 0), so only the FOE rotation is undone.

Commit token
------------

FORMAT is taken at the input. A word that carries the token, and every
later word, is sliced with the new format, and each word keeps its format
through the unit. Because a window never mixes formats (see `Phase
search`_), the output word that carries the token, and every later one, is
computed entirely with the new format. CPR_WIN acts only on the window sums
and is taken when the word that carries the token reaches the window stage,
so that word's window and every later one use the new m.

``commit_now`` loads both active copies at once and clears the token of any
word inside the unit. A word held for look-ahead keeps the format it was
sliced with.

Delay line and latency
----------------------

The symbols of each valid input word, with its FOE rotation values, are
written into a 1R1W RAM (``ldb_ram_1r1w``) of 32 words of
``48*SYMS + 2*ROT_W*UPD`` bits at the next address modulo 32. The address
counter is reset to 0 and advances on valid words. The symbols of word n are
read when its phases reach the derotation, at most 20 words later, so 32
words never wrap.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Input register, delay-line write.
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
     - Wrapped steps delta.
   * - 15 to 18
     - Prefix.
   * - 19
     - Group phases theta and the carried phase. Delay-line read.
   * - 20
     - Applied angle and table look-up.
   * - 21
     - Derotation products.
   * - 22
     - Round and saturate.
   * - 23
     - Quadrant turn, output register.
   * - 24 to 29
     - Decision-directed error.

The latency is 24 clocks from input word n+1 to output word n, and the
delay is one valid word, for every LANES, format and window. The
decision-directed error of output word n follows 6 clocks later. At LANES =
256 this leaves 32 clocks of the budget of 56 for the refinement.

After reset no word leaves until the second valid input word has arrived.
Gaps in ``cpr_valid_in`` do not change the output words. Reset clears the
valid and token tags, the word history, the active copies (QPSK and M1 = 7),
the delay-line address, ``theta_c`` and ``b_(−1)``.

Synthesis
---------

The unit was synthesized alone at reduced LANES for the slow corner of
ASAP7 (RVT cells, SS) with a clock of 2,083 ps, 150 ps of input delay and
400 ps of output delay, and the delay-line macros as black boxes. The
slack is the synthesis estimate of the layout, not a routed result.

.. list-table::
   :header-rows: 1

   * - LANES
     - Cells
     - Registers
     - Slack (ps)
     - Longest path
   * - 16
     - 326,000
     - 57,000
     - +32
     - Delay-line read to the derotation products
   * - 64
     - 1,417,000
     - 242,000
     - −66
     - FOE values to the split products of stage 28

At LANES = 64 the estimate of the whole design, with its longer wires and
nets of high fan-out, misses the clock by 3.2%. The FOE conjugate products
of stage 28 are split at bit 6 of the FOE value and added in stage 29, and
the path left is the fan-out of the registered FOE values. Full width was
not run.

Refinement
----------

The 64QAM refinement will decide each symbol of group j at the unwrapped
first-pass phase ``theta_j``, not at the quarter-turn index ``b_j``, and
form ``z·â*`` from that decision. Because neighbouring ``theta_j`` differ by
at most 45° after the unwrap, every group of a window sits on the same
quarter-turn branch and the products add coherently across the ±45° wrap of
the first phases, so no 90° correction per group is needed. The refined
phase of group k is ``theta_k`` plus the angle of the window sum relative to
``theta_k``, wrapped to ±1/8 turn, so it keeps the branch of ``theta_k`` and
the carried phase. Slips will be counted on the wrapped steps ``delta_k``
against CPR_SLIP.THRESH.

Tests
-----

The unit tests in ``dv/cpr`` compare every output word, token, phase
readback and error word, and the clock in which each leaves, exactly with a
NumPy model written from this page (``dv/cpr/cpr_model.py``).
``dv/cpr/gen_cases.py`` writes the cases into ``build/cases/cpr`` when
``make cases`` runs. The stimulus has a carrier phase drifting through
several quarter turns with a random walk and noise, random gaps in
``cpr_valid_in``, commits of every format and window under traffic, CPR_EN
cleared over a stretch, a commit by ``commit_now`` in an input stall, and a
reset for two clocks in the middle of back-to-back words. The generator also
checks that the model recovers the carrier, with a symbol error rate of at
most 2% in every segment of format and window once the quarter-turn
ambiguity is removed.

.. list-table::
   :header-rows: 1

   * - Test
     - LANES
     - Windows M1
     - Output words
   * - ``cpr``
     - 16
     - 0 to 7 (capped at m = 2)
     - 557
   * - ``cpr_l64``
     - 64
     - 0 to 7
     - 221

A token dropped by ``commit_now`` is not exercised by these tests.
