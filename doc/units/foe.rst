Frequency offset
================

The frequency-offset unit (``ldb_foe``) removes the offset between the
transmit laser and the local oscillator. A parallel NCO of S = LANES/2 lanes
gives every symbol its phase, and the derotator turns both polarizations by
it. The estimator works on the symbols as they arrive from the equalizer,
before derotation. It raises the product of neighbouring symbols to the
fourth power, averages over 2^LOG2_AVG valid words and takes the angle with
a pipelined CORDIC, so no divide is needed. The estimate sets the frequency
directly during acquisition (FOE_CTRL.ACQ = 1) or through a first-order
loop (ACQ = 0). While tracking (TRACK = 1) the estimator is frozen, and a
decision-aided loop moves the frequency by the phase increments that the
carrier phase recovery measures on every word.

Frequencies and phases are fractions of a turn in two's complement. The NCO
frequency F and the estimate E are in units of 2^−24 turn per symbol, so
one LSB is 3.66 kHz at 61.44 GBd and ±2.5 GHz is ±682,667. The estimator
covers ±1/8 turn per symbol (±7.68 GHz). The decision-aided loop carries F
with four fraction bits, F' = 16·F + F_frac in units of 2^−28 turn per
symbol, and the NCO uses F alone.

Ports
-----

``SYM_BUS_W`` is ``24*S``. ``UPD`` is the number of update symbols of the
MIMO page, and the rotation values of symbols 0 to UPD−1 leave with each
word.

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
   * - ``commit_now``
     - in
     - 1
     - Drops a token in flight. The unit has no shadow fields.
   * - ``cfg_eff_foe_en``
     - in
     - 1
     - CTRL_EFF.FOE_EN.
   * - ``cfg_foe_ctrl_log2_avg``, ``cfg_foe_ctrl_gain_shift``
     - in
     - 4
     - FOE_CTRL fields.
   * - ``cfg_foe_ctrl_acq``
     - in
     - 1
     - FOE_CTRL.ACQ.
   * - ``cfg_foe_ctrl_track``, ``cfg_foe_ctrl_freeze``
     - in
     - 1
     - Effective TRACK and FREEZE (`Decision-aided tracking`_).
   * - ``cfg_foe_track_gain``
     - in
     - 8
     - FOE_TRACK.GAIN, 0 to 96.
   * - ``cfg_foe_freq``, ``foe_freq_wr``
     - in
     - 24, 1
     - FOE_FREQ write value and pulse.
   * - ``st_foe_est``, ``st_foe_freq``
     - out
     - 24
     - FOE_EST and the frequency in use (read at FOE_FREQ).
   * - ``st_foe_track_sum``
     - out
     - 28
     - FOE_TRACK_SUM.
   * - ``foe_ft_inc``, ``foe_ft_valid``
     - in
     - 10, 1
     - Phase increment of a word and its valid, from ``cpr_ft_inc`` and
       ``cpr_ft_valid`` of the CPR.
   * - ``foe_x_in``, ``foe_y_in``
     - in
     - SYM_BUS_W
     - Symbol words from the equalizer.
   * - ``foe_valid_in``, ``foe_token_in``
     - in
     - 1
     - Valid and commit token of the input words.
   * - ``foe_x_out``, ``foe_y_out``
     - out
     - SYM_BUS_W
     - Derotated symbol words.
   * - ``foe_valid_out``, ``foe_token_out``
     - out
     - 1
     - Valid and commit token of the output words.
   * - ``foe_rot_out``
     - out
     - ``26*UPD``
     - Rotation values of update symbol k: cosine c at ``[26*k +: 13]``,
       sine s at ``[26*k+13 +: 13]``, the same for X and Y.

Port stage
----------

Every input but ``foe_ft_inc`` and ``foe_ft_valid`` is registered at the
port before any logic, so the unit works one clock behind its ports. The
valid is registered as separate copies straight from the port, one for every
32 power slices of the estimator, one for its sums and flags, one for its
CORDIC and one for the frequency loop and the derotator, so that no register
drives more than 32 slices. In the rest of this page the clock of a word is
the clock after the word is on the input ports. The settings, ``commit_now``
and a FOE_FREQ write are delayed with the words, so every word meets the
same settings and the same write as on the ports.

A FOE_CTRL write that completes in clock W (register block page, APB access)
brings LOG2_AVG and GAIN_SHIFT to the ports in clock W + 1. ACQ, TRACK and
FREEZE, like FOE_EN from a CTRL write, leave the register block through a
register of the effective fields (register block page, Effective fields)
and reach the ports in clock W + 2, so the fields of one write reach the
words one clock apart. In manual mode a value written while words flow is
first used as the table gives, with words counted on the input ports.

.. list-table::
   :header-rows: 1

   * - Field
     - First use of a value written while words flow
   * - LOG2_AVG
     - The first word in clock W + 1 or later.
   * - GAIN_SHIFT
     - The first E formed in the clock of a word that was on the ports in
       clock W + 1 or later.
   * - ACQ
     - The first frequency update in the clock of a word that was on the
       ports in clock W + 2 or later.
   * - TRACK, FREEZE, FOE_EN
     - The first word in clock W + 2 or later.

NCO and derotator
-----------------

Words are numbered in the order they arrive at the unit. Word n uses the
frequency F_n and the phase P_n of its symbol 0, and symbol k has the phase

.. code-block:: text

   phi_k = (P_n + k·F_n) mod 2^24
   P_(n+1) = (P_n + S·F_n) mod 2^24

so the recurrence is a single addition. The phase picks an entry of a table
of 1024 values, ``p_k = ((phi_k + 2^13) mod 2^24) >> 14``, and

.. code-block:: text

   c = round(2048·cos(2π·p/1024))
   s = round(2048·sin(2π·p/1024))

13 bits signed, with c = 2048 and s = 0 at p = 0. No entry lies within 10^−6
of a rounding tie, so double precision gives the table exactly. The unit
stores the 257 values ``round(2048·sin(2π·i/1024))`` for i = 0 to 256 in
``rtl/include/ldb_foe_tables.vh``, which ``rtl/include/gen_foe_tables.py``
writes, and reaches the other quadrants by symmetry. Each symbol z becomes

.. code-block:: text

   y_re = round_sat(z_re·c + z_im·s, 11, 12)
   y_im = round_sat(z_im·c − z_re·s, 11, 12)

that is y = z·(c − j·s) / 2048. The carrier phase recovery undoes it for the
update symbols by multiplying with (c + j·s), using the values on
``foe_rot_out``.

FOE_EN is taken with each word at the input. With FOE_EN clear the word
uses p = 0 for every symbol, so it leaves unchanged (an input part of −2048
leaves as −2047) with the same latency, its rotation values are (2048, 0),
and the next word starts from P = 0. Word 0 after reset has P = 0 and F = 0.

Estimator
---------

Every symbol z of both polarizations is paired with the symbol before it, q
(symbol k−1, or for k = 0 the last symbol of the previous valid word of the
same polarization). For the first word after reset q of symbol 0 is zero.

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
     - Result
   * - Difference
     - ``v_re = z_re·q_re + z_im·q_im``, ``v_im = z_im·q_re − z_re·q_im``,
       exact, then ``round_sat(v, 8, 16)``
     - v, 16 bits
   * - Square
     - ``w_re = v_re² − v_im²``, ``w_im = 2·v_re·v_im``, exact, then
       ``round_sat(w, 16, 16)``
     - w, 16 bits
   * - Fourth power
     - ``u_re = w_re² − w_im²``, ``u_im = 2·w_re·w_im``, exact, then
       ``round_sat(u, 4, 20)``
     - u, 20 bits
   * - Word sum
     - Sum of u over the S symbols of both polarizations, exact
     - 21 + log2(S) bits
   * - Block sum
     - Sum of the word sums over the block, exact
     - 44 bits
   * - CORDIC input
     - ``round_sat(block sum, LOG2_AVG, 28)``
     - x, y, 28 bits

Blocks are counted at the input. A word with the block counter at zero
starts a block, and a word is the last of its block when the counter has
reached 2^LOG2_AVG − 1 or more, LOG2_AVG being taken with that word. The
counter then restarts at zero, and otherwise it counts up. It is zero after
reset. The LOG2_AVG of the last word also sets the shift of the CORDIC
input.

CORDIC
~~~~~~

The angle of (x, y) is found in 22-bit units of 2^−22 turn, with x and y
carried at 31 bits. If x < 0, x and y are negated and the angle starts at
−2^21 (half a turn), else at 0. Then for i = 0 to 19, using the values
before the step,

.. code-block:: text

   y >= 0:  x ← x + (y >>> i),  y ← y − (x >>> i),  θ ← θ + T_i
   y <  0:  x ← x − (y >>> i),  y ← y + (x >>> i),  θ ← θ − T_i

with θ wrapping at 22 bits and ``T_i = round(2^22·atan(2^−i)/(2π))``, also
generated into ``ldb_foe_tables.vh``. The angle θ of the fourth power is four
times the phase step, so the estimate in 2^−24 turn per symbol is θ itself,
sign-extended to 24 bits: E = θ.

Frequency update
~~~~~~~~~~~~~~~~

In the clock that forms E, the difference ``d = E − F`` is taken with the
frequency of that clock (25 bits), together with GAIN_SHIFT. One valid word
later the frequency becomes

.. code-block:: text

   ACQ = 1:  F ← E
   ACQ = 0:  F ← (F + round_sat(d, GAIN_SHIFT, 24)) mod 2^24

ACQ and FOE_EN are taken in the clock of the change. ACQ is FOE_CTRL.ACQ
in manual mode and the sequencer's value in automatic mode. With
FOE_EN clear the frequency is not changed by the estimator, but the
estimator keeps running and FOE_EST follows it. With TRACK or FREEZE set
(`Decision-aided tracking`_) the estimator update is dropped, and FOE_EST
still follows the estimator. An update that sets F also clears F_frac.

A ``foe_freq_wr`` pulse loads ``cfg_foe_freq`` into F at the next valid
input word in a later clock, and clears F_frac. That word still uses the
old frequency and the next word uses the written one. The write wins over
an update in the same clock, and the update of the next valid word is
discarded as well, because its difference was taken from the old
frequency. A write is taken whatever FOE_EN, TRACK and FREEZE.

Decision-aided tracking
~~~~~~~~~~~~~~~~~~~~~~~

Once per output word the CPR sends the increment I_n of word n, the sum over
both polarizations of the wrapped phase steps between its groups, in units
of 2^−7 turn, with steps beyond the slip threshold left out (CPR page,
Frequency increment). I_n is 10 bits signed. Word n of the CPR is word n of
the FOE, because the FOE delays no valid word. A residual frequency of f
turn per symbol gives I_n of about 2·SYMS·128·f, so the correction

.. code-block:: text

   c_n = (GAIN · I_n) · 2^(7 − log2(SYMS))

in units of 2^−28 turn per symbol moves F by GAIN/8192 of the residual.
GAIN is the unsigned FOE_TRACK.GAIN (8 bits, 0 to 96), the product is
exact (18 bits signed) and the scaling is a left shift by 0 at LANES = 256
up to 4 at LANES = 16, so c_n is exact in 22 bits and nothing is rounded.

The loop delay is D_FT = 60 valid words (``FOE_D_FT`` in
``rtl/include/ldb_params.vh``). Correction c_n is taken in the update of
valid input word n + D_FT − 1, so word n + D_FT is the first to use it. In
the clock of word m the frequency becomes

.. code-block:: text

   F' ← (F' + c_(m − D_FT + 1)) mod 2^28
   F = F'[27:4],  F_frac = F'[3:0]

when all of these hold in that clock, and the correction is dropped
otherwise:

- FOE_EN is set, TRACK is set and FREEZE is clear,
- no FOE_FREQ write is taken with word m,
- m is at least D_FT − 1 counted from word 0 after reset,
- the hold count H is zero.

H keeps the loop from applying corrections of words that were measured
with a frequency it did not set. It is loaded with D_FT at every valid word
that takes a FOE_FREQ write, that is taken with FOE_EN clear, or whose
estimator update is applied to F (`Frequency update`_). At every other valid word
it counts down by one, stopping at zero. The test above uses H as it was
before the word. After such an event at word m the corrections of words up
to m + 1 are dropped, and c_(m+2) at word m + D_FT + 1 is the first applied.
H is zero after reset.

TRACK is FOE_CTRL.TRACK in manual mode and the sequencer's value in
automatic mode (set from RADIUS on, in DD and LOCKED). FREEZE is
FOE_CTRL.FREEZE in manual mode and zero in automatic mode. Both are taken in
the clock of the word. With TRACK set the estimator never changes F. With
FREEZE set only a FOE_FREQ write changes F, H counts as usual, and the
corrections of the frozen words are dropped.

``st_foe_track_sum`` (FOE_TRACK_SUM) is the sum of the applied corrections
modulo 2^28, in units of 2^−28 turn per symbol. It is cleared when F is set
by a write or by the estimator, and at reset.

The loop is first order, with F as the integrator. With the loop delay of
D_FT words it is stable for GAIN up to 216 and free of overshoot up to
about 48, so GAIN is limited to 96, and the reset value 32 is near
1/(4·D_FT). A write of a larger value stores 96. A linear frequency drift
of r turn per symbol per word leaves a constant error of r·8192/GAIN turn
per symbol, which the CPR window absorbs.

The loop pulls in only over ±1/64 turn per symbol (±0.96 GHz), because a
group step spans 8 symbols and wraps at a quarter turn. A larger residual
is seen as its alias, and the loop settles 1/32 turn per symbol (1.92 GHz)
away from the offset. The acquisition estimate must therefore lie within
that range when TRACK is set.

Increment queue
~~~~~~~~~~~~~~~

The increment is registered at the input and once more behind it. In the
clock after its first register it is multiplied by the GAIN held in the port
stage, which is GAIN as it was on the port in the clock after the increment
arrived. In the clock after the product enters a queue of 64 entries, from
which it can be used one clock later. The queue is read at every valid input
word from word D_FT − 1 after reset on, whether the correction is applied or
dropped, so word m always meets c_(m − D_FT + 1).

The CPR sends I_n 25 clocks after FOE input word n + 1 is on the ports, so
c_n can be used 29 clocks after that. Word n + D_FT − 1 is taken at least
D_FT − 1 clocks after word n + 1 is on the ports, so every correction waits
in the queue for its word, and gaps in ``foe_valid_in`` change neither F nor
any output word. The 30 clocks to spare allow port registers on the path. At
most D_FT − 1 products wait.

The FOE has no format. A format commit changes nothing in the loop, and the
increments across it are formed as at any other word (CPR page). With TRACK
clear the queue is read all the same, so the loop starts from current
increments when TRACK is set.

Loop delay
~~~~~~~~~~

Each stage of the estimator advances only on a valid input word. The last
word of a block is word n. E is formed in the clock of word n + 33 and
FOE_EST shows it from the next clock. The frequency changes in the clock of
word n + 34, so the loop delay is D = 35 valid words: word n + 35 is the
first that uses the new frequency.

.. list-table::
   :header-rows: 1

   * - Valid word of the clock
     - Work
   * - n
     - Input word and the last symbol of the word before registered.
   * - n + 1
     - Products of v, v rounded.
   * - n + 2, n + 3
     - Products of w, w rounded.
   * - n + 4, n + 5
     - Products of u, u rounded.
   * - n + 6 to n + 9
     - Word sum, four terms per level over four levels.
   * - n + 10
     - Block sum.
   * - n + 11
     - CORDIC input.
   * - n + 12
     - Half-turn step.
   * - n + 13 to n + 32
     - CORDIC steps 0 to 19.
   * - n + 33
     - E and d.
   * - n + 34
     - F changed.

Derotator pipeline
------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Port
     - Input word, valid copies, token, settings and FOE_FREQ write
       registered.
   * - 0
     - P_n, F_n and FOE_EN taken with the input word into one copy for
       every 32 lanes, P and F advanced.
   * - 1
     - Symbol phases and table indices.
   * - 2
     - Table values.
   * - 3
     - Real products.
   * - 4
     - Sums with the rounding half.
   * - 5
     - Shift and saturation into the output register.

Output word n leaves 7 clocks after input word n, and the delay is zero
valid words. The token leaves with its word, and ``commit_now`` clears the
token of every word inside the unit.

Reset
-----

P, F, F_frac, E, the block counter, the write request, the port registers
of the valid, the token, the settings and the FOE_FREQ write, the stage 0
copies of P_n, F_n and FOE_EN, the valid and token bits of every stage, the
increment queue (empty), its word count, H and FOE_TRACK_SUM are reset to
zero. Symbol, product and sum registers are not
reset, and the block sum is cleared by the first word of each block.

Unit tests
----------

The tests run at LANES = 16 unless named ``_l64``. A word-level C model of
this page (``dv/mimo/foe_gold.c``) gives the expected output words,
rotation values, and the frequency and estimate seen with every input word,
and all of them are compared exactly. The input is QPSK at 20 dB SNR with the
named offset. FOE_EN rises at word 5, FOE_FREQ is written before word 2,
ACQ is set for 300 words and the loop then tracks with GAIN_SHIFT 2 and
LOG2_AVG 6. The final frequency must lie within 30 MHz of the offset.

.. list-table::
   :header-rows: 1

   * - Test
     - Offset
     - Gaps
   * - ``foe_zero``
     - 0
     - 30%
   * - ``foe_p2000``, ``foe_m2000``
     - +2 GHz, −2 GHz
     - none, 30%
   * - ``foe_p2500``, ``foe_m2500``
     - +2.5 GHz, −2.5 GHz
     - 30%, none
   * - ``foe_l64``
     - +2 GHz at LANES = 64, LOG2_AVG 4
     - 20%
   * - ``foe_reset``
     - −2 GHz after a reset in mid-traffic
     - 30%
