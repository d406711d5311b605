Lorne-DBP design
================

Lorne-DBP is a dual-polarization coherent receiver DSP for 61.44 GBd QPSK,
16QAM and 64QAM at two samples per symbol. It runs at one clock of 480 MHz
and takes LANES samples per polarization per clock (256 in the product). The
ports and registers are specified in the interface specification
(``interface.rst``). This page fixes the unit boundaries, the word format,
the commit token and the rules that every unit follows. The numerics of each
unit are given on its own page under ``units/``.

Data flow
---------

.. code-block:: text

   ADC x4 -> ingress -> bulk CD (FFT, bank multiply, IFFT) -> S1 .. S6 -> MIMO -> FOE -> CPR -> demapper -> packer -> AXI4-Stream
                          |  FFT bins                          (NL, FIR)    ^                  |
                          +-> timing detector -> tr_phase                   +--- update <------+ decision-directed error

Back propagation runs in physical order. The bulk filter undoes the
low-power tail of the span and the first half step of section 1. Section k is
a nonlinear operator followed by its dispersion FIR, which covers the second
half of step k and the first half of step k+1.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Signal prefix
     - Page
   * - Sample ingress
     - ``ldb_ingress`` and its parts
     - ``ing``
     - ``units/ingress.rst``
   * - Forward and inverse FFT
     - ``ldb_fft``, ``ldb_ifft``
     - ``fft``, ``ifft``
     - ``units/fft.rst``
   * - Bulk CD compensator
     - ``ldb_cd_bulk``, ``ldb_cd_coef``
     - ``cdb``, ``cdc``
     - ``units/cd.rst``
   * - Timing recovery
     - ``ldb_timing``
     - ``tr``
     - ``units/timing.rst``
   * - Back-propagation sections
     - ``ldb_dbp_chain``, ``ldb_dbp_nl``, ``ldb_dbp_fir``
     - ``dbp``, ``nl``, ``fir``
     - ``units/dbp.rst``
   * - 2x2 MIMO equalizer
     - ``ldb_mimo_filter``, ``ldb_mimo_update``
     - ``mimo``, ``mup``
     - ``units/mimo.rst``
   * - Frequency offset
     - ``ldb_foe``
     - ``foe``
     - ``units/foe.rst``
   * - Carrier phase recovery
     - ``ldb_cpr``
     - ``cpr``
     - ``units/cpr.rst``
   * - Soft demapper and output
     - ``ldb_demap``, ``ldb_llr_pack``
     - ``dmp``, ``pk``
     - ``units/output.rst``
   * - Blind CD scan
     - ``ldb_cd_scan``
     - ``scan``
     - ``units/scan.rst``
   * - Acquisition sequencer
     - ``ldb_seq``
     - ``seq``
     - ``units/seq.rst``
   * - Performance monitor
     - ``ldb_pmon``
     - ``pmon``
     - ``units/pmon.rst``
   * - Capture buffer
     - ``ldb_capture``
     - ``cap``
     - ``units/capture.rst``
   * - Registers and control
     - ``ldb_regs``
     - ``regs``
     - ``interface.rst``
   * - Shared pieces
     - ``ldb_rst_sync``, ``ldb_ram_sp``, ``ldb_ram_1r1w``, ``ldb_cmul``,
       ``ldb_round_sat``, ``ldb_floor_sat``, ``ldb_fifo``,
       ``ldb_fanout``
     - none
     - ``units/common.rst``

Words
-----

A word is the LANES complex samples of one polarization in one clock. Lane 0
is the earliest sample. A word bus of W-bit samples is ``2*W*LANES`` bits
wide, and lane l holds I in bits ``[2*W*l +: W]`` and Q in bits
``[2*W*l+W +: W]``, both signed two's complement. After the MIMO equalizer a
word holds LANES/2 symbols in the same layout.

Every unit boundary carries an X word, a Y word, a valid bit and the commit
token. The boundary widths are fixed here.

.. list-table::
   :header-rows: 1

   * - Boundary
     - Samples per word
     - Bits (I and Q each)
   * - ADC input
     - LANES
     - 8
   * - Ingress output
     - LANES
     - 10
   * - Bulk CD output, section input and output
     - LANES
     - 10
   * - MIMO output, FOE output, CPR output
     - LANES/2
     - 12
   * - Demapper output
     - LANES/2 symbols, up to 6 LLRs each
     - 5 per LLR

The nominal constellation at the MIMO output (set by the CMA radius) has odd
multiples of a grid step g on each axis. g is 512 for QPSK, 256 for 16QAM and
128 for 64QAM, so the outermost points are at 512, 768 and 896 and the mean
power is close to the same for every format. The CPR slicer and the demapper
use this grid.

There is no backpressure inside the chain. A register that holds history
across words (delay lines, overlap buffer, commutators, look-ahead words,
window buffers, NCO phases, loop filters, adaptive coefficients) advances
only on a valid word. Pure pipeline registers advance every clock. Each unit
has a fixed latency in clocks from a valid input word to the output word that
depends on it last, and a fixed delay in valid words, both independent of tap
counts, bypass and format. A unit whose window reaches past the end of a word
holds one word of look-ahead, so its output word n leaves with input word
n+1 and its delay is one valid word. The carrier phase recovery holds a
second word for its 64QAM refinement, so its delay is two valid words.

Every feedback path is defined in valid words. An update computed from word n
takes effect on word n + D, where D is given for each loop on its unit page.
A result that comes back early because of a gap waits in a queue until its
word arrives. A gap in ``adc_valid`` is therefore transparent: the output
equals that of the same input with the gaps removed. Only ``tr_phase`` and the
input-stall detector run in clock time.

Arithmetic
----------

All arithmetic is two's complement. One rounding rule is used everywhere: add
half an LSB of the result, shift right arithmetically, then saturate
symmetrically to the range ``-(2^(W-1)-1)`` to ``2^(W-1)-1`` of the W-bit
result, so the most negative code never appears. Where a unit page says
"round to W bits after a shift of s", this rule is meant. Truncation is used
only where a unit page says so. Angles are fractions of a turn in two's
complement, so they wrap for free.

The boundary widths were checked against the accuracy target by running the
double-precision chain with each width applied (``make sweep
SWEEP_ARGS=--long``, 10 to 20 dB in 1 dB steps, every format). The largest
penalty against the unquantized chain was 0.012 dB for the 10-bit samples,
0.001 dB for the 12-bit symbols and 0.031 dB for all widths together, on the
rows without cycle slips. The 5-bit LLRs cost 0.13 dB at LLR_SCALE 256 and
0.06 dB at 512. The internal widths of each unit are given on its page, and
the accuracy of the whole bit-true chain is given in ``accuracy.rst``.

Commit token
------------

Registers that change datapath arithmetic are written into one host shadow
bank (the registers marked ``shadow`` in the interface specification). A
write of COMMIT is taken at the next block boundary at the ingress input,
which is the next valid even word (words are counted in pairs from reset,
because an overlap-save block adds two words). That word carries the token,
a bit that travels with the data through every unit.

Each unit holds its own active copy of its shadow fields. The output word
that carries the token, and every later word, is computed entirely with the
new settings. Every earlier output word is computed entirely with the old
settings. A window that straddles the boundary therefore uses the settings of
its output sample. A unit whose settings act in more than one pipeline stage
carries the new settings down the pipeline with the token. The shadow bank
does not change while a token travels, because COMMIT_BUSY refuses every
shadow write until the token has left the last unit.

A commit that changes the bulk dispersion first has the coefficient generator
write the inactive CD bank, and the token is held until the bank is ready.
The bulk CD unit toggles its bank select when the token reaches its bank
multiply. The select toggles only for a commit for which a bank was written,
so a commit of other fields keeps the CD bank.

The signal ``commit_now`` loads every active copy at once and toggles the CD
bank select if a bank was written. It is issued by the register block when a
commit is pending or in flight while the input is stalled (no valid word for
STALL_CLOCKS clocks), after any bank generation has finished. The pipeline
then holds no valid word, so no output word sees a mix. The token that was in
flight, if any, is dropped at every unit it has not yet left.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-register
synchronizer, which feeds a registered tree of reset copies. Each copy is
cleared by ``rst_n`` directly and takes the value of the copy above it one
clock later, so the release moves down the tree one stage per clock while the
assertion reaches every register at once. The tree has two stages. The
second holds one copy per unit, or one copy per group of reset registers for
a unit with more of them than one net may reach (the register block, the
timing unit, the CD scan and the MIMO), which takes its copies as a wider
``rst_n``. Every register is therefore the same number of stages from the
synchronizer. All units therefore leave reset in the same clock, and
the release is a register-to-register path that synthesis times like data.
The clock counts and the limit of 32 loads per copy are given under Reset in
the interface page.

While the synchronized reset is active, PREADY and TVALID are low and ADC
words are ignored. The register block takes one copy of the second stage
per register group, and the register that drives PREADY is cleared by one
of these copies. It is released in the same clock as every other
copy, so no access completes while any unit is still in reset. Control state is reset, datapath
registers are not, and no output depends on a datapath register before a
valid word has passed it. The first clock after the release accepts an APB
access and an ADC word.

Latency and loop delays
-----------------------

Each unit page gives its latency in clocks and valid words and the delay D of
every loop it closes. The budget is set by the statement of work at 320 clocks
from ingress input to LLR output with all six sections on. The ADC word is
registered once at the top before the ingress input, so that the register
block can place the token and ``commit_now`` from registers (register block
page, Token placement and input stall). The latency from the ADC port, and
the delay of the timing loop through the ADC, are one clock more than the
sums of the unit pages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Budget (clocks)
   * - Ingress
     - 12
   * - Bulk CD (block forming, FFT, multiply, IFFT)
     - 76
   * - Six sections (nonlinear operator 13, FIR 6)
     - 114
   * - MIMO
     - 12
   * - FOE derotator
     - 8
   * - CPR (with the 64QAM refinement)
     - 56
   * - Demapper, packing, FIFO
     - 8
   * - Total
     - 286

The datapath units register their inputs at the port before any logic, so a
signal that crosses a unit boundary leaves a register and meets at most one
level of logic before the next one (synthesis page, Boundary signals). Each
port stage adds one clock to its unit. The six sections then take 126
clocks (operator 14, FIR 7), 12 more than their line above, the MIMO takes
11, the FOE 7, and the demapper, packing and FIFO take 8. The whole chain stays well
within the 320 clocks of the target (README, Figures).

Connections
-----------

The register block (``ldb_regs``) holds the host shadow bank and the direct
registers and drives them to the units as ports named after the register and
field in lower case: ``sh_<register>_<field>`` for a shadow field and
``cfg_<register>_<field>`` for a direct field (for example
``sh_sec_coef`` for the SEC_COEF fields of all sections, section s and tap j
at ``[(13*s+j)*20 +: 20]`` with RE in the low ten bits). Status that units
report comes back as ``st_<name>``, and each counter increment as
``inc_<name>``. Unit datapath ports carry the unit's prefix, for example
``ing_x_in``, ``ing_valid_in``, ``ing_token_in``, ``ing_x_out``. The shared
widths and format codes are in the include file ``ldb_params.vh``, and the
register addresses in ``ldb_regmap.vh``.

The register block counts valid ADC words from reset and drives the token
into the ingress on the next valid word of even index once a commit is
accepted and any CD bank is written. A word keeps its index through the
chain, so every unit sees the token on the first word of a block. The packer
reports the token leaving the last unit (``pk_token_out``), which ends
COMMIT_BUSY.

In ``ldb_top`` each unit boundary is a set of wires named
``<prefix>_x_out``, ``<prefix>_y_out``, ``<prefix>_valid_out`` and
``<prefix>_token_out`` for the prefixes ``ing`` (ingress), ``cdb`` (bulk CD),
``dbp`` (last section), ``mimo``, ``foe`` and ``cpr``. Testbench monitors
bind to these names.

Two feedback paths run against the data from the CPR: its decision-directed
error words to the MIMO update (``cpr_err_x``, ``cpr_err_y``) and its phase
increment of each word to the FOE frequency loop (``cpr_ft_inc``,
``cpr_ft_valid``). Both leave registers.
