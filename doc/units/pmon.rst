Performance monitor
===================

The performance monitor (``ldb_pmon``) measures the signal and error power
of each polarization at the CPR output, from which firmware computes the
SNR. Every symbol is sliced with the hard decision of the active format, and
the monitor sums |â|² and |z − â|² over a window of 2^LOG2_SYMBOLS symbols
(PMON_CTRL). At the end of each window the four sums load together into
PMON_SIG_X, PMON_ERR_X, PMON_SIG_Y and PMON_ERR_Y, and the sums of either
polarization are compared with PMON_SNR_MIN to give the SNR-low flag of the
sequencer. The monitor only observes the stream, so it adds no latency to
the chain.

Symbols and decisions
---------------------

The monitor takes the CPR output words (``cpr_x_out``, ``cpr_y_out``) in
every clock in which ``cpr_valid_out`` is high. A word holds SYMS = LANES/2
symbols per polarization, and symbol s has I at ``[24*s +: 12]`` and Q at
``[24*s+12 +: 12]``, both signed. Every symbol of a valid word is counted,
X symbols into the X sums and Y symbols into the Y sums.

The decision â of a symbol z is the hard decision of the demapper, which is
the slicer of the carrier phase recovery page (section Phase search, the
table of g, K and the outermost level per format) applied to z. On each axis

.. code-block:: text

   k = clamp(z >>> (log2(g) + 1), -K, K-1)
   a = (2*k + 1) * g

so a value on a decision boundary goes to the level above it. The grid step
g is 512, 256 or 128 for QPSK, 16QAM and 64QAM, on the scale of the MIMO
output constellation.

The format of a word is the active format of the monitor. The monitor keeps
its own active copy of FORMAT, which is taken with the commit token as the
demapper takes it: the word that carries the token, and every later word, is
sliced with the committed FORMAT, and ``commit_now`` loads the copy at once.
After reset the copy is QPSK.

Sums
----

All products and sums are exact. Nothing is rounded before the scaling at
the end of the window.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Range
     - Width
   * - Error per axis
     - d = z − a
     - −1,536 to 1,535
     - 12 bits signed
   * - Signal per symbol
     - a_i² + a_q²
     - at most 2·896² = 1,605,632
     - 21 bits unsigned
   * - Error per symbol
     - d_i² + d_q²
     - at most 2·1,536² = 4,718,592
     - 23 bits unsigned
   * - Word sums
     - over the SYMS symbols of a word
     -
     - 21 + log2(SYMS) and 23 + log2(SYMS) bits
   * - Window sums S_sig, S_err
     - over the 2^n symbols of a window
     -
     - 45 and 47 bits at n = 24

The registers hold the window sums scaled to the mean per symbol with 8
fraction bits,

.. code-block:: text

   PMON_SIG = floor(S_sig * 256 / 2^n)
   PMON_ERR = floor(S_err * 256 / 2^n)

in output LSB² (a left shift by 8 − n for n < 8, a truncating right shift
by n − 8 above). The largest values are 411,041,792 for PMON_SIG and
1,207,959,552 for PMON_ERR, so the 32-bit registers never saturate and no
window wraps. The SNR is PMON_SIG divided by PMON_ERR for each polarization.

Windows
-------

The window length n is LOG2_SYMBOLS limited to the range log2(SYMS) to 24,
that is

.. code-block:: text

   n = min(max(LOG2_SYMBOLS, log2(LANES/2)), 24)

A window is 2^(n − log2(SYMS)) valid words. A LOG2_SYMBOLS below
log2(LANES/2) therefore counts one whole word of SYMS symbols, and the
registers are scaled by that count, not by 2^LOG2_SYMBOLS. Values above 24
count 2^24 symbols. At the reset value 12 a window is 32 words at LANES =
256 and 512 words at LANES = 16.

Only valid words are counted. A clock without a valid word neither ends nor
restarts a window, so a window that spans input gaps holds the same symbols
as it would without the gaps. The first window starts with the first valid
word after reset. A new window starts with the next valid word after a
window ends, and the partial window in progress is dropped without a result
when one of the following happens:

.. list-table::
   :header-rows: 1

   * - Event
     - First word of the new window
   * - A write of PMON_CTRL with PSTRB[0] set
     - The next valid word after the access clock. A word valid in the
       access clock still counts in the old window, and if it is the last
       word of that window the window ends normally.
   * - A word that carries the commit token
     - That word, sliced with the new format.
   * - ``commit_now``
     - The next valid word after the clock of ``commit_now``.

Because FORMAT changes only with a commit, every window is sliced with one
format.

Result timing
-------------

The monitor registers every input except PMON_SNR_MIN at its port before
any logic: the symbols, their valid and token, ``commit_now``, FORMAT,
PMON_CTRL.LOG2_SYMBOLS and the PMON_CTRL write pulse. It therefore works one
clock behind its ports, and the words, commits and window restarts keep the
order in which they reach the ports. The window rules above refer to the
ports.

Count the clock in which the last word of a window is valid at the CPR
output as clock 0. The four registers load together at the end of clock
6 + log2(LANES/2) (clock 13 at LANES = 256, clock 9 at LANES = 16) and can be
read from the next clock. Between window ends they hold their values. After
reset they read zero.

Readback pairs
--------------

PMON_SIG_X and PMON_ERR_X form one pair, and PMON_SIG_Y and PMON_ERR_Y the
other. The signal word of a pair is read first. A read of PMON_SIG_X returns
the signal sum of the last window and, in the same access, copies the error
sum of that window into a hold register of the register block. A read of
PMON_ERR_X returns the hold register. The two words read in this order
therefore always belong to one window, even when a window ends between the
reads. The Y pair works in the same way with its own hold register.

The sums load at a clock edge. A read whose access phase is the clock before
that edge (clock 6 + log2(LANES/2) above) returns the old signal sum and
holds the old error sum, so the pair still belongs to one window. The hold
registers are zero after reset, and a read of PMON_ERR_X before any read of
PMON_SIG_X returns zero.

SNR-low flag
------------

At every window end the monitor evaluates

.. code-block:: text

   snr_low = (PMON_SIG_X*256 < PMON_ERR_X*RATIO) or (PMON_SIG_Y*256 < PMON_ERR_Y*RATIO)

on the new register values, exactly (40 and 48 bits), with RATIO the value
that PMON_SNR_MIN holds in the clock at whose end the sums load (clock 6 +
log2(LANES/2) above). A write of PMON_SNR_MIN in that clock takes effect at
the next window end. RATIO is the SNR threshold with 8 fraction bits, so the
reset value 1024 is an SNR of 4 (6.0 dB). The flag ``pmon_snr_low`` changes
three clocks after the sums load, at the end of clock 9 + log2(LANES/2), and
holds until the next window end. It is low after reset until the first
window ends. A restart of the window does not change it.

The sequencer takes the flag as the low-SNR cause of lock loss and as a
restart of its DD dwell (sequencer page). A window that ends during CMA or
frequency acquisition can set the flag, which then holds the DD dwell back
until a window with an SNR above the threshold ends.

CD and frequency readback
-------------------------

The monitor readback of the dispersion and frequency uses these registers.
Only PMON_SCAN_EST is added for it, because SCAN_EST reads the host value
even in automatic mode.

.. list-table::
   :header-rows: 1

   * - Register
     - Reads
   * - CD_ACTIVE
     - Bulk dispersion of the CD bank in use.
   * - CD_SECSUM
     - Sum of SEC_DISP over the active sections that are not bypassed.
   * - PMON_SCAN_EST
     - Scan estimate in effect: the sequencer's in automatic mode, the host
       SCAN_EST in manual mode.
   * - FOE_FREQ
     - NCO frequency in use.
   * - FOE_EST
     - Last frequency estimate.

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
   * - ``commit_now``
     - in
     - 1
     - Loads the active format and restarts the window.
   * - ``sh_format``
     - in
     - 2
     - FORMAT.
   * - ``cfg_pmon_ctrl_log2_symbols``
     - in
     - 5
     - PMON_CTRL.LOG2_SYMBOLS.
   * - ``pmon_ctrl_wr``
     - in
     - 1
     - A PMON_CTRL write with PSTRB[0] set, in its access clock.
   * - ``cfg_pmon_snr_min``
     - in
     - 16
     - PMON_SNR_MIN.RATIO.
   * - ``pmon_x_in``, ``pmon_y_in``
     - in
     - ``24*SYMS``
     - CPR output words.
   * - ``pmon_valid_in``, ``pmon_token_in``
     - in
     - 1
     - Valid and commit token of the CPR output words.
   * - ``st_pmon_sig_x``, ``st_pmon_err_x``, ``st_pmon_sig_y``,
       ``st_pmon_err_y``
     - out
     - 32
     - Scaled sums of the last window.
   * - ``pmon_snr_low``
     - out
     - 1
     - SNR-low flag.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - 0
     - Port registers.
   * - 1
     - Format select and slice.
   * - 2
     - Error d = z − a and the squared levels of a.
   * - 3
     - Squares of d.
   * - 4
     - Sum of the two axes of each symbol.
   * - 5 to 4 + log2(SYMS)
     - Adder tree over the word, one level per clock.
   * - 5 + log2(SYMS)
     - Window accumulation.
   * - 6 + log2(SYMS)
     - Scaling and load of the registers, and RATIO taken.
   * - 7 + log2(SYMS)
     - Products of the error sums with the RATIO taken in the clock before,
       in 16-bit halves.
   * - 8 + log2(SYMS)
     - Sum of the halves.
   * - 9 + log2(SYMS)
     - Compare and load of the flag.

Tests
-----

The testbench in ``dv/pmon`` drives the monitor and the register group
``ldb_regs_monitor`` together. Its reference model is written from this page
and shares no code with the RTL: it takes the decision as the nearest level
by search, keeps the window sums as 64-bit integers and counts symbols rather
than words. In every clock it compares the four sums and the flag, and every
read of the group, against the model. The bound checker
``dv/checkers/ldb_pmon_chk.sv`` is bound in the unit and the top-level
testbenches.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``pmon``, ``pmon_seed9`` (LANES = 16), ``pmon_l64``
     - Windows of every length from one word to 2^10 symbols under random
       gaps, windows across long gaps, PMON_CTRL writes in the clock of a
       word, commits of each format by the token and by ``commit_now``,
       symbols at full scale, reads in the clock before and the clock after
       each load, RATIO written in the clock of a load and the clock after,
       the flag on both sides of the threshold and exactly at it,
       a reset in the middle of a window and a LOG2_SYMBOLS above the range.
   * - ``pmon_max``
     - One window of 2^24 symbols, each with the largest error, which must
       give the largest PMON_ERR of `Sums`_.

The checker asserts that the window length is in range, that a window ends
after exactly its count of words, that the four sums change only after a
window end, that the flag changes only at its compare, and that no sum leaves
the range of `Sums`_.

The ``mon_pmon_*`` and ``mon_snr_low_l16`` tests run the whole chain on a
recorded channel and compare the monitor with the bit-true model
(``dv/model``, ``ldbm_pmon.c``), fed with the model's CPR words. The sums and
the flag at the monitor ports are compared in every clock, and every read of
a pair over APB against the register values of its clock.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``mon_pmon_l16``, ``mon_pmon_gaps_l16``, ``mon_pmon_gaps_l64``
     - Windows of 64, 128 and 512 symbols with no gaps and with 30 % gaps,
       PMON_CTRL writes with and without PSTRB[0], a commit under traffic,
       one-word windows, and CD_ACTIVE, CD_SECSUM, PMON_SCAN_EST, FOE_FREQ and
       FOE_EST on a drained chain.
   * - ``mon_pmon_race_l16``
     - Pair reads with the access phase in the clock before a load, in the
       clock of it and in the clock after.
   * - ``mon_snr_low_l16``
     - Automatic mode on QPSK. After lock PMON_SNR_MIN is raised to 0xFFFF,
       the flag rises at the next window end and the sequencer loses lock.
       The sequencer is compared clock by clock with its model, and the
       monitor takes the design's CPR words, since the chain model does not
       follow the sequencer past the ingress.
