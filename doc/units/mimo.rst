2x2 MIMO equalizer
==================

The equalizer is a T/2-spaced 2x2 butterfly of complex FIR filters. It takes
LANES samples of 10 bits per polarization per clock from the last
back-propagation section and delivers LANES/2 symbols of 12 bits per
polarization per clock to the frequency-offset derotator. The filter
(``ldb_mimo_filter``) runs without stalls and holds one word of look-ahead.
The update engine (``ldb_mimo_update``) adapts the taps once per valid word
from U symbols of the word, with a fixed delay of D_UPD valid words between
the word that an update is computed from and the first word that uses it.
``ldb_mimo_eq`` connects the two and is the module placed in the chain.

Two outputs are formed from the two inputs,

.. code-block:: text

   x_out = sum_j h_xx[j]·x + h_xy[j]·y
   y_out = sum_j h_yx[j]·x + h_yy[j]·y

with 15 tap positions j = 0 to 14 per filter. Filters are numbered 0 XX,
1 XY, 2 YX and 3 YY, as in MIMO_TAP_SEL.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``
     - 256
     - Samples per polarization per clock. S = LANES/2 symbols per word.
   * - ``UPD``
     - min(16, LANES/4)
     - Update symbols per word (U). They are symbols 0 to U−1 of each
       output word.

The constants of the unit are in ``rtl/include/ldb_mimo_params.vh``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``MIMO_NTAPS``
     - 15
     - Tap positions per filter.
   * - ``MIMO_READ_DELAY`` (R)
     - 95
     - The update data of output word n is read with input word n + R.
   * - ``MIMO_D_UPD`` (D_UPD)
     - 103
     - Update delay in valid words.
   * - ``MIMO_DEPTH``
     - 128
     - Words in the delay line and in the error queue.
   * - ``MIMO_DD_DEADLINE``
     - 82
     - Clocks allowed for the decision-directed error (see `Error port`_).

Ports
-----

``ldb_mimo_eq`` has the ports below. ``SMP_BUS_W`` is ``20*LANES`` and
``SYM_BUS_W`` is ``24*S``.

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
     - Loads the active tap count at once and drops a token in flight.
   * - ``sh_mimo_taps``
     - in
     - 4
     - MIMO_TAPS as written.
   * - ``cfg_eff_mimo_mode``
     - in
     - 2
     - CTRL_EFF.MIMO_MODE.
   * - ``cfg_mimo_ctrl_mu_shift``
     - in
     - 4
     - MIMO_CTRL.MU_SHIFT.
   * - ``cfg_mimo_ctrl_init_spike``
     - in
     - 1
     - MIMO_CTRL.INIT_SPIKE.
   * - ``mimo_init``
     - in
     - 1
     - MIMO_CTRL.INIT write pulse.
   * - ``cfg_mimo_cma_r2``
     - in
     - 20
     - MIMO_CMA_R2.
   * - ``cfg_mimo_tap_sel_filter``, ``cfg_mimo_tap_sel_tap``
     - in
     - 2, 4
     - MIMO_TAP_SEL fields.
   * - ``cfg_mimo_tap_data``, ``mimo_tap_wr``
     - in
     - 32, 1
     - MIMO_TAP_DATA write value (RE in bits 15:0) and write pulse.
   * - ``st_mimo_tap``
     - out
     - 32
     - The selected tap in use, as MIMO_TAP_DATA reads it.
   * - ``mimo_x_in``, ``mimo_y_in``
     - in
     - SMP_BUS_W
     - Sample words from the last section.
   * - ``mimo_valid_in``, ``mimo_token_in``
     - in
     - 1
     - Valid and commit token of the input words.
   * - ``mimo_x_out``, ``mimo_y_out``
     - out
     - SYM_BUS_W
     - Symbol words to the derotator.
   * - ``mimo_valid_out``, ``mimo_token_out``
     - out
     - 1
     - Valid and commit token of the output words.
   * - ``mup_dd_err_x``, ``mup_dd_err_y``
     - in
     - ``24*UPD``
     - Decision-directed errors of one word (see `Error port`_).
   * - ``mup_dd_valid``
     - in
     - 1
     - The error words are valid.

``ldb_mimo_filter`` and ``ldb_mimo_update`` are connected inside
``ldb_mimo_eq`` by the taps in use (60 complex taps of 16 bits), the tap mask
of the window being loaded, the input valid, and the update windows and
output symbols that leave with each output word.

Filter
------

Samples are numbered across words, so sample m = LANES·n + l is lane l of
valid input word n. Output word n holds the symbols at the even samples of
input word n. Symbol k (0 to S−1) sits at sample c = LANES·n + 2k, and tap j
multiplies the input sample c + 7 − j. Tap 7 is the centre. The window of
output word n therefore runs from sample LANES·n − 7 to LANES·n + LANES + 5
and reaches 6 samples into input word n+1. Samples before the first valid
word after reset are taken as zero.

The taps in use are 16-bit signed numbers per part, with 2^13 = 1.0. Each
output part is the exact sum of its 60 real products and is rounded once:

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
     - Result
   * - Tap mask
     - A tap with |j − 7| > (T−1)/2 is taken as zero, T being the active tap
       count.
     - h, 16 bits
   * - Products
     - ``s_re·h_re``, ``s_im·h_im``, ``s_re·h_im``, ``s_im·h_re`` for every
       input, tap and symbol, exact
     - 26 bits
   * - Sum
     - ``acc_re = Σ (s_re·h_re − s_im·h_im)`` and
       ``acc_im = Σ (s_re·h_im + s_im·h_re)`` over both inputs and 15 taps,
       exact
     - 32 bits
   * - Output
     - ``round_sat(acc, 11, 12)``
     - z, 12 bits

With the centre spike (1.0 on XX and YY) the output is four times the input,
so a QPSK input of RMS 128 per part gives the nominal points ±512.

The active tap count is taken from MIMO_TAPS as SEC_CTRL.TAPS is: a value
below 7 gives 7, an even value gives the next odd value. The filter loads it
when the window of an output word is formed, from the input word that the
output word is computed from, so the output word that carries the token, and
every later word, uses the new count. The latency does not depend on the
count.

Filter pipeline
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Window of output word n formed when input word n+1 arrives, with the
       tap mask of word n.
   * - 1
     - Window and taps copied, with the tap mask applied to the taps on the
       way in. The taps are those after the update of the clock of stage 0.
   * - 2
     - Real products, the ``s_im·h_im`` terms negated.
   * - 3 to 8
     - Sums of pairs (120 terms per symbol to 1), with the rounding half
       added at stage 8.
   * - 9
     - Shift and saturation into the output register.

Output word n leaves 10 clocks after input word n+1 was at the input, so the
latency is 10 clocks and the delay is one valid word. Every level of the sum
is a single carry-propagate add, because adds of four terms missed the clock
in synthesis. The first output word after reset leaves with the second
valid input word.

Update engine
-------------

An update is computed from output word n and its own input samples. The U
update symbols are symbols 0 to U−1. Their input windows (samples
LANES·n − 7 to LANES·n + 2U + 5 of both inputs, 2U+13 samples each) and
their CMA errors are written as one row of a 1R1W RAM delay line
(``ldb_ram_1r1w``) at address n mod 128. The decision-directed errors of
word n arrive later from the carrier phase recovery and are written into an
error queue of the same depth at the same address. Both are read together
when input word n + R arrives (R = 95), so a gap in the valid words changes
only how long the data waits.

From the read the update passes nine further stages, each of which advances
only on a valid input word. The taps are changed in the clock that forms the
window of output word n + D_UPD, with D_UPD = R + 8 = 103. The update from
word n is therefore in use from output word n + 103 on, whatever the gaps.

Error
~~~~~

The error of update symbol k is e (16 bits per part), in the units of the
output symbols. It is e = z·(R2 − |z|²) scaled for CMA and the returned
error â − z for the decision-directed mode.

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
     - Result
   * - Power
     - ``p = z_re² + z_im²``, exact
     - 23 bits
   * - Radius error
     - ``round_sat(R2 − p, 8, 16)``, R2 from MIMO_CMA_R2
     - d, 16 bits
   * - CMA error
     - ``round_sat(z_re·d, 10, 16)`` and ``round_sat(z_im·d, 10, 16)``
     - e, 16 bits
   * - DD error
     - the 12-bit error of the error port, sign-extended
     - e, 16 bits

R2 is the value of MIMO_CMA_R2 in the clock after output word n leaves the
filter.

Gradient and tap update
~~~~~~~~~~~~~~~~~~~~~~~

Each tap is held as a 24-bit signed accumulator a per part, and the tap in
use is ``a >>> 8`` (the eight fraction bits are truncated). For filter f,
tap j and output word n, with e the error of the filter's output and s the
samples of the filter's input,

.. code-block:: text

   g_re = Σ_k (e_re[k]·s_re[c_k+7−j] + e_im[k]·s_im[c_k+7−j])
   g_im = Σ_k (e_im[k]·s_re[c_k+7−j] − e_re[k]·s_im[c_k+7−j])
   da   = round_sat(g, MU_SHIFT, 24)
   a    = sat24(a + da)   for taps inside the tap count, 0 outside

over the U update symbols k, where c_k = LANES·n + 2k. The sums are exact
(31 bits for U up to 16). ``sat24`` limits to ±(2^23 − 1). The tap count is
the one of the output word whose window is formed in the clock of the
change, so taps outside the count are cleared by every update.

With s in units of 1/128, z and e in units of 1/512 and taps with 2^13 =
1.0, this is ``h ← h + μ·Σ e·s*`` with μ = 2^−(MU_SHIFT+5). With an input
of RMS 128 per part, CMA converged for MU_SHIFT of 7 at U = 4 and of 9 at
U = 16 in the unit tests, and it diverged for MU_SHIFT 8 at U = 16, because
the step grows with U and the loop carries D_UPD words of delay.

.. list-table::
   :header-rows: 1

   * - Stage
     - Valid word of the clock
     - Work
   * - Read
     - n + 95
     - Delay line and error queue read at n mod 128.
   * - Row
     - n + 96
     - Read data registered, with the error selected by MIMO_MODE on its
       way in. MIMO_MODE is taken in this clock.
   * - G1
     - n + 97
     - Real products ``e·s`` registered, the ``e_re·s_im`` terms negated.
       MU_SHIFT is taken in this clock.
   * - G2 to G6
     - n + 98 to n + 102
     - Sums of pairs (2U terms to 1, five levels for every U), with the
       rounding half of MU_SHIFT added at G6.
   * - G7
     - n + 103
     - Shift by MU_SHIFT and saturation to 24 bits.
   * - Apply
     - n + 104
     - Accumulators changed in the clock that forms the window of output
       word n + 103.

A valid word of the clock means the clock in which that input word is at
``mimo_valid_in``. The stages hold between valid words.

The update is applied only when the mode taken at the row stage is 1 (CMA)
or 3 (decision-directed). The update from output word n takes the mode that
is at ``cfg_eff_mimo_mode`` in the clock of valid input word n + 96, and its
error and its apply decision both follow that mode. Mode 0 holds the taps.
Mode 2 (radius-directed) is not built yet and also holds them.

Initialisation and read-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host tap image holds 60 complex taps of 16 bits, reset to zero. A
``mimo_tap_wr`` pulse writes ``cfg_mimo_tap_data`` into the entry that
MIMO_TAP_SEL selects. A tap index above 14 writes nothing.

A ``mimo_init`` pulse is served at the next valid input word in a later
clock, input word k. In the clock of that word the accumulators are loaded,
with the fraction bits cleared, either with the centre spike (XX and YY tap
7 at 2^13, every other tap zero) when INIT_SPIKE is set or with the host
image. Output word k−1, whose window is formed in that clock, is the first
computed with the new taps (with k = 0 no window is formed). No update is
applied with the next D_UPD = 103 valid words, so the updates from output
words k−1 and earlier are discarded, and the first update applied is the one
from output word k, in use from output word k + 103 on. This holds for k = 0
as well, where the first update applied is the one from output word 0, as
after reset.

After reset the accumulators hold the centre spike, and no update is applied
before the one from output word 0.

``st_mimo_tap`` is registered. It carries ``a >>> 8`` of the selected tap
(RE in bits 15:0, IM in bits 31:16) one clock after MIMO_TAP_SEL selects it,
and zero for a tap index above 14. It is the stored tap, also when the tap
count masks it.

Error port
~~~~~~~~~~

The carrier phase recovery returns one error word per valid output word of
the equalizer, in order from reset, with ``mup_dd_valid`` high. The error of
update symbol k of a polarization is at bits ``[24*k +: 12]`` (I) and
``[24*k+12 +: 12]`` (Q), signed, in the units of the output symbols, and is
â − z turned back by the exact conjugate of the CPR and FOE rotations of that
symbol. The unit counts these words from reset and writes word n into the
error queue at address n mod 128.

The error of output word n must be presented at most 82 clocks after the
clock in which output word n+1 leaves the equalizer
(``mimo_valid_out``). The queue is read at input word n + 95, and with
back-to-back words that is 83 clocks after output word n+1. A word presented
later is read stale. The words must also be sent while the mode is not 3,
because the count follows the words and not the mode.

Commit token
------------

MIMO_TAPS is the only shadow field. The token enters with input word n,
waits in the look-ahead register, and the active tap count is loaded in the
clock that forms the window of output word n, which leaves with the token.
``commit_now`` loads the active count from ``sh_mimo_taps`` at once and
clears the token of every word inside the unit.

Reset
-----

Control state is reset: the active tap count (15), the accumulators (centre
spike), the host image (zero), the word counters, the count of valid words
left before updates are applied (104), the INIT request and the valid and
token bits of every stage. Sample, product and sum registers, the delay line
and the error queue are not reset, and no output or update uses them before
a valid word has written them.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words
     - Bits per word
     - At LANES = 256
   * - Update delay line
     - 128
     - (2U+13)·40 + 64·U
     - 128 x 2,824
   * - Error queue
     - 128
     - 48·U
     - 128 x 768

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
     - Valid words
   * - Filter, input word n+1 to output word n
     - 10
     - 1
   * - Update from output word n to its first use
     - at least 103
     - 103

Unit tests
----------

The tests run at LANES = 16 (U = 4) unless named ``_l64``. Stimulus and
expected words come from a word-level C model of this page
(``dv/mimo/mimo_gold.c``), and every output word is compared exactly. The
taps in use are read back through ``st_mimo_tap`` at the end of each run.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``mimo_t7``, ``mimo_t15``
     - Random host taps loaded by INIT, tap counts 7 and 15 changed by a
       token under traffic (to 11, and to 7 from a written 4), 30% gaps.
   * - ``mimo_t15_nogap``
     - The same words without gaps, against the same expected words.
   * - ``mimo_cma``, ``mimo_cma_nogap``
     - QPSK at 2 samples per symbol through a random Jones rotation, CMA
       from the centre spike, with and without gaps. The CMA cost must fall
       below 0.04 and each output must carry one polarization with more
       than 98% of its power.
   * - ``mimo_cma_l64``
     - CMA at LANES = 64 (U = 16).
   * - ``mimo_dd``
     - CMA, then decision-directed mode with the errors returned exactly 82
       clocks after the next output word, without gaps.
   * - ``mimo_dd_gaps``
     - The same with 30% gaps and the errors returned after 30 clocks.
   * - ``mimo_cma_reset``, ``mimo_t7_reset``
     - A reset while words and updates are in flight, then a full run.
