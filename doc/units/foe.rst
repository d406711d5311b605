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
loop while tracking (ACQ = 0).

Frequencies and phases are fractions of a turn in two's complement. The NCO
frequency F and the estimate E are in units of 2^−24 turn per symbol, so
one LSB is 3.66 kHz at 61.44 GBd and ±2.5 GHz is ±682,667. The estimator
covers ±1/8 turn per symbol (±7.68 GHz).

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
   * - ``cfg_foe_freq``, ``foe_freq_wr``
     - in
     - 24, 1
     - FOE_FREQ write value and pulse.
   * - ``st_foe_est``, ``st_foe_freq``
     - out
     - 24
     - FOE_EST and the frequency in use (read at FOE_FREQ).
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
estimator keeps running and FOE_EST follows it.

A ``foe_freq_wr`` pulse loads ``cfg_foe_freq`` into F at the next valid
input word in a later clock. That word still uses the old frequency and the
next word uses the written one. The write wins over an update in the same
clock, and the update of the next valid word is discarded as well, because
its difference was taken from the old frequency.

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

Output word n leaves 6 clocks after input word n, and the delay is zero
valid words. The token leaves with its word, and ``commit_now`` clears the
token of every word inside the unit.

Reset
-----

P, F, E, the block counter, the write request, the stage 0 copies of P_n,
F_n and FOE_EN, and the valid and token bits of every stage are reset to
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
