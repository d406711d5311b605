Back-propagation sections
=========================

The back-propagation chain (``ldb_dbp_chain``) follows the bulk CD
compensator and contains six sections in physical order, section 0 first.
Each section (``ldb_dbp_section``) is a nonlinear operator (``ldb_dbp_nl``)
followed by a dispersion FIR (``ldb_dbp_fir``), so the nonlinear rotation of every step is
placed at mid-step. Each of the two holds one slice per lane
(``ldb_dbp_nl_lane``, ``ldb_dbp_fir_lane``). This is the time-domain split-step scheme of
"Time-Domain Digital Back Propagation for Optical Communication in 28 nm
FD-SOI" (chapter 2, Digital back propagation, and section 4.2.1, TD-DBP
component), run in real time on both polarizations with the Manakov form of
the nonlinear step. The same document, chapter 5, motivates the tap range,
the Taylor orders and the 10-bit word lengths.

Every unit processes LANES samples per polarization in every clock and
never stalls. Both units of a section hold one word of look-ahead, so a
section delays the stream by two valid words.

Ports
-----

``ldb_dbp_chain`` has the parameter LANES. The word buses use the project
layout with W = 10, so ``SMP_BUS_W`` is ``20*LANES``.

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
     - Loads every active copy from the shadow inputs at once.
   * - ``sh_sec_ctrl_bypass``
     - in
     - 6
     - SEC_CTRL.BYPASS, bit s for section s.
   * - ``sh_sec_ctrl_taylor2``
     - in
     - 6
     - SEC_CTRL.TAYLOR2, bit s for section s.
   * - ``sh_sec_ctrl_smooth_en``
     - in
     - 6
     - SEC_CTRL.SMOOTH_EN, bit s for section s.
   * - ``sh_sec_ctrl_taps``
     - in
     - 30
     - SEC_CTRL.TAPS, section s at ``[5*s +: 5]``.
   * - ``sh_sec_gamma``
     - in
     - 96
     - SEC_GAMMA, section s at ``[16*s +: 16]``.
   * - ``sh_sec_smooth``
     - in
     - 180
     - SEC_SMOOTH (C0 in the low ten bits, then C1, then C2), section s at
       ``[30*s +: 30]``.
   * - ``sh_sec_coef``
     - in
     - 1560
     - SEC_COEF, section s tap j at ``[(13*s+j)*20 +: 20]``, RE in the low
       ten bits and IM in the high ten bits.
   * - ``dbp_x_in``, ``dbp_y_in``
     - in
     - SMP_BUS_W
     - Input words from the bulk CD compensator.
   * - ``dbp_valid_in``
     - in
     - 1
     - The input words are valid.
   * - ``dbp_token_in``
     - in
     - 1
     - The input word carries the commit token.
   * - ``dbp_x_out``, ``dbp_y_out``
     - out
     - SMP_BUS_W
     - Output words to the MIMO equalizer.
   * - ``dbp_valid_out``
     - out
     - 1
     - The output words are valid.
   * - ``dbp_token_out``
     - out
     - 1
     - The output word carries the commit token.

``ldb_dbp_nl`` and ``ldb_dbp_fir`` take the same clock, reset and
``commit_now``, the settings of one section and a word boundary of their own
prefix (``nl_`` and ``fir_``, for example ``nl_x_in`` and ``fir_token_out``).
The operator also drives ``nl_valid_ahead``, which is ``nl_valid_out`` two
clocks early, into ``fir_valid_ahead`` of the FIR.

.. list-table::
   :header-rows: 1

   * - Module
     - Settings ports
   * - ``ldb_dbp_nl``
     - ``sh_bypass`` (1), ``sh_taylor2`` (1), ``sh_smooth_en`` (1),
       ``sh_gamma`` (16), ``sh_smooth`` (30)
   * - ``ldb_dbp_fir``
     - ``sh_bypass`` (1), ``sh_taps`` (5), ``sh_coef`` (260, tap j at
       ``[20*j +: 20]``)

Nonlinear operator
------------------

The operator computes the power of every sample, smooths it across
neighbouring samples, turns it into a phase and rotates both polarizations
by the same phase. All values below are integers. In the formulas,
``rnd(v, s)`` is ``(v + 2^(s-1)) >> s`` with an arithmetic shift, and
``clip(v, m)`` limits a non-negative value to m. Sample n is a sample of the
stream, so ``n-1`` of lane 0 is lane LANES-1 of the previous word.

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Format
   * - Power
     - ``P(n) = xi² + xq² + yi² + yq²``
     - unsigned, exact (at most 2^20)
   * - Power word
     - ``p(n) = clip(rnd(P(n), 4), 65535)``
     - unsigned 16 bits
   * - Smoothing sum
     - ``m(n) = C0·p(n) + C1·(p(n-1) + p(n+1)) + C2·(p(n-2) + p(n+2))``
     - unsigned, exact (below 2^29)
   * - Smoothed power
     - ``q(n) = clip(rnd(m(n), 9), 65535)``
     - unsigned 16 bits
   * - Phase
     - ``F(n) = clip(rnd(G·q(n), 18), 4095)``
     - unsigned 12 bits, 2048 = 1 rad
   * - Second-order term
     - ``H(n) = rnd(F(n)², 12)`` with TAYLOR2 set, else 0
     - unsigned 12 bits, 2048 = 1
   * - Rotated I
     - ``out_i = sat(rnd(2048·in_i - H·in_i + F·in_q, 11))``
     - signed 10 bits
   * - Rotated Q
     - ``out_q = sat(rnd(2048·in_q - H·in_q - F·in_i, 11))``
     - signed 10 bits

The rotation multiplies each sample by ``c = (2048 - H) - j·F``, which is
``1 - jφ`` or ``1 - jφ - φ²/2`` in units of 2^-11, the first- or
second-order Taylor form of ``exp(-jφ)`` with ``φ = F/2048`` rad. The same
F and H are applied to the X and the Y sample of the same n. ``sat`` limits
to -511 ... 511, and it is reached when the Taylor form grows the magnitude
of a large sample.

The largest phase is F = 4095, which is 1.99951 rad. A larger product
``G·q`` saturates at this value and never wraps. With smoothing off the
coefficients in effect are C0 = 512, C1 = C2 = 0, so q(n) equals p(n). The
smoothing coefficients are unsigned 10 bits with 512 = 1.0, and the host
normally sets ``C0 + 2·C1 + 2·C2 = 512``.

SEC_GAMMA (G) is unsigned 16 bits. Before rounding the phase is
``φ ≈ G·(|X|² + |Y|²) / 2^33`` rad with the power in squared 10-bit LSB,
so the host writes ``G = round(2^33 · (8/9) · γ · L_eff · A)``, where A is
the power in W of one squared LSB and L_eff the effective length of the
step. The Manakov factor 8/9 is part of G and nowhere else.

Dispersion FIR
--------------

The FIR is a symmetric complex filter of 5 to 25 taps in pre-added folded
form, ``h(-j) = h(j)``. For every sample n and polarization, with x the
complex input:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Format
   * - Pre-add
     - ``s0 = x(n)``, ``sj = x(n-j) + x(n+j)`` for j = 1 to 12
     - I and Q signed 11 bits
   * - Tap products
     - ``hr·si``, ``hi·sq``, ``hr·sq``, ``hi·si`` for each j
     - signed 21 bits
   * - Sums
     - ``a_i = Σ (hr·si - hi·sq)``, ``a_q = Σ (hr·sq + hi·si)`` over j
     - signed, exact (below 2^24 in magnitude)
   * - Output
     - ``y = sat(rnd(a, 8))`` for I and Q
     - signed 10 bits

The coefficients (hr, hi) are the RE and IM fields of SEC_COEF, signed 10
bits with 256 = 1.0, and every code from -512 to 511 is used as written.
Thirteen complex multipliers serve one output sample. The tap count T in
effect is ``min(25, max(5, TAPS | 1))``, so an even value is taken as the
next odd one. The coefficients of j > (T - 1)/2 are replaced by zero when
the active copy is loaded, which keeps the latency independent of T.

Coefficient design
------------------

The host fits least-squares taps h_s(j) to the compensating response of the
dispersion of each section and turns them into SEC_COEF codes. The nearest
codes, ``round(256·h_s(j))``, are the best choice for one section. In a
cascade, however, the code errors of the sections add, and in amplitude
where the sections have the same dispersion and therefore the same codes.
The recommended procedure designs the codes of the active sections in
physical order, each against the response of the cascade up to it:

1. Section 0 takes the nearest codes (round half up, limited to −512 and
   511).
2. For section s ≥ 1, E_s is the product of the exact responses of sections
   0 to s, and C_(s−1) the product of the coded responses of sections 0 to
   s − 1. The taps of section s are fitted by weighted least squares so
   that ``C_(s−1)·H_s`` approaches E_s, with weight 1 over the band of the
   tap fit and √(3·10⁻⁴) above it, and are rounded to codes.
3. The codes of section s are then moved by one step at a time, in the real
   or the imaginary part of one tap, while each step lowers the weighted
   error of ``C_(s−1)·H_s`` against E_s.

Each section thereby absorbs part of the code error of the sections before
it, and a single active section keeps its nearest codes. Above the band the
fit weights the gain of the section itself, as the tap fit does, and not
that of the cascade, because the cascade before it is small there and the
section would otherwise take a large out-of-band gain and saturate. With 25
taps the error of six sections stays at that of one, and with 13 taps, which
leave less room for the correction, it lies 4 to 7 dB above it. The
nonlinear rotation between the FIRs is left out of the design. The table
gives the in-band error power of the coded cascade relative to the exact
one (``coefs.cascade_error_db`` in ``dv/py``).

.. list-table::
   :header-rows: 1

   * - Sections
     - Nearest codes (dB)
     - Cascade design (dB)
   * - 1 of 120 ps/nm, 25 taps
     - −42.6
     - −42.6
   * - 2 of 120 ps/nm, 25 taps
     - −36.5
     - −45.0
   * - 6 of 120 ps/nm, 25 taps
     - −27.0
     - −43.1
   * - 1 of −150 ps/nm, 13 taps
     - −45.4
     - −45.4
   * - 6 of −150 ps/nm, 13 taps
     - −29.7
     - −38.9
   * - 6 of 120 ps/nm, 13 taps
     - −31.5
     - −42.5
   * - 6 of the 250 km plan (150 to 43 ps/nm, 25 taps)
     - −33.5
     - −44.1
   * - 6 of ``inv_six_mix`` (150 to −150 ps/nm, 9 to 25 taps)
     - −38.3
     - −43.0

Bypass
------

A bypassed section keeps its pipeline and replaces its settings by the
identity: the operator uses G = 0 (so F = H = 0) and the FIR uses h(0) = 256
and zero elsewhere. The output of a bypassed section is therefore its input
delayed by the section latency, bit for bit, and the chain latency is the
same for any number of active sections. The input code -512, which no
unit produces, leaves a bypassed section as -511. The datapath of a bypassed
section keeps switching.

Look-ahead and start-up
-----------------------

Both units keep the last two input words. The operator forms output word k
when input word k+1 arrives, and the FIR does the same with the output of
the operator. Samples of the look-ahead windows that precede the first
valid word after reset are taken as zero, and the first valid word after
reset produces no output word. The history advances only on valid words,
so a gap in ``dbp_valid_in`` changes the output timing but not the values.

Each unit registers every input at the port before any logic, and its
stages are counted from that port register. The history
registers of each lane are enabled by their own copy of the valid bit. The
copies come from a registered tree of two stages (``ldb_fanout``) with at
most 32 copies per register. The operator grows them from its registered
valid, in step with its own stage 2. The FIR grows them from
``fir_valid_ahead`` after its own port register, so they equal the
registered ``fir_valid_in`` in every clock.

Latency
-------

If input word k+1 is presented with its valid bit in clock c, output word k
is presented with its valid bit in clock c + L.

.. list-table::
   :header-rows: 1

   * - Unit
     - L (clocks)
     - Delay (valid words)
   * - Nonlinear operator
     - 14
     - 1
   * - Dispersion FIR
     - 7
     - 1
   * - Section
     - 21
     - 2
   * - Chain of six sections
     - 126
     - 12

Each figure includes the port register of the unit. The chain output word k
therefore appears 126 clocks after chain input word
k+12, for every combination of bypass, tap count, Taylor order and
smoothing.

Settings and commit
-------------------

Each unit holds an active copy of its settings, reset to the values that
the reset shadow gives: bypass on, first order, smoothing off, G = 0,
C0 = 512, C1 = C2 = 0, 25 taps, h(0) = 256 and zero elsewhere. The bypass
and the tap mask are applied when a copy is loaded.

An output word carries the token when its input word carried it. That
output word and all later ones are computed entirely with the new settings,
and all earlier output words entirely with the old ones. A window that
straddles the boundary therefore uses the settings of its output sample,
in the smoothing FIR and in the dispersion FIR alike. Settings that act in
different pipeline stages are loaded one after the other, each timed from
the token word and the stage that uses it, so every word sees one set.

The lane slices never read an active copy directly. Each unit passes its
active copy through a registered fan-out tree (``ldb_fanout``) of two
stages, in which no register drives more than 32 copies or slices. The
operator holds one copy of its settings per lane. The FIR holds one copy of
its coefficients per 32 lanes, and each slice registers its coefficients at
its pin as the second stage, so the route from the parent to a slice ends on
a register and not on the 44 multiplier inputs of every coefficient bit. The tree adds two clocks, so each active copy
is loaded when the token word is four stages ahead of the stage that uses
it. The copies are not reset. They load from the active copy in every
clock, also while the unit is held in reset, so they hold its reset value
by the time the first word reaches a stage that uses them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Settings
     - Active copy loaded with the token word in stage
     - Used in stage
   * - Nonlinear operator
     - C0, C1, C2, SMOOTH_EN
     - 1
     - 5 of 13 (smoothing products)
   * - Nonlinear operator
     - G, BYPASS
     - 3
     - 7 of 13 (phase product)
   * - Nonlinear operator
     - TAYLOR2
     - 6
     - 10 of 13 (second-order term)
   * - Dispersion FIR
     - coefficients, TAPS, BYPASS
     - one clock before the port register output
     - 3 of 6 (tap products)

The stages in the table are counted after the port register. The FIR loads
its copy in the clock before the registered input word that completes the
window of the token word. It takes the valid bit of that word from
``fir_valid_ahead``, registered once, and the token from the state that
its look-ahead registers will hold.

The shadow fields and ``commit_now`` are registered at the port with the
words, so each unit acts on them one clock after its ports, in the order in
which they arrived. The shadow inputs must not change while a token is
inside the chain. A
pulse on ``commit_now`` loads every active copy in the same clock and drops
any token held in the chain. The slices use the new settings from the
third clock after the pulse, which is before any word presented with the
pulse or later reaches a stage that uses them. The pulse is issued only
while no valid word is in the pipeline, and every later output word,
including one formed from a word that waited in a look-ahead register, uses
the new settings.

Implementation notes
--------------------

Every pipeline stage holds one multiplier or one carry-propagate addition
with a carry-save reduction ahead of it. A clip or a saturation follows the
addition in the same stage. The FIR output and the rotated sample are summed
exactly in one stage and rounded and saturated by ``ldb_round_sat`` in the
next. The operator uses four 10 by 10 squares, three
smoothing products of up to 17 by 10 bits, a 16 by 16 phase product, a 12
by 12 square and eight 10 by 13 rotation products per sample. The FIR uses 52 products
of 11 by 10 bits per sample and polarization. Its tap sum is formed as two
partial sums (taps 0 to 6 and taps 7 to 12), which the stage that forms the
complex output adds, because 13 products in one stage missed 480 MHz.

Verification
------------

The testbench ``dv/dbp/tb_ldb_dbp_chain.sv`` drives the chain at LANES = 16
(and 64 in one test) with random words and random gaps in the valid bit,
and compares every output sample, the token bit and the latency of every
word with a word-level C model written from this page
(``dv/dbp/dbp_golden.c``). Settings change by commits under traffic, each
placed on a random word, and by ``commit_now`` after an input stall. Every
test also checks that its cases were reached.

The testbench binds two checkers into every section
(``dv/dbp/tb_dbp_bind.sv``).
``ldb_dbp_nl_chk`` and ``ldb_dbp_fir_chk`` require every history enable to
equal the valid bit that it replaces, and every settings or coefficient copy
to equal the active copy of two clocks before.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``dbp_taps``
     - Every tap count from 5 to 25 in every section, every TAPS code from
       0 to 31, coefficients at full scale (-512 and 511), FIR output
       saturation, reset settings at the start.
   * - ``dbp_taylor``
     - Both Taylor orders, smoothing on and off with coefficients up to
       1023, F exactly 4095 and clipped beyond it, rotation saturation.
   * - ``dbp_commit``
     - Commits a few words apart, ``commit_now`` after stalls, a token
       dropped by ``commit_now``, settings loaded before the first word.
   * - ``dbp_bypass``
     - All 64 bypass combinations, latency checked on every word.
   * - ``dbp_reset``
     - Reset in mid-traffic with a token in flight, a word in the first
       clock after reset.
   * - ``dbp_commit_l64``
     - As ``dbp_commit`` at LANES = 64.

All six tests pass. The same testbench also builds and passes under
Verilator.

Synthesis
---------

One section (``ldb_dbp_section``) was synthesized at LANES = 16 against the
slow ASAP7 corner with the constraints of the synthesis page, by ``make
synth UNIT=ldb_dbp_section LANES=16``.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 553,623
   * - Registers
     - 73,764
   * - Area
     - 82,903 um²
   * - Worst slack
     - +38 ps (with estimated wires, clock tree and port buffers)
   * - Worst path
     - FIR coefficient copy to a tap product
       (``u_fir.u_coef_fanout`` copy 3 to ``y_ri_s3`` of tap 1 in lane 12)

The slack is what remains after area recovery. About 81 % of the cells are
in the FIR, so a section at LANES = 256 is roughly 8 million cells.

At LANES = 256 each unit is built as a block of the top, with its slices as
black boxes timed from their own models, by ``make synth UNIT=ldb_top
LANES=256`` restricted to the four blocks below (``SYN_TREE="ldb_dbp_fir_lane
ldb_dbp_fir:ldb_dbp_fir_lane ldb_dbp_nl_lane ldb_dbp_nl:ldb_dbp_nl_lane"``).
The target then stops at the link of the top, which is not in the list. The
slack with the slices is that of the block netlist linked with the slice
models, with ideal clocks and no buffering.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 256
     - Cells
     - Slack (ps)
     - Slack with its slices (ps)
   * - ``ldb_dbp_fir_lane``
     - 30,006
     - +85
     -
   * - ``ldb_dbp_fir``
     - 99,087
     - +687
     - +722
   * - ``ldb_dbp_nl_lane``
     - 5,816
     - +11
     -
   * - ``ldb_dbp_nl``
     - 153,077
     - +357
     - +386

Every last-stage copy drives at most four slices, so the paths from the
copies into the slices are the same at every width.

Linear invariant
----------------

With SEC_GAMMA at zero in every section, the bulk filter and the sections
form one linear filter. The chain must then equal the compensating response
``exp(+j·2π·A·D·(f/fs)²)`` of the summed dispersion D, which is CD_DISP plus
the dispersion of every active section, delayed by LANES + CD_TRIM samples.
D is the link dispersion, with the sign of the interface specification.
This is checked at the top level on ``ldb_top`` at LANES = 16, where the bulk
filter covers ±468 ps/nm and each section up to 150 ps/nm.

Each case programs manual mode with every loop off, the ingress DC and IQ
correction off, CD_TRIM = 0, CD_EDGE = 19 (the signal band plus 2.5 GHz),
SEC_GAMMA = 0 and the SEC_COEF codes of the active sections from the
procedure of `Coefficient design`_. The other sections are bypassed. All settings take
effect with one commit. The ADC ports are driven with 1,600 words of noiseless
QPSK at 2 samples per symbol (RRC roll-off 0.1) that carries the summed
dispersion, at 24 ADC codes RMS per part, which is 96 LSB at the ingress
output. Most cases leave random gaps in ``adc_valid``.

A monitor bound to ``ldb_top`` records every word at ``ing_*_out`` and at
``dbp_*_out``. After the simulation a NumPy checker filters the recorded
ingress words with the ideal response over the whole record and compares the
result with the section output. The comparison starts 16 words after the
commit token plus the spread of the response, and it ends where the ingress
record can no longer supply the response. About 24,700 complex samples per
polarization are compared. The SNR is the power of the ideal output over the
power of the error, taken over both polarizations.

Bound
~~~~~

The error power may be at most 1.25 times the error of a double-precision
model of the same settings, plus twice the rounding noise of the chain. The
model runs the overlap-save of the bulk CD page (N = 4·LANES, bins above
CD_EDGE zeroed) and the section FIRs with the 10-bit taps as programmed. Its
error is the overlap-save floor together with the LS-CO fit error of the
sections. The rounding noise is 0.41 LSB² per complex sample for the bulk
filter at L = 16 (bulk CD page, Verification) and 1/6 LSB² for the output
rounding of each active FIR. The operator adds none, because with G = 0 it
returns its input unchanged. The case generator computes the bound from the
field before the simulation, so it never depends on the design output.

Note that the band edge matters. With every bin kept (CD_EDGE = 32), the
double-precision SNR at +468 ps/nm falls from 25.3 dB to 18.9 dB, because
the ideal response is all-pass and the overlap-save error is largest at the
highest bins.

The checker also requires the following, each as a check of its own:

- consecutive word indices at both boundaries, and 13 fewer words at the
  section output than at the ingress output (held in look-ahead),
- exactly one token at each boundary, on the same even word,
- no code −512 at either boundary,
- the best alignment within ±3 samples at the stated delay of LANES + CD_TRIM,
- an error of at most twice the rounding noise against the double-precision
  model run on the recorded ingress words.

Results
~~~~~~~

Each figure was measured with ``make test T=<name>``. Section settings are
given as section, dispersion in ps/nm and taps.

.. list-table::
   :header-rows: 1

   * - Test
     - CD_DISP (ps/nm)
     - Active sections
     - D (ps/nm)
     - Double precision (dB)
     - Bound (dB)
     - Design (dB)
     - Against double precision (LSB²)
   * - ``inv_bulk_p468``
     - 468
     - none
     - 468
     - 24.93
     - 23.92
     - 24.91
     - 0.25 (0.82 allowed)
   * - ``inv_bulk_m468``
     - −468
     - none
     - −468
     - 25.19
     - 24.18
     - 25.17
     - 0.25 (0.82 allowed)
   * - ``inv_one_p``
     - 234
     - 0: 150, 25
     - 384
     - 32.79
     - 31.42
     - 32.72
     - 0.38 (1.15 allowed)
   * - ``inv_one_m``
     - −234
     - 3: −150, 25
     - −384
     - 32.81
     - 31.43
     - 32.74
     - 0.38 (1.15 allowed)
   * - ``inv_three_p``
     - 468
     - 0: 150, 25. 2: 100, 17. 5: 75, 13
     - 793
     - 26.10
     - 24.99
     - 26.02
     - 0.60 (1.82 allowed)
   * - ``inv_three_m``
     - −234
     - 1: −150, 25. 3: −150, 21. 4: −120, 15
     - −654
     - 32.88
     - 31.29
     - 32.61
     - 0.61 (1.82 allowed)
   * - ``inv_six_p``
     - 468
     - all six: 150, 25
     - 1368
     - 26.54
     - 25.34
     - 26.41
     - 0.88 (2.82 allowed)
   * - ``inv_six_m``
     - −468
     - all six: −150, 25
     - −1368
     - 26.63
     - 25.43
     - 26.51
     - 0.88 (2.82 allowed)
   * - ``inv_six_mix``
     - −234
     - 150, −100, 50, −150, 120, −75 with 25, 17, 9, 25, 21 and 13 taps
     - −239
     - 33.83
     - 31.74
     - 33.30
     - 0.92 (2.82 allowed)

The double-precision column is that of the generator, which the bound is
taken from. Every test passes, and each test took 10 to 17 s. The
design stays within 0.55 dB of the double-precision model in every case, so
the fixed-point chain adds little to the overlap-save floor and the fit
error. With the nearest codes in every section the generator gave 23.12 dB
(``inv_six_p``) and 23.18 dB (``inv_six_m``) in double precision, about
2 dB below the bulk filter alone, because the code errors of the six sections
add. The cascade codes raise them to 26.54 and 26.63 dB.

The testbench is ``dv/inv/tb_inv.sv`` with the file list ``dv/inv/inv.f``.
The cases are ``dv/tests/cases/inv_*.txt``, the generator
``dv/inv/gen_inv.py`` writes into ``build/cases/inv/`` and the checker
``dv/inv/check_inv.py`` reads the words from ``build/inv/<name>/``.
