Synthesis
=========

Lorne-DBP is synthesized unit by unit for the ASAP7 PDK at the slow corner
(SS NLDM libraries, regular threshold), against one clock ``clk`` of
2.083 ns (480 MHz). The platform's don't-use cells are barred, and RAM
macros are taken from their Liberty views. Every register keeps the polarity
of the RTL so that the netlist can be checked for equivalence register by
register. The tool, its version and its options are listed in
``tools/README.rst``.

Constraints
-----------

The constraints are in ``syn/ldb.sdc``. They are the same for every unit and
for the top, and are written for layout as well. Times are in picoseconds, the unit of the ASAP7
libraries.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 2083 ps
     - 122.88 GS/s per polarization divided by the 256-sample word.
   * - Maximum input delay, all inputs but ``clk``
     - 416.6 ps (a fifth of the period)
     - Every input is driven by a register on ``clk`` in the neighbouring
       unit or in the logic around the block. This covers its
       clock-to-output delay and the route between the blocks.
   * - Maximum output delay, all outputs
     - 416.6 ps
     - Every output is captured by a register on ``clk`` in the next unit or
       outside the block. This covers its setup time and the route.
   * - Minimum input and output delay
     - 0 ps
     - The far register is assumed to change right at the clock edge and to
       need no more hold time than a register inside the block, so hold is
       repaired inside the block.

``rst_n`` carries the same input delays as the data inputs because its
release from the reset synchronizer must meet recovery at every register.
There are no false paths or multicycle paths.

Assembled top
-------------

The full-width top is too large to synthesize flat on one machine (about 5.6
million cells at LANES = 16, and it grows about linearly with LANES). ``make synth``
therefore builds it from blocks, each synthesized once at the LANES of the
top with its own units kept as black boxes. The blocks and their order are
listed in ``SYN_TREE`` in ``syn/synth.mk``. A wide unit is built from a
slice module that holds one lane, one output sample or one symbol, so that
the slice is synthesized once and instanced across the word.

.. list-table::
   :header-rows: 1

   * - Block
     - Units kept as black boxes
     - Instances in the top
   * - ``ldb_ingress``
     - ``ldb_ing_stats``, ``ldb_ing_skew``, ``ldb_ing_iq``
     - one each
   * - ``ldb_ing_skew``
     - ``ldb_ing_skew_sample`` (one output sample)
     - 4·LANES samples
   * - ``ldb_cd_bulk``
     - ``ldb_fft``, ``ldb_ifft``, ``ldb_cd_mult_lane`` (one lane of one
       word)
     - two FFTs, two IFFTs, 2·LANES multiplier slices
   * - ``ldb_fft``
     - ``ldb_fft_engine`` (forward)
     - two engines in each FFT
   * - ``ldb_ifft``
     - ``ldb_ifft_engine`` (inverse)
     - two engines in each IFFT
   * - ``ldb_dbp_nl``, ``ldb_dbp_fir``
     - ``ldb_dbp_nl_lane``, ``ldb_dbp_fir_lane`` (one lane)
     - LANES lanes in each
   * - ``ldb_mimo_eq``
     - ``ldb_mimo_sym`` (one symbol), ``ldb_mimo_grad`` (one tap)
     - LANES/2 symbols, 60 taps
   * - ``ldb_cpr``
     - ``ldb_cpr_est``, ``ldb_cpr_refine``
     - two each
   * - ``ldb_cpr_est``
     - ``ldb_cpr_dist`` (one symbol)
     - LANES/2 symbols
   * - ``ldb_top``
     - the units of the chain, with the six ``ldb_dbp_nl`` and six
       ``ldb_dbp_fir`` in place of ``ldb_dbp_chain``, ``ldb_pmon``,
       ``ldb_cd_scan``, ``ldb_seq`` and the three parts of the capture unit
       (``ldb_capture_group``, ``ldb_capture_llr``, ``ldb_capture_read``)
     - one
   * - ``ldb_regs``, ``ldb_timing``, ``ldb_foe``, ``ldb_demap``,
       ``ldb_llr_pack``, ``ldb_pmon``, ``ldb_cd_scan``, ``ldb_seq``,
       ``ldb_capture_group``, ``ldb_capture_llr``, ``ldb_capture_read``
     - none
     - one each, seven groups

The synthesis tool refuses a Liberty cell of 65,000 pins or more, which was
found by reading cells of made-up pins. The models of ``ldb_dbp_chain``
(83,817 pins) and ``ldb_capture`` (116,322 pins) are over that limit at
LANES = 256, so the glue logic of the chain and of the capture unit (the
section sequence, the tap rows, the OR tree and the capture control) is
synthesized with the top, and their parts are its blocks. The largest model
is then that of ``ldb_capture_group`` (30,720 pins at LANES = 256), which is
built with ``ROW_W`` set to 24·LANES. ``ldb_seq`` is a block of its own so
that its 156 reset registers hang on its own reset input.

``ldb_cpr_dist`` and ``ldb_ing_skew_sample`` have no LANES parameter and are
read without one (``SYN_NO_LANES``). The multiplier slice takes its bin
numbers as ports, which the parent ties to constants, so one netlist serves
every lane.

After a block is synthesized, the worst setup slack of every port bit is
taken from its netlist (ideal clock, no wire load) under ``syn/ldb.sdc``, and
``syn/port_model.py`` writes a Liberty cell of the block from those slacks.
An input gets a setup time equal to the delay of its worst path into the
block, and an output a clock-to-output delay equal to its worst path out of
the block. The parent block is synthesized with that cell in place of the
unit, so the paths from its own logic into and out of the unit are timed
in its synthesis. Each parent is also timed once more from its netlist and
the cells of its units, with ideal clocks and no wire load, which covers the
paths that run from one unit to another through wires only. That second
figure decides for a block whose synthesis found no path with logic on it
and for the top. Elsewhere it is kept for reference,
because it leaves the buffering of high fan-out nets to layout and is far
more negative on them.

The linked netlist (``linked.v``) holds the netlist of every block, each
once, and ``ldb_top`` instantiates them. The run fails when a block fails or
exceeds the memory limit, when a unit of a parent has no model, when a
block was built at another LANES than the top, when the linked netlist
instantiates a module that is neither a library cell, a macro nor a block,
when a slack cannot be parsed, and when the worst slack of any block or of
the top is negative. Each block runs under a limit of 7 GB of address space
(``SYN_MEMORY_LIMIT``, in bytes, 7,000,000,000 by default), one block at a
time. A block is synthesized again only when one of the files that it reads
has changed (its own RTL, the RTL below it down to its black boxes and the
include files of these) or when one of its units was built again.
These failures were provoked on the full-width build by removing the model
of ``ldb_cpr_dist``, by writing ``lanes=64`` and an unreadable slack into
the ``result.txt`` of two blocks, and by removing the timing of the linked
top. ``make synth`` stopped with a message in each case.

The reset synchronizer feeds a tree of two register stages, whose leaves
drive the reset input of one block each, so the release reaches every unit
in the same clock through register-to-register paths. ``ldb_regs`` holds
the second stage itself, with one copy per register group, because its 3,435
reset registers at LANES = 256 are more than one net may reach. ``ldb_cd_scan`` and
``ldb_seq`` are blocks of their own for this reason. Synthesized inside the
top, their 1,167 and 156 reset pins hung on one net of the linked netlist.
The port models give a reset input no load beyond one pin, because a port is
timed from an ideal driver, so the linked top does not see how many reset
pins a leaf reaches inside a block.

The decision-directed error from the CPR to the MIMO (``cpr_err_x``,
``cpr_err_y``, ``cpr_err_valid``) is reported on its own in
``blocks/ldb_top/sta/through.txt``.

Note that the port models are conservative for a port bit whose worst paths
inside the block run through a combinational path to an output, and that the
paths between units are timed without the wire between them. The fifth of
the period that ``syn/ldb.sdc`` leaves at every port of a unit covers that
wire.

Running
-------

A run is started from the repository root.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make synth``
     - The assembled top at LANES = 256 (``UNIT=ldb_top``, the default).
       ``LANES=16`` or ``64`` builds the same top at that width.
   * - ``make synth UNIT=<module> LANES=<n>``
     - One module at one width, flat.
   * - ``make synth-units``
     - The list ``SYN_UNITS`` in ``syn/synth.mk``, one unit after the other.
       Every unit is run, and the target fails at the end if any unit
       failed.
   * - ``make equiv UNIT=<module> LANES=<n>``
     - One module synthesized flat with the inner stages of synthesis kept,
       then its netlist proved equivalent to the RTL, with the RAM macros
       compared at their pins. Results go into
       ``build/syn/<module>_l<LANES>_eq/``.

The design is read from ``syn/synth.f``, which includes ``rtl/ldb.f``. One
back-propagation section is the module ``ldb_dbp_section`` (``ldb_dbp_nl``
followed by ``ldb_dbp_fir``), which ``ldb_dbp_chain`` instantiates six
times, so a section is synthesized from the same RTL as the chain. A single
module writes its results into ``build/syn/<module>_l<LANES>/``, and the
assembled top into ``build/syn/ldb_top_l<LANES>/``, with one folder per
block under ``blocks/``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``netlist.v``
     - Gate netlist.
   * - ``cells.txt``
     - Cell count and area by cell.
   * - ``timing.txt``
     - Cells, registers, area and slack.
   * - ``worst_path.txt``
     - The worst path of each kind, with every cell on it.
   * - ``result.txt``
     - Cells, registers, area, worst setup slack and the ends of the worst
       path, one ``name=value`` per line.
   * - ``ports.txt``, ``model.lib`` (blocks)
     - Worst setup slack of every port bit, and the Liberty cell written
       from it.
   * - ``sta/`` (blocks with units)
     - Slack, worst paths and worst endpoints of the block timed from the
       models of its units.
   * - ``blocks.txt``, ``linked.v``, ``report.txt`` (assembled top)
     - One line per block, the linked netlist, and the cells of the whole
       design with the worst slack.

Every run prints one line ``synth <module> LANES=<n> cells=<c> wns=<ps> ps``,
followed by the ends of the worst path when the clock is missed. A run fails
when synthesis fails, when the netlist or the timing estimate is missing or
cannot be parsed, or when the worst setup slack is negative.

The worst setup slack is the synthesis tool's estimate after layout, which
includes wire loads, the clock tree and the buffers at the ports. The
netlist leaves the buffering of high fan-out nets to layout, so the timing
of the netlist as written (ideal clocks, no buffers) is far more negative on
those nets. That figure is kept in ``timing.txt`` for reference and does not
decide a run. Hold is not timed in synthesis. The minimum delays of the SDC
take effect in layout.

Equivalence
-----------

``make equiv`` proves the netlist of one unit equal to its RTL. The RTL is
written as a reference in which the RAM macros are black boxes, and the
proof lets the registers of the netlist differ from those of the RTL
(merged, copied or moved), as long as every power-up state of the netlist
acts as one of the RTL. An unknown value of the RTL must be matched for
either value. The run fails unless the proof is complete.

.. list-table::
   :header-rows: 1

   * - Unit
     - LANES
     - Result
     - Time
     - Measured by
   * - ``ldb_capture``
     - 16
     - equivalent
     - 4 s with synthesis
     - ``make equiv UNIT=ldb_capture LANES=16``
   * - ``ldb_capture``
     - 64
     - equivalent
     - 9 s with synthesis
     - ``make equiv UNIT=ldb_capture LANES=64``
   * - ``ldb_capture``
     - 256
     - equivalent
     - 36 s with synthesis, 0.75 GB
     - ``make equiv UNIT=ldb_capture LANES=256``

A netlist with one output inverter of ``ldb_capture`` replaced by a buffer
was reported as not equivalent, so the check can fail. The figures are for
the unit with the tap chain, whose taps sit outside it.

Boundary signals
----------------

The port budget of ``syn/ldb.sdc`` assumes that every signal crossing the
boundary of a block leaves a register and meets at most one level of logic
before the next register. ``make boundary LANES=<n>`` checks this on the
linked netlist of ``make synth`` with ``syn/check_boundary.py`` and writes
``boundary.txt`` beside ``linked.v``. The blocks instanced in ``ldb_top``
are checked. An output of a block must be driven by a register through
buffers and inverters only. For an input, the levels of logic on the worst
path from the register before it to the register after it are counted
across the top and both blocks, and must not exceed one.

The cell libraries give the direction of every pin and tell which cells
hold state. A macro pin counts as a register pin and a port of the top as a
register outside it. Each block is reduced to the levels at its own ports
before its parent is read, so only one block is held in memory. The check
fails on a violation, on a netlist line it cannot read, on a cell found in
no library and on a net without a driver. Each line of the report gives the
instance, the port, its side, the number of bits that break the rule and
the largest number of levels (``3+`` for three or more).

The units that are synthesized with the top (the glue of the chain and of
the capture unit, the reset synchronizer) have no boundary in the netlist,
so their ports are not checked.

Results of the assembled top
----------------------------

A second full-width run of ``make synth``, after the changes described
with the LANES = 16 results below, rebuilt every block within the 7 GB limit
and every block meets the clock by its synthesis. The synthesis of the top
itself then stopped while it read the models of its units. The synthesis
tool refuses the Liberty model of ``ldb_dbp_chain`` (83,817 pins in one
cell) and that of ``ldb_capture`` (116,322 pins), each of them also when it
is read alone. The linked top was therefore not timed at 256 lanes after
the changes, and the table of this section gives the earlier run except for
the blocks below.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 256, second run
     - Cells
     - Slack (ps)
     - Slack with its units (ps)
     - Worst path in synthesis
   * - ``ldb_cd_mult_lane``
     - 6,702
     - 4
     -
     - ``mul_half_in`` to ``trim_re_q[8]``
   * - ``ldb_cd_bulk``
     - 96,719
     - 37
     - -2,965
     - ``u_coef.a_twice_gg[11]`` to ``u_coef.delta[2][43]``
   * - ``ldb_mimo_eq``
     - 317,183
     - 22
     - -426
     - ``u_update.u_check.chk_dc[1][1]`` to ``u_update.u_check.chk_a_ii[30]``
   * - ``ldb_regs``
     - 15,043
     - 12
     -
     - ``paddr[7]`` to ``prdata[3]``
   * - ``ldb_cd_scan``
     - 775,057
     - 27
     -
     - ``u_corr.front_tag[3][1]`` to ``u_corr.gen_cand[0].gen_term[29].prod_ii[26]``

``ldb_cd_bulk`` timed with its units misses on the trim select
(``mul_trim``), which one register of ``ldb_cd_mult`` drives into all 512
multiplier slices through one select. The bank select and the all-pass flag
have the same shape. These nets can only be buffered in layout. A register
copy per group of slices would act one clock late, because
``commit_now``, ``seq_swap`` and the token that choose these values arrive
in the clock in which the slices use them. Moving the copies one stage
earlier would need those inputs a clock sooner from ``ldb_regs`` and
``ldb_seq``, and delaying the data to match would add one clock to the
latency that the CD page gives.

In the earlier run at LANES = 256 every block was synthesized at full width within the 7 GB
limit, and the linked top was timed (``make synth``). The blocks took 34
minutes in all with four threads (``SYN_THREADS=4``), and the largest peak
of one block was 3.5 GB resident (``ldb_top``). The design holds 93,431,662
cells in an area of 13,678,733 µm². Every block meets the clock by the
synthesis estimate, with 0 ps to spare in the worst case
(``ldb_ing_skew_sample``). The run still fails, because the linked top,
timed from the models of its units with ideal clocks and no buffering,
misses the clock by 6,327 ps.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 256
     - Instances
     - Cells
     - Slack (ps)
     - Slack with its units (ps)
     - Worst path in synthesis
   * - ``ldb_dbp_fir_lane``
     - 1,536
     - 29,206
     - 5
     -
     - ``g_tap[2].xq_s2[1]`` to ``g_tap[2].x_ri_s3[19]``
   * - ``ldb_dbp_fir``
     - 6
     - 64,142
     - 356
     - -893
     - ``fir_coef_active`` to the lane slices
   * - ``ldb_dbp_nl_lane``
     - 1,536
     - 5,713
     - 2
     -
     - ``nl_c1[2]`` to ``product1_s5[25]``
   * - ``ldb_dbp_nl``
     - 6
     - 127,858
     - 238
     - -1,250
     - the active settings to the lane slices
   * - ``ldb_dbp_chain``
     - 1
     - 12
     - 626 (wires only)
     - 626
     -
   * - ``ldb_cpr_dist``
     - 256
     - 15,071
     - 9
     -
     - ``format_s2[0]`` to ``g_phase[30].err_q_s3[3]``
   * - ``ldb_cpr_est``
     - 2
     - 441,043
     - 2
     - 269
     -
   * - ``ldb_cpr_refine``
     - 2
     - 167,924
     - 22
     -
     - ``term_en_s28[1]`` to ``g_window[0].pair_q_s29[0][18]``
   * - ``ldb_cpr``
     - 1
     - 934,061
     - 54
     - -8,059
     - ``u_first_line.g_macros.rrow_sel_q`` to ``u_first_y.g_sym[83].qc_s2[23]``
   * - ``ldb_ing_skew_sample``
     - 1,024
     - 2,382
     - 0
     -
     - ``skew_taps[23]`` to ``pair[70]``
   * - ``ldb_ing_skew``
     - 1
     - 107,484
     - 110
     - -1,035
     - ``delay_act[6]`` to ``window[3858]``
   * - ``ldb_ing_stats``, ``ldb_ing_iq``
     - one each
     - 175,915, 752,393
     - 14, 45
     -
     - ``g_pol[0].phase_acc[17]`` to ``g_pol[0].g_sample[223].phase_prod_r6[23]``
       (``ldb_ing_iq``)
   * - ``ldb_ingress``
     - 1
     - 53,254
     - 8
     - 47
     - ``cfg_ing_ctrl_dc_shift[0]`` to ``g_dc[3].dc_state[31]``
   * - ``ldb_fft_engine``
     - 4
     - 694,097
     - 67
     -
     - a butterfly of stage 1 to a twiddle product
   * - ``ldb_fft``
     - 2
     - 624,093
     - 5
     - 39
     - ``g_stage1[113].u_bfly.bot[3]`` to ``g_stage1[113].u_twiddle_bot.g_multiply.re_im_q[28]``
   * - ``ldb_ifft_engine``
     - 4
     - 726,459
     - 62
     -
     - a butterfly of stage 4 to a twiddle product of stage 3
   * - ``ldb_ifft``
     - 2
     - 765,472
     - 33
     - 200
     - ``twiddle_half_q[171]`` to ``g_stage1[171].u_twiddle1.g_multiply.re_im_q[29]``
   * - ``ldb_cd_mult_lane``
     - 512
     - 6,309
     - 12
     -
     - ``coef_im_y_b[1]`` to ``u_mul_y.prod_ii[26]``
   * - ``ldb_cd_bulk``
     - 1
     - 96,860
     - 32
     - -2,431
     - ``u_coef.a_twice_gg[11]`` to ``u_coef.delta[4][43]``
   * - ``ldb_mimo_sym``, ``ldb_mimo_grad``
     - 128, 60
     - 90,025, 29,936
     - 4, 4
     -
     - ``win_y[1]`` to ``g_out[1].g_in[1].g_tap[14].rr[24]`` (``ldb_mimo_sym``)
   * - ``ldb_mimo_eq``
     - 1
     - 317,442
     - 2
     - -448
     - ``u_update.u_check.chk_dc[4][1]`` to ``u_update.u_check.chk_b_ir[31]``
   * - ``ldb_regs``, ``ldb_timing``, ``ldb_foe``, ``ldb_demap``,
       ``ldb_llr_pack``, ``ldb_pmon``
     - one each
     - 15,064, 258,941, 1,567,544, 706,231, 165,642, 164,910
     - 13, 24, 6, 27, 155, 35
     -
     - ``u_est.level3_re[1][1]`` to ``u_est.word_re[26]`` (``ldb_foe``)
   * - ``ldb_top``, with ``ldb_cd_scan``, ``ldb_seq`` and the reset
       synchronizer
     - 1
     - 807,219
     - 5
     - -6,327
     - ``u_mimo/inc_cma_restart`` to ``u_regs/inc_cma_restart``

The slack is the synthesis estimate of the layout and decides for every
block but ``ldb_dbp_chain``, which held wires only in that run and now also
holds the capture taps of its six sections. The slack with its units
is that of the netlist linked with the models of its units, with ideal
clocks and no buffering. It is negative wherever one register or port of the
parent drives every slice (each active coefficient bit of ``ldb_dbp_fir``
reaches its 256 lane slices through one inverter), and layout buffers those
nets.

The linked top is timed from the models of its eleven units in the same
way. Its worst paths are listed below.

.. list-table::
   :header-rows: 1

   * - Path in the linked top at LANES = 256
     - Slack (ps)
     - Cause
   * - ``u_rst_sync.sync_q`` to every unit's ``rst_n`` and to the registers
       of ``ldb_cd_scan``
     - -6,327
     - The synchronized reset reaches 1,371 pins from one inverter, which
       layout buffers as a reset tree.
   * - ``commit_now``, ``seq_swap``, ``sh_cd_edge``, ``sh_cd_trim`` into
       ``ldb_cd_bulk``
     - -2,637 to -840
     - The model of ``ldb_cd_bulk`` carries the unbuffered fan-out of these
       inputs to its 512 multiplier slices.
   * - ``u_mimo/inc_mimo_drop``, ``inc_cma_restart``, ``inc_mimo_repeat``
       to ``ldb_regs``
     - -139, -48, -50
     - Logic on both sides of the port. ``ldb_mimo_update`` forms the event
       pulses from its registers through gates, and ``ldb_regs`` adds them
       to its counters before a register, so the two units together take
       more than the period. The port budget of ``syn/ldb.sdc`` assumes a
       register on one side.
   * - The decision-directed error, ``u_cpr/cpr_err_valid`` to
       ``u_mimo/mup_dd_valid``
     - 1,715
     - Reported on its own in ``blocks/ldb_top/sta/through.txt``.
   * - Worst path inside the top block, in ``ldb_cd_scan``
       (``u_cd_scan.u_corr.gen_cand[3].gen_term[19].prod_rr[27]``)
     - 126
     - Synthesized with the top.

At LANES = 16 the tree was built completely and ``make synth LANES=16``
passes. The design holds 6,192,145 cells in an area of 912,839 µm². Every
block meets the clock by its synthesis, with 0 ps to spare in the worst case
(``ldb_ing_skew_sample``), and the linked top meets it by 317 ps. Its worst
path runs from ``u_ingress/inc_clip_yq[0]`` to ``u_regs``. The synthesis of
the top itself has 297 ps to spare, on the APB read data that passes from
``u_regs/prdata`` to the port. The decision-directed error from the CPR to
the MIMO has 1,728 ps to spare.

Three changes closed the misses of the earlier build of this tree. The event
pulses of ``ldb_mimo_eq`` (``inc_cma_restart``, ``inc_mimo_drop``,
``inc_mimo_repeat``) now leave the unit from flops, one clock later (see the
MIMO page). The accumulators of the coefficient generator in
``ldb_cd_coef`` add as two 18-bit halves, with both upper sums formed beside
the lower one and chosen by its carry. The multiplier slice applies the
all-pass bank after its trim table, so ``commit_now`` and ``seq_swap``
reach the slice registers through the bank swap and one select only. Before
that change they went through the trim product and the table, and the
linked top missed by 124 and 66 ps from ``u_regs`` into ``ldb_cd_bulk``.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 16
     - Instances
     - Cells
     - Slack (ps)
   * - ``ldb_regs``, ``ldb_timing``, ``ldb_foe``, ``ldb_demap``,
       ``ldb_llr_pack``, ``ldb_pmon``
     - one each
     - 15,023, 16,877, 108,177, 40,996, 9,953, 14,277
     - 10, 4, 5, 21, 176, 11
   * - ``ldb_capture``, ``ldb_cd_scan``
     - one each
     - 10,930, 69,122
     - 1,054, 2
   * - ``ldb_ingress`` with ``ldb_ing_stats``, ``ldb_ing_skew``,
       ``ldb_ing_iq``
     - one each
     - 8,126, 13,020, 10,902, 61,220
     - 26, 241, 287, 18
   * - ``ldb_ing_skew_sample``
     - 64
     - 2,382
     - 0
   * - ``ldb_cd_bulk`` with ``ldb_fft``, ``ldb_ifft``
     - one, two, two
     - 10,737, 39,207, 47,509
     - 8, 7, 17
   * - ``ldb_fft_engine``, ``ldb_ifft_engine``, ``ldb_cd_mult_lane``
     - four, four, 32
     - 15,715, 16,782, 5,558
     - 12, 88, 12
   * - ``ldb_dbp_chain`` with ``ldb_dbp_nl``, ``ldb_dbp_fir``
     - one, six, six
     - 12, 8,273, 6,140
     - 626 (wires only), 302, 462
   * - ``ldb_dbp_nl_lane``, ``ldb_dbp_fir_lane``
     - 96 each
     - 5,713, 29,206
     - 2, 5
   * - ``ldb_mimo_eq`` with ``ldb_mimo_sym``, ``ldb_mimo_grad``
     - one, eight, 60
     - 140,587, 90,025, 8,077
     - 16, 4, 4
   * - ``ldb_cpr`` with ``ldb_cpr_est``, ``ldb_cpr_refine``
     - one, two, two
     - 82,620, 20,140, 9,759
     - 12, 461, 200
   * - ``ldb_cpr_dist``
     - 16
     - 15,071
     - 9
   * - ``ldb_top`` with ``ldb_seq``
     - one
     - 1,161
     - 297 (synthesis), 317 (linked)

Results of single units
-----------------------

The table was measured with the commands given in its last column, on one
machine with 8 threads. The slack is near zero wherever the clock is met,
because synthesis trades every picosecond to spare for area.

.. list-table::
   :header-rows: 1

   * - Unit
     - LANES
     - Cells
     - Worst setup slack (ps)
     - Worst path start
     - Worst path end
     - Measured by
   * - ``ldb_regs``
     - 256
     - 14,419
     - 5
     - ``paddr[8]``
     - ``prdata[11]``
     - ``make synth UNIT=ldb_regs LANES=256``
   * - ``ldb_ingress``
     - 16
     - 211,861
     - 5
     - ``u_skew.coef_act[73]``
     - ``u_skew.pair[478]``
     - ``make synth-units``
   * - ``ldb_fft``
     - 16
     - 68,886
     - 7
     - ``s1_twiddle_half_q[9]``
     - ``g_stage1[9].u_twiddle_bot.g_multiply.im_re_q[29]``
     - ``make synth UNIT=ldb_fft LANES=16``
   * - ``ldb_ifft``
     - 16
     - 78,980
     - 26
     - ``u_engine0.g_inverse.g_stage[0].g_position[6].g_bfly.u_bfly.top[16]``
     - ``g_stage1[6].u_twiddle0.g_multiply.im_re_q[28]``
     - ``make synth UNIT=ldb_ifft LANES=16``
   * - ``ldb_cd_bulk``
     - 16
     - 481,176
     - 8
     - ``u_mult.gen_word[1].gen_lane[8].coef_im_b[5]``
     - ``u_mult.gen_word[1].gen_lane[8].u_mul_y.prod_ii[26]``
     - ``make synth UNIT=ldb_cd_bulk LANES=16``
   * - ``ldb_timing``
     - 16
     - 16,915
     - 13
     - ``tr_band_y[1]``
     - ``gen_slot[0].gen_pol[1].prod_rr[30]``
     - ``make synth-units``
   * - ``ldb_dbp_section``
     - 16
     - 525,306
     - 7
     - ``u_fir.fir_coef_active[251]``
     - ``u_fir.g_lane[0].g_tap[12].y_ii_s3[19]``
     - ``make synth UNIT=ldb_dbp_section LANES=16``
   * - ``ldb_mimo_eq``
     - 16
     - 1,388,448
     - 11
     - ``u_update.u_check.g_bin[1].u_minus.bin_resp[3]``
     - ``u_update.u_check.g_det[2].u_det.det_b_rr[31]``
     - ``make synth UNIT=ldb_mimo_eq LANES=16``
   * - ``ldb_foe``
     - 16
     - 108,177
     - 5
     - ``u_est.g_pol[0].g_sym[0].u_power.square_im[3]``
     - ``u_est.g_pol[0].g_sym[0].u_power.ss_ri[30]``
     - ``make synth UNIT=ldb_foe LANES=16``
   * - ``ldb_foe``
     - 64
     - 398,989
     - 5
     - ``u_est.g_pol[1].g_sym[20].u_power.square_im[5]``
     - ``u_est.g_pol[1].g_sym[20].u_power.ss_ri[30]``
     - ``make synth UNIT=ldb_foe LANES=64``
   * - ``ldb_cpr``
     - 16
     - 391,264
     - 27
     - ``y_s0[97]``
     - ``u_est_y.g_sym[4].u_dist.g_step[16].cos_i[18]``
     - ``make synth UNIT=ldb_cpr LANES=16``
   * - ``ldb_demap``
     - 16
     - 40,996
     - 21
     - ``scale_s2[2]``
     - ``g_axis[6].g_bit[1].product[25]``
     - ``make synth-units``
   * - ``ldb_llr_pack``
     - 16
     - 9,953
     - 176
     - ``cfg_eff_llr_en``
     - ``held[0][114]``
     - ``make synth-units``
   * - ``ldb_cd_scan``
     - 16
     - 71,099
     - 1
     - ``u_corr.front_tag[3][1]``
     - ``u_corr.gen_cand[2].gen_term[1].prod_ii[27]``
     - ``make synth UNIT=ldb_cd_scan LANES=16``
   * - ``ldb_cd_scan``
     - 64
     - 208,016
     - 5
     - ``u_corr.front_tag[3][5]``
     - ``u_corr.gen_cand[2].gen_term[0].prod_ii[27]``
     - ``make synth UNIT=ldb_cd_scan LANES=64``
   * - ``ldb_seq``
     - 16
     - 1,095
     - 365
     - ``cfg_seq_slip_max[1]``
     - ``state_words[11]``
     - ``make synth UNIT=ldb_seq LANES=16``
   * - ``ldb_pmon``
     - 16
     - 14,277
     - 11
     - ``ratio_held[2]``
     - ``error_x_low[31]``
     - ``make synth UNIT=ldb_pmon LANES=16``
   * - ``ldb_pmon``
     - 64
     - 44,009
     - 34
     - ``ratio_held[2]``
     - ``error_x_low[31]``
     - ``make synth UNIT=ldb_pmon LANES=64``
   * - ``ldb_pmon``
     - 256
     - 164,910
     - 35
     - ``ratio_held[2]``
     - ``error_y_low[31]``
     - ``make synth UNIT=ldb_pmon LANES=256``
   * - ``ldb_timing``
     - 256
     - 259,333
     - 29
     - ``tr_band_x[83]``
     - ``gen_slot[1].gen_pol[0].prod_ir[30]``
     - ``make synth UNIT=ldb_timing LANES=256``
   * - ``ldb_ingress``
     - 64
     - 754,634
     - 21
     - ``u_skew.coef_act[182]``
     - ``u_skew.pair[6430]``
     - ``make synth UNIT=ldb_ingress LANES=64``
   * - ``ldb_dbp_section``
     - 64
     - 2,117,565
     - 15
     - ``u_nl.nl_gamma_active[2]``
     - ``u_nl.g_lane[52].gamma_product_s7[31]``
     - ``make synth UNIT=ldb_dbp_section LANES=64``
   * - ``ldb_cd_bulk``
     - 64
     - 2,348,813
     - 28
     - ``u_coef.delta[2][7]``
     - ``u_coef.delta[2][39]``
     - ``make synth UNIT=ldb_cd_bulk LANES=64``
   * - ``ldb_cpr``
     - 64
     - 1,615,515
     - 33
     - ``u_first_line.g_macros.rrow_sel_q``
     - ``u_first_x.g_sym[2].qc_s2[23]``
     - ``make synth UNIT=ldb_cpr LANES=64``
   * - ``ldb_fft``
     - 256
     - 1,964,703
     - 16
     - ``u_engine0.g_forward.g_stage[3].g_position[34].g_bfly.u_bfly.bot[16]``
     - ``u_engine0.g_forward.g_stage[3].g_position[50].g_twiddle.u_twiddle.g_multiply.im_re_q[27]``
     - ``make synth UNIT=ldb_fft LANES=256``
   * - ``ldb_ifft``
     - 256
     - 2,184,593
     - 18
     - ``twiddle_half_q[125]``
     - ``g_stage1[125].u_twiddle1.g_multiply.im_im_q[29]``
     - ``make synth UNIT=ldb_ifft LANES=256``
   * - ``ldb_demap``
     - 256
     - 706,231
     - 27
     - ``scale_s2[2]``
     - ``g_axis[174].g_bit[0].product[24]``
     - ``make synth UNIT=ldb_demap LANES=256``
   * - ``ldb_llr_pack``
     - 256
     - 165,642
     - 155
     - ``cfg_eff_llr_en``
     - ``held[0][834]``
     - ``make synth UNIT=ldb_llr_pack LANES=256``
   * - ``ldb_capture``
     - 16
     - 1,586
     - 1,068
     - ``cap_start``
     - ``ev_cap_done``
     - ``make synth UNIT=ldb_capture LANES=16``
   * - ``ldb_capture``
     - 64
     - 5,160
     - 978
     - ``cap_start``
     - ``ev_cap_done``
     - ``make synth UNIT=ldb_capture LANES=64``
   * - ``ldb_capture``
     - 256
     - 19,430
     - 1,052
     - ``cap_start``
     - ``ev_cap_done``
     - ``make synth UNIT=ldb_capture LANES=256``

The dispersion FIR of a section adds its 13 tap products as two partial
sums (taps 0 to 6 and 7 to 12) and joins them in the stage that forms the
complex output, with no change of latency. The section missed the clock by
1 ps at 16 lanes when one clock added all 13 products. The 64-lane row of
``ldb_dbp_section`` was measured before that change.

The carrier phase recovery with its 64QAM refinement has an area of
59,109 µm² at 16 lanes and 243,203 µm² at 64 lanes, RAM macros included,
with 67,840 and 274,684 registers (``make synth UNIT=ldb_cpr LANES=16`` and
``LANES=64``). The run at 64 lanes took five minutes
and 4.4 GB. Its last miss, the fine-table products of the error return,
was closed by splitting those products at bit 6 of the table value. It was
not run at 256 lanes, where about four times the memory would be needed.

The capture buffer keeps its 64 rows of ``24*LANES`` bits in columns of
fakeram7_64x256 macros with one shared address and enable: 2 macros at 16
lanes (128 bits of each row unused), 6 at 64 and 24 at 256, where the
buffer is 64 × 6,144 bits. The tap select is no longer in the unit. Each
boundary has its own tap, and the taps form a chain of registered OR stages
that brings one bus of ``24*LANES`` bits to the unit (capture page, Tap
chain). The unit therefore has 6,268 port bits at 256 lanes, where it had
116,322, and its cell areas are 3,307, 9,985 and 39,730 µm², of which the
macros take 3,035, 9,104 and 36,418 µm². A section tap at 256 lanes has
19,612 cells and +1,317 ps (``make synth UNIT=ldb_capture_tap LANES=256``),
and the demapper tap 48,356 cells and +1,272 ps (``make synth
UNIT=ldb_capture_llr LANES=256``). The taps are not blocks of their own in
the assembled top and are synthesized with the logic around them.

The worst path of the performance monitor is the product of an error sum
with PMON_SNR_MIN (a 16x16 multiplier), which does not depend on LANES. At
256 lanes the next path, from the commit token through the format select to
the slicers, has 182 ps to spare.

``make synth-units`` took four and a half minutes and at most 4 GB of
memory. The largest single runs above (two million cells) took under two and
a half minutes and 8 GB.

Units that miss the clock
-------------------------

Each case gives the path, the slack and the likely fix.

.. list-table::
   :header-rows: 1

   * - Unit and width
     - Worst path
     - Slack (ps)
     - Cause and likely fix
   * - ``ldb_cpr_est`` at 256, flat, in ``make synth UNIT=ldb_cpr_est
       LANES=256``
     - ``sym_in`` to ``g_sym[*].u_dist.g_step[16].cos_q``
     - -11 (before the change below)
     - The symbol input arrived with the port budget and went straight into
       the stage 1 products of ``rtl/ldb_cpr_dist.v``. The symbols now enter
       the estimator one clock ahead of stage 0, from the input port of
       ``ldb_cpr``, and each ``ldb_cpr_dist`` holds its own copy of the
       stage 0 register, so the latency is unchanged. Built from its slices
       in ``make synth``, ``ldb_cpr_est`` meets the clock by 2 ps and its
       slice by 9 ps. The flat target was not run again.

``ldb_mimo_eq`` at 16 lanes has 196,336 registers and a cell area of
209,891 µm² (``make synth UNIT=ldb_mimo_eq LANES=16``). It met the clock
once the gradient subtracted its ``e_re·s_im`` terms in the first sum level
instead of negating the products. That change alone gave a worst slack of
25 ps, before the tap checks and the radius-directed error were added.

The tap checks alone, with the singularity test at three frequencies, have
104,111 cells, 18,518 registers and a cell area of 15,139 µm² at 16 lanes,
and meet the clock with a worst slack of 10 ps (``make synth
UNIT=ldb_mimo_check LANES=16``). The check does not depend on LANES. Its
worst path runs from the response of the bin at −1/8 of the sample rate into
a 16x16 product of that bin's determinant. With the test and the 64QAM
radius-directed targets the whole equalizer at 16 lanes has 1,388,448 cells,
206,075 registers and 216,884 µm², and meets the clock by 11 ps on the same
path (``make synth UNIT=ldb_mimo_eq LANES=16``). ``make equiv
UNIT=ldb_mimo_check LANES=16`` gave no answer within a memory limit of 2 GB.

``ldb_regs`` meets the clock, but its worst path is combinational from the
APB address (``paddr``) to the read data (``prdata``) through the group
decoders and the read mux. The APB outputs and the write pulses such as
``mimo_init`` cross a unit boundary at the top, and no unit run times those
paths as one.

Not run
-------

The following has not been run, and these gaps stand as known issues.

* ``make synth`` at LANES = 256 fails, because the synthesis of the top
  cannot read the models of ``ldb_dbp_chain`` and ``ldb_capture``. The
  linked top at 256 lanes was last timed before the changes that closed
  LANES = 16, at -6,327 ps.
* The flat targets ``make synth UNIT=ldb_dbp_section LANES=256``,
  ``UNIT=ldb_cd_bulk``, ``UNIT=ldb_fft`` and ``UNIT=ldb_cpr_est`` were not
  run at 256 lanes, because the assembled top builds these units from their
  slices.
* The port models carry no wire between units, and the second timing of a
  parent leaves high fan-out nets unbuffered (``ldb_mimo_eq`` at 256 shows
  -448 ps there), so only the synthesis estimate decides inside a block.
* ``make synth UNIT=ldb_mimo_eq LANES=64`` ran out of memory under a
  limit of 8 GB, so the equalizer has no figures at 64 lanes as a single
  unit. Its tap copy is split per group of 16 output symbols for the full
  width, and the full-width blocks above time it.
* Hold is not timed in synthesis, and the netlists have been neither
  simulated nor checked for equivalence against the RTL, except those of
  ``ldb_capture`` in the table under Equivalence.
