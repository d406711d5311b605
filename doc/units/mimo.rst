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

The taps adapt by one of three errors, chosen by CTRL_EFF.MIMO_MODE: the
constant-modulus (CMA) error, the radius-directed error against a target
for the nearest ring of the format, and the decision-directed error returned
by the carrier phase recovery. Acquisition uses them in that order. Two
checks run on the taps themselves. Tap centering shifts all four filters by
one symbol when the tap energy drifts off centre, and the singularity check
reloads the Y row when CMA has steered both outputs towards one polarization,
at the same or at different delays.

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
     - 81
     - Clocks allowed for the decision-directed error (see `Error port`_).
   * - ``MIMO_CHECK_DELAY``
     - 14
     - Valid words from the tap snapshot of a check to its action.
   * - ``MIMO_COPY_SYMS``
     - 16
     - Output symbols served by one copy of the taps in the filter.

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
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 10
     - Reset, one leaf of the reset tree per reset group (Reset).
   * - ``commit_now``
     - in
     - 1
     - Loads the active tap count at once and drops a token in flight.
   * - ``sh_mimo_taps``
     - in
     - 4
     - MIMO_TAPS as written.
   * - ``sh_format``
     - in
     - 2
     - FORMAT as written.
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
   * - ``cfg_mimo_sing``
     - in
     - 16
     - MIMO_SING.THRESH.
   * - ``cfg_mimo_centre_thresh``, ``cfg_mimo_centre_en``
     - in
     - 8, 1
     - MIMO_CENTRE fields.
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
   * - ``inc_cma_restart``
     - out
     - 1
     - A singularity restart was taken in the previous clock.
   * - ``inc_mimo_drop``, ``inc_mimo_repeat``
     - out
     - 1
     - A centering shift that drops or repeats one symbol was taken in the
       previous clock.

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

Port stage
~~~~~~~~~~

Every input of the unit is registered at the port before any logic, so each
pipeline of the unit starts from a register with few loads. The input valid
is registered as six copies: one for the window former, one for the update
control, one for the row registers of the update, one for the tap checks and
one for every 32 gradient slices. The input word and token, the
decision-directed error with its valid, ``commit_now`` for the window former,
MIMO_TAPS, the mode of the update pipeline, MU_SHIFT, INIT with its spike
flag, the check settings, CENTRE_EN and the host tap writes (select, data
and strobe) wait in the same stage, so their order against the words is that
of the ports. FORMAT, MIMO_CMA_R2 and the mode that picks the ring error act
on output words and are taken as they arrive. The read-back takes
MIMO_TAP_SEL as it arrives, so that a read right after a select write sees
the new tap.

On the rest of this page a clock at the input is the clock in which the
word is in the port register, one clock after it was at the ports. Clocks
of output words, of FORMAT, of MIMO_CMA_R2 and of the ring mode are those
of the ports.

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
       way in. The taps are those after the change of the clock of stage 0.
       There is one tap copy for every ``MIMO_COPY_SYMS`` output symbols,
       all holding the same value.
   * - 2
     - Real products, the ``s_im·h_im`` terms negated.
   * - 3 to 8
     - Sums of pairs (120 terms per symbol to 1), with the rounding half
       added at stage 8.
   * - 9
     - Shift and saturation into the output register.

The input word is registered in every clock, and the history of the last
valid word loads from that register one clock later, with its own copy of
the input valid for every 32 output symbols. When the registered word is
valid, the window takes it in place of the history, so the window is the
same as if the history had loaded in the clock of the word. The window,
the tap mask and the tap copies load in every clock, because only the
clocks in which a window is formed reach the output valid. No register of
the filter drives the enables or selects of more than 32 symbols, and the
tap copies are loaded from the masked taps of the update, one level deep.

Output word n leaves 10 clocks after input word n+1 was in the port
register, 11 clocks after it was at the ports, so the latency is 11 clocks
and the delay is one valid word. Every level of the sum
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
output symbols. It is e = z·(ρ − |z|²) scaled, where ρ is MIMO_CMA_R2 for
CMA and the target of the decided ring for the radius-directed error, and it
is the returned error â − z for the decision-directed mode.

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
     - Result
   * - Power
     - ``p = z_re² + z_im²``, exact
     - 23 bits
   * - Radius
     - ρ = R2 (MIMO_CMA_R2) for a CMA row, ρ = ``TARGET[i]`` for a
       radius-directed row
     - 21 bits, unsigned
   * - Radius error
     - ``round_sat(ρ − p, 8, 16)``, or 0 for a radius-directed 64QAM row
       with ``p ≥ CUT64``, or ``PULL16`` = −256 for a radius-directed 16QAM
       row with ``p ≥ CUT16``
     - d, 16 bits
   * - CMA or radius-directed error
     - ``round_sat(z_re·d, 10, 16)`` and ``round_sat(z_im·d, 10, 16)``
     - e, 16 bits
   * - DD error
     - the 12-bit error of the error port, sign-extended
     - e, 16 bits

The rings are those of the nominal constellation of the format (see the
design description, Word format), with squared radii ``RING[i]`` in output
LSB². The ring index i is the number of thresholds ``THR`` that p reaches
(``p ≥ THR[t]``), so p goes to the ring of nearest radius and a tie goes to
the outer ring. ``THR[t]`` is the smallest integer at or above the square of
the mean of the radii of rings t and t+1.

For QPSK the target is the ring itself, ``TARGET[0] = RING[0]``. QPSK has
one ring, so its radius-directed error equals the CMA error with
R2 = 524,288. For 16QAM and 64QAM the target is blended towards the nominal
CMA radius of the format, ``E|a|⁴ / E|a|²`` of the constellation. For 64QAM
it lies a fifth of the way from the ring towards R64 = 950,272 (58·g² with
the grid step g = 128), and for 16QAM three quarters of the way towards
R16 = 865,075 (13.2·g² with g = 256, rounded to the nearest integer):

.. code-block:: text

   TARGET[i] = floor((4·RING[i] + R64 + 2) / 5)      64QAM, i = 0 .. 8
   CUT64     = 106·g² = 1,736,704                    64QAM, g = 128
   TARGET[i] = floor((RING[i] + 3·R16 + 2) / 4)      16QAM, i = 0 .. 2
   CUT16     = 21.5·g² = 1,409,024                   16QAM, g = 256
   PULL16    = -256                                  16QAM, d in place of round_sat(ρ − p, 8, 16)

A 64QAM sample whose power reaches CUT64 gives a zero radius error, so it
does not move the taps. A 16QAM sample whose power reaches CUT16 gives the
fixed radius error ``PULL16``, which is the rounded error of a power one g²
above its target. The cut and the fixed pull apply to radius-directed rows
only. A CMA row never uses them.

.. list-table::
   :header-rows: 1

   * - FORMAT
     - ``RING[0..]``
     - ``TARGET[0..]``
     - ``THR[0..]``
   * - QPSK (0)
     - 524288
     - 524288
     - none
   * - 16QAM (1)
     - 131072, 655360, 1179648
     - 681574, 812646, 943718
     - 343151, 898381
   * - 64QAM (2)
     - 32768, 163840, 294912, 425984, 557056, 819200, 950272, 1212416,
       1605632
     - 216269, 321126, 425984, 530842, 635699, 845414, 950272, 1159987,
       1474560
     - 85788, 224596, 357445, 489326, 681829, 883521, 1077358, 1402132

The 64QAM targets and the cut are chosen for the output scale at which the
error settles. With the rings as targets, noise moves samples across the
thresholds and past the outer ring, and the mean error then holds the output
below its nominal scale, the more so as the SNR falls, with further stable
scales between 0.41 and 0.88 of nominal at 18 dB and above. The blend keeps
the noise-free solution exact, because R64 is ``E|a|⁴ / E|a|²`` of the
constellation, and the cut removes the pull of the noisy samples beyond the
outer ring. The table gives the stable scales of the output gain g for
z = g·(a + n), with n complex Gaussian at the Es/N0 of the row, that is the
gains at which the mean of Re(e·z*) falls through zero, searched from 0.3 to
1.5 (``make rde-scale``).

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Rings as targets
     - Blended targets with the cut
   * - 10 dB
     - 0.783
     - 0.979
   * - 12 dB
     - 0.831
     - 0.992
   * - 14 dB
     - 0.875
     - 1.001
   * - 16 dB
     - 0.918
     - 1.006
   * - 18 dB
     - 0.596, 0.957
     - 1.007
   * - 20 dB
     - 0.588, 0.845, 0.979
     - 1.004
   * - 22 dB
     - 0.587, 0.702, 0.848, 0.990
     - 1.000
   * - 24 dB
     - 0.586, 0.699, 0.807, 0.856, 0.995
     - 0.999
   * - 26 dB
     - 0.586, 0.698, 0.801, 0.863, 0.997
     - 0.999
   * - 28 dB
     - 0.586, 0.697, 0.800, 0.869, 0.998
     - 0.999, 1.108
   * - 30 dB
     - 0.418, 0.586, 0.696, 0.799, 0.873, 0.999
     - 0.999, 1.112

The blended error therefore brings the output to within 2.2 % of nominal from
10 to 30 dB from any start between 0.3 and 1.07 of nominal. Above 1.04 of
nominal the outer ring lies past the cut, and at 28 dB and above a start
above 1.08 settles near 1.11. Note that CMA with R2 = R64 leaves the output
at or below nominal, so acquisition does not start there.

For 16QAM the rings as targets hold the output 13 % below nominal at 10 dB
and have a second stable scale near 0.39 at every SNR. The blend alone
leaves the scale 9 % low at 10 dB, and a zero error past a cut, as for
64QAM, gives further stable scales near 1.25 from 20 dB on, because the
outer ring then stops pulling the scale down. The fixed pull keeps a
bounded inward error past the cut, so the noisy samples beyond the outer
ring cannot hold the output low and a scale above nominal is still pulled
back. ``make rde-scale RDE_ARGS="--format 16qam"`` gives these stable scales
and fails when the nearest is more than 2.2 % from nominal or a second one
exists between 0.3 and 1.5:

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Rings as targets
     - Blended targets with the fixed pull
   * - 10 dB
     - 0.357, 0.873
     - 0.995
   * - 12 dB
     - 0.367, 0.918
     - 1.004
   * - 14 dB
     - 0.375, 0.950
     - 1.006
   * - 16 dB
     - 0.380, 0.970
     - 1.001
   * - 18 dB
     - 0.383, 0.982
     - 0.996
   * - 20 dB
     - 0.385, 0.989
     - 0.995
   * - 22 dB
     - 0.387, 0.658, 0.993
     - 0.995
   * - 24 dB
     - 0.388, 0.650, 0.996
     - 0.996
   * - 26 dB
     - 0.388, 0.650, 0.997
     - 0.997
   * - 28 dB
     - 0.389, 0.650, 0.998
     - 0.998
   * - 30 dB
     - 0.389, 0.651, 0.999
     - 0.999

The 16QAM error therefore settles within 0.6 % of nominal from any start
between 0.3 and 1.5 of nominal. For acquisition the host programs R2 =
R16 = 865,075 for the CMA of 16QAM, with MU_SHIFT 10 when U is 16 and
MU_SHIFT 9 when U is 4. The sequencer page gives the acquisitions measured
with these values.

Every row of the delay line holds the CMA or the radius-directed error of
its output word, never both, and a kind bit that says which. The kind, R2
and the format are taken in the clock after output word n leaves the filter:
the row holds the radius-directed error when ``cfg_eff_mimo_mode`` is 2 in
that clock and the CMA error otherwise. Output word n leaves in the clock in
which it is at ``mimo_x_out`` with ``mimo_valid_out`` high. A setting taken in
a clock is the value sampled at the rising edge that ends that clock, here as
elsewhere on this page. A change of MIMO_MODE or MIMO_CMA_R2 that arrives in
the clock after word n leaves therefore already applies to row n. The format
is the unit's own active copy of FORMAT. It is loaded from ``sh_format`` as
taken in the clock in which the output word that carries the token leaves, and
in the clock of ``commit_now``, so the word with the token and every later
word use the new format. The tap count of the same token is loaded 10 clocks
earlier, when the window is formed. A FORMAT written between those two clocks
is therefore taken by the format, while a MIMO_TAPS written then is not taken
by the tap count.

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
     - Real products ``e·s`` registered. MU_SHIFT is taken in this clock.
   * - G2 to G6
     - n + 98 to n + 102
     - Sums of pairs (2U terms to 1, five levels for every U), the
       ``e_re·s_im`` terms subtracted at G2, with the rounding half of
       MU_SHIFT added at G6.
   * - G7
     - n + 103
     - Shift by MU_SHIFT and saturation to 24 bits.
   * - Apply
     - n + 104
     - Accumulators changed in the clock that forms the window of output
       word n + 103.

A valid word of the clock means the clock in which that input word is at
``mimo_valid_in``. The stages hold between valid words.

Modes
~~~~~

The update from output word n takes the mode that is at
``cfg_eff_mimo_mode`` in the clock of valid input word n + 96 (the row
stage), and its error and its apply decision both follow that mode.

.. list-table::
   :header-rows: 1

   * - Mode at the row stage
     - Error used
     - Applied when
   * - 0, taps held
     - none
     - never
   * - 1, CMA
     - the row's error
     - the row holds a CMA error
   * - 2, radius-directed
     - the row's error
     - the row holds a radius-directed error
   * - 3, decision-directed
     - the error queue
     - always

Acquisition runs CMA, then radius-directed (16QAM and 64QAM), then
decision-directed. A mode change takes effect at a valid word, and no update
mixes two kinds of error. After a change between modes 1 and 2, the rows
still in flight hold the error of the old mode, and their updates are
discarded. The first update applied in the new mode is then the one from the
first output word that left the filter under it. Without gaps near a change
at input word c, output word n leaves in the clock of input word n + 11, so
the rows of output words c − 96 to c − 13 are discarded (84 updates), and
the first update applied is taken at the row stage at input word c + 84. A
change to mode 3 uses the error queue from the next update on.
A change from mode 3 back to mode 1 applies the rows in flight, which hold
CMA errors, and a change from mode 3 to mode 2 discards them until rows with
radius-directed errors arrive.

Tap checks
~~~~~~~~~~

Both checks work on a snapshot of the 60 stored taps (``a >>> 8``, all 15
positions whatever the tap count) taken in the clock of every valid input
word m, before the change of that clock. The centering check of snapshot m
acts in the clock of valid input word w = m + 14, and MIMO_CENTRE.THRESH is
taken in the clock of valid word m + 11. The stages between advance only on
valid words, so gaps do not change the pairing. The singularity test of the
DC bin (see below) acts at w = m + 16, and the two bins off DC take two
stages more and act at w = m + 18. The check that acts at w therefore
combines the centering of snapshot w − 14, the DC bin of snapshot w − 16 and
the other bins of snapshot w − 18. MIMO_SING.THRESH is taken in the clock of
valid word m + 13 for the DC bin and m + 15 for the others, so every bin
that acts at w uses the THRESH of the clock of word w − 3.

A check acts only when, in the clock of word w, no INIT is served and no
discard is pending, that is the count of valid words left before updates are
applied is zero (see `Initialisation and read-back`_). The mode that decides is the one that the update of that
clock was taken with. A singularity restart is taken in mode 1, and a
centering shift in modes 1 and 2 while MIMO_CENTRE.EN is set. When both are
due, the restart is taken and the shift is not. Either action replaces the
update of that clock, and the updates from output words w−1 and earlier are
discarded as after INIT: none is applied with the next 103 valid words, and
the first update applied is the one from output word w. Output word w−1,
whose window is formed in the clock of word w, is the first computed with the
changed taps. No check acts in those 103 valid words, so the next check sees
the changed taps.

Centering uses the energy of the two principal filters,

.. code-block:: text

   E[j] = (xx_re[j]² + xx_im[j]² + yy_re[j]² + yy_im[j]²) >> 16     j = 0 .. 14
   S    = Σ_j E[j]
   M    = Σ_j (j − 7)·E[j]

E is 17 bits, S 21 bits unsigned and M 23 bits signed, all exact after the
truncating shift. The centre of gravity is 7 + M/S taps. With THRESH in units
of 1/8 tap (reset 16, one symbol), the taps are off centre late when
``8·M > THRESH·S`` and off centre early when ``−8·M > THRESH·S``. A late set
is shifted down, ``a[j] ← a[j+2]`` with ``a[13]`` and ``a[14]`` cleared, so one
symbol per polarization is dropped between output words w−2 and w−1 and
``inc_mimo_drop`` is pulsed. An early set is shifted up, ``a[j] ← a[j−2]``
with ``a[0]`` and ``a[1]`` cleared, so one symbol per polarization is
repeated and ``inc_mimo_repeat`` is pulsed. All four filters shift together,
real and imaginary accumulators with their fraction bits. The counters
CNT_MIMO_DROP and CNT_MIMO_REPEAT count the shifts.

The singularity check tests the 2x2 response of the taps at three
frequencies: DC (bin 0) and ±1/8 of the sample rate (bins + and −), which is
±1/4 of the symbol rate. Both outputs carry one polarization, at any relative
delay, only when the rows are proportional across the band, so the
determinant is small at every frequency where the signal has power. The
three bins lie in the flat part of the band for every frequency offset up to
±2.5 GHz. A test of DC alone cannot see a solution whose rows are
proportional in the band but not at DC.

The response of filter f at bin 0 is the tap sum ``H_f = Σ_j h_f[j]``
(20 bits per part, exact). At bins + and − it is
``Σ_j h_f[j]·exp(∓iπ(j − 7)/4)``, formed from two exact sums, E over the odd
tap positions and O over the even ones, with the weights of the table below
(complex products, exact). The weights of bin − are the conjugates of those of
bin +. The O weights are √2 times the true weights, and the factor 1/√2 is
applied once to the sum.

.. list-table::
   :header-rows: 1

   * - Sum
     - Taps j
     - Weight of bin + for j
   * - E (7 terms, 20 bits per part)
     - 1, 3, 5, 7, 9, 11, 13
     - −i, −1, i, 1, −i, −1, i
   * - O (8 terms, 21 bits per part)
     - 0, 2, 4, 6, 8, 10, 12, 14
     - 1−i, −1−i, −1+i, 1+i, 1−i, −1−i, −1+i, 1+i

Each bin first forms the four complex responses v_f at full width
(21 bits per part, exact but for the floor of t):

.. code-block:: text

   bin 0:    v_f = H_f
   bin ±:    t   = (O_f·23170) >>> 15               per part
             v_f = E_f + t                          per part

23,170 is 2^15/√2 rounded, so t is O_f/√2 and every bin carries the whole
response. The product is formed as two products of at most 16 bits, of
``O_f >>> 10`` and of the low ten bits ``O_f[9:0]`` (unsigned), and their
exact sum ``(P_hi << 10) + P_lo`` is shifted, which gives the same t.

The test is unchanged when a row of the 2x2 matrix is multiplied by any
factor, so each row is brought to a fixed range before the products. Row X
is (v_xx, v_xy) and row Y is (v_yx, v_yy), four parts each. For each row and
bin

.. code-block:: text

   m    = v XOR (v >>> 20)                      per part, |v| for v ≥ 0 and |v| − 1 for v < 0
   L    = position of the highest 1 in the OR of the four m of the row, 0 when it is 0
   k    = 13 − L                                -6 to 13
   s    = v << k for k ≥ 0,  v >>> (−k) for k < 0    per part, 16 bits

so every part of s lies in −2^14 to 2^14 − 1 and the largest part of a
row that is not zero has a magnitude of at least 2^13. A right shift
drops only bits below the 15 significant bits of the row. The test of each
bin then uses its own s_f:

.. code-block:: text

   det  = s_xx·s_yy − s_xy·s_yx                  exact, complex
   p_x  = |s_xx|² + |s_xy|²,  p_y = |s_yx|² + |s_yy|²    exact, at most 2^30
   d    = det >>> 15                             per part, 16 bits
   q_x  = p_x >> 15,  q_y = p_y >> 15            16 bits, at most 2^15
   n    = d_re² + d_im²                          32 bits
   q    = min((q_x·q_y) >> 14, 65535)            16 bits
   bin singular when 4·n < THRESH·q

The taps are singular when any of the three bins is singular, each bin
taken from its own snapshot as given above. ``>>>`` is an arithmetic shift
(a floor). Each bin tests ``|det|² < (THRESH/2^16)·p_x·p_y`` without a
divide, with THRESH the same for all three. Nothing saturates in the test.
``|det| ≤ sqrt(p_x·p_y)`` holds for any 2x2 matrix, and equality at
p_x = p_y = 2^30 would need two equal rows, whose det is 0, so d always
fits in 16 bits. The minimum in q acts only when both rows have every part
at −2^14, and then det is 0 and the bin is singular for any THRESH above 0
whatever q. For a row that is not zero q_x is at least 2^11, so q is at least
256 whenever both rows are non-zero, at every tap level from a single LSB
up to the largest tap sums. A bin with a row that is all zero has q = 0 and
is never singular, so with all taps zero no restart is taken. THRESH = 0
turns the check off.

On a restart the Y row is reloaded from the X row with the taps reversed
about the centre tap and conjugated, on the whole accumulators:

.. code-block:: text

   a_yx[j] = −conj(a_xy[14 − j])
   a_yy[j] =  conj(a_xx[14 − j])       j = 0 .. 14

The X row keeps its taps. The new rows are orthogonal at every frequency,
and CMA continues from them. ``inc_cma_restart`` is pulsed in the clock after the
restart, which counts CNT_CMA_RESTART and sets IRQ_STATUS.CMA_RESTART in the
register block.

The three event pulses are registered before they leave the unit, because
they cross to the register block.

Initialisation and read-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host tap image holds 60 complex taps of 16 bits, reset to zero. A
``mimo_tap_wr`` pulse writes ``cfg_mimo_tap_data`` into the entry that
MIMO_TAP_SEL selects. A tap index above 14 writes nothing.

A ``mimo_init`` pulse on the port in clock p is served at the first valid
word on the input ports in clock p + 1 or later, input word k. A MIMO_CTRL
write with INIT set gives the pulse in its completing clock (register block
page, Write pulses), so the taps are loaded at the first word on the input
ports after that clock. In the clock of word k the accumulators are loaded,
with the fraction bits cleared, either with the centre spike (XX and YY tap
7 at 2^13, every other tap zero) or with the host image, as INIT_SPIKE is
set or clear on the port in the clock in which word k is on the input ports.
A write that sets INIT therefore uses the INIT_SPIKE that it writes.
Output word k−1, whose window is formed in that clock, is the first
computed with the new taps (with k = 0 no window is formed). No update is
applied with the next D_UPD = 103 valid words, so the updates from output
words k−1 and earlier are discarded, and the first update applied is the one
from output word k, in use from output word k + 103 on. This holds for k = 0
as well, where the first update applied is the one from output word 0, as
after reset.

After reset the accumulators hold the centre spike, and no update is applied
before the one from output word 0.

Note that from the centre spike the taps converge slowly near the band edge
of the RRC signal, where the input carries little power. For 64QAM the host
should load the RRC matched filter into XX and YY (sum 8,192) and serve INIT
with INIT_SPIKE clear, as the 64QAM top-level tests do.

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

The error of output word n must be presented before the queue is read at
input word n + 95, and it is written into the queue from the port register
one clock after it is presented. That holds when it is presented at most 81
clocks after the clock in which output word n+1 leaves the equalizer
(``mimo_valid_out``), or at most 80 clocks after output word n+2 leaves,
because with back-to-back words the read comes 83 clocks after output word
n+1 and 82 clocks after output word n+2. The carrier phase recovery holds
two words of look-ahead and uses the second rule. A word presented later is
read stale. The words must also be sent while the mode is not 3,
because the count follows the words and not the mode.

Commit token
------------

MIMO_TAPS is the only shadow field. The token enters with input word n,
waits in the look-ahead register, and the active tap count is loaded in the
clock that forms the window of output word n, which leaves with the token.
The active format is loaded when that word leaves (see `Error`_).
``commit_now`` loads the active count from ``sh_mimo_taps`` at once and
clears the token of every word inside the unit.

Reset
-----

Control state is reset: the active tap count (15), the active format
(QPSK), the accumulators (centre spike), the host image (zero), the word
counters, the count of valid words left before updates are applied (104),
the INIT request, the check decisions and the valid and token bits of every
stage. Sample, product and sum registers, the delay line
and the error queue are not reset, and no output or update uses them before
a valid word has written them.

The reset registers of the unit (about 4,950 at every LANES, most of them
the accumulators and the host image) are more than one net may reach, so
``rst_n`` has ten bits, each a leaf of the reset tree: one for the window
former, one for the control of the update, and one for the accumulators and
one for the image of each of the four filters. Every leaf is released in
the same clock as those of the other units.

.. list-table::
   :header-rows: 1

   * - Copy
     - Registers
     - Reset pins at LANES = 16
   * - Window former (``u_filter``)
     - tap count, word history control, valid and token bits
     - 27
   * - Update control (``u_update``)
     - format, word counters, mode pipes, INIT, check decisions, events,
       tap read-back
     - 139
   * - Accumulators of filter f (four copies)
     - 15 complex taps of 24 bits
     - 720 each
   * - Host image of filter f (four copies)
     - 15 complex taps of 16 bits
     - 480 each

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
     - (2U+13)·40 + 64·U + 1
     - 128 x 2,825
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
   * - Filter, input word n+1 at the ports to output word n
     - 11
     - 1
   * - Update from output word n to its first use
     - at least 103
     - 103

Timing at full width
--------------------

Each memory of the update reads from its own registered copy of the read
address, loaded from the next value of the counter, so it holds the same
address in the same clock. The counter itself then drives only the copies
and its own increment.

Built from its blocks at 256 lanes (``make synth LANES=256
SYN_TREE="ldb_mimo_sym ldb_mimo_grad ldb_mimo_eq:ldb_mimo_sym,ldb_mimo_grad"``,
which stops at the link because the tree has no ``ldb_top``), the unit has
368,726 cells and meets the clock by 11 ps in synthesis. Timed with the
models of its symbol and gradient slices, with ideal clocks and no
buffering, it meets the clock by 26 ps, on the step size of the update
(``mup_mu_pipe``) into the 60 gradient slices. With one read address for
both memories the same timing missed by 448 ps, through the increment of the
address. In that run the path from ``mimo_valid_in`` to the ``advance``
input of the 60 gradient slices missed by 397 ps, and it meets now only
because synthesis built that net differently. It still has no registered
copies, because the gradients advance one stage per valid word and need the
input valid in its own clock.

The tap checks with the normalized singularity test were synthesized alone
at 16 lanes (``make synth UNIT=ldb_mimo_check LANES=16``). They have 109,052
cells and meet the clock by 9 ps, from a normalized response to the
determinant products. The error of the update symbols with the 16QAM pull
(``make synth UNIT=ldb_mimo_err LANES=16``) has 7,078 cells and meets the
clock by 98 ps. The figures at 256 lanes above were measured before both
changes and were not run again.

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
     - CMA, then decision-directed mode with the errors returned exactly 81
       clocks after the next output word, without gaps.
   * - ``mimo_dd_gaps``
     - The same with 30% gaps and the errors returned after 30 clocks.
   * - ``mimo_cma_reset``, ``mimo_t7_reset``
     - A reset while words and updates are in flight, then a full run.
   * - ``mimo_rde16``, ``mimo_rde64``
     - 16QAM and 64QAM, CMA then radius-directed mode, with gaps. Each
       output must end within 3 % of the nominal scale.
   * - ``mimo_rde64_low``
     - 64QAM at an Es/N0 of 15 dB per sample, CMA with 0.72 of R64, which
       leaves the output below 0.9 of nominal, then radius-directed mode,
       which must bring each output to within 3 % of nominal.
   * - ``mimo_modes``
     - 16QAM through modes 1, 2, 3 and back to 1 under traffic, with the
       updates in flight at each change.
   * - ``mimo_centre_late``, ``mimo_centre_early``
     - Host taps two symbols late or early, brought to the centre by two
       shifts at a threshold of one tap (THRESH = 8) with gaps, the shifts
       counted.
   * - ``mimo_sing0``, ``mimo_sing1``
     - A singular start with both outputs on X, at zero lag and with Y one
       symbol late. The restart is taken, counted and both polarizations
       are recovered.
   * - ``mimo_sing2``
     - Y one symbol late on X, with eight equal YY taps (0 to 7) that have no
       response at ±1/8 of the sample rate. The DC bin is not singular
       (``|det|²`` is half of ``p_x·p_y``), and the restart is taken from
       the other bins.
   * - ``mimo_sing_sep``
     - A separating start with Y one symbol late. No restart is taken and
       both polarizations are recovered.

The singularity test over the tap range is compared with the bit-true model
by ``mimom_sing_big`` (rows a factor of ten apart with tap sums of 180,000
and more, one restart required), ``mimom_sing_big_clear`` (the same rows
with the sign of yy turned) and ``mimom_sing_tiny`` (both outputs on X
through taps of 2 LSB, one restart required). The model self-test checks
the decision of every bin against the exact ratio ``|det|²/(p_x·p_y)``,
with the responses floored as above, on 3,000 random near-singular tap sets
from 1 LSB to full scale, wherever the ratio lies outside a factor of two
of THRESH/2^16.
