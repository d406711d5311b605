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
listed in ``SYN_TREE`` in ``syn/synth.mk``.

.. list-table::
   :header-rows: 1

   * - Block
     - Units kept as black boxes
     - Instances in the top
   * - ``ldb_ingress``
     - ``ldb_ing_stats``, ``ldb_ing_skew``, ``ldb_ing_iq``
     - one each
   * - ``ldb_mimo_eq``
     - ``ldb_mimo_sym`` (one symbol), ``ldb_mimo_grad`` (one tap)
     - LANES/2 symbols, 60 taps
   * - ``ldb_cpr``
     - ``ldb_cpr_est``
     - two
   * - ``ldb_cd_bulk``
     - ``ldb_fft``, ``ldb_ifft``
     - two each
   * - ``ldb_dbp_chain``
     - ``ldb_dbp_nl``, ``ldb_dbp_fir``
     - six each
   * - ``ldb_top``
     - the ten units of the chain and ``ldb_capture``
     - one
   * - ``ldb_regs``, ``ldb_timing``, ``ldb_foe``, ``ldb_demap``,
       ``ldb_llr_pack``, ``ldb_capture``
     - none
     - one each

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
(``ldb_dbp_chain``) and for the top. Elsewhere it is kept for reference,
because it leaves the buffering of high fan-out nets to layout and is far
more negative on them.

The linked netlist (``linked.v``) holds the netlist of every block, each
once, and ``ldb_top`` instantiates them. The run fails when a block fails or
exceeds the memory limit, when a unit of a parent has no model, when a
block was built at another LANES than the top, when the linked netlist
instantiates a module that is neither a library cell, a macro nor a block,
when a slack cannot be parsed, and when the worst slack of any block or of
the top is negative. Each block runs under a memory limit of 12 GB
(``SYN_MEMORY_LIMIT``, in bytes), one block at a time. A block is
synthesized again only when a file that it reads has changed.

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
     - 14 s with synthesis
     - ``make equiv UNIT=ldb_capture LANES=16``
   * - ``ldb_capture``
     - 64
     - equivalent
     - 46 s with synthesis
     - ``make equiv UNIT=ldb_capture LANES=64``

A netlist with one output inverter of ``ldb_capture`` replaced by a buffer
was reported as not equivalent, so the check can fail. At 256 lanes the
synthesis with its stages kept ran out of memory under a limit of 3 GB, so
the full-width netlist has not been checked.

Results of the assembled top
----------------------------

At LANES = 16 the assembled top was built completely (``make synth
LANES=16``). It holds 5,638,214 cells in an area of 849,096 um2, and its
worst setup slack is -1 ps, in ``ldb_cd_bulk`` (from
``u_mult.gen_word[0].gen_lane[1].coef_im_b[1]`` to
``u_mult.gen_word[0].gen_lane[1].u_mul_x.prod_ri[26]``). Every other block
meets the clock. The worst path between units runs from ``commit_now`` of
``ldb_regs`` to ``ldb_cd_bulk`` with 300 ps to spare, and the
decision-directed error from the CPR to the MIMO has 1,732 ps to spare.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 16
     - Instances
     - Cells
     - Worst setup slack (ps)
   * - ``ldb_regs``, ``ldb_timing``, ``ldb_foe``, ``ldb_demap``,
       ``ldb_llr_pack``
     - one each
     - 14,342, 16,915, 108,177, 40,996, 9,953
     - 9, 13, 5, 21, 176
   * - ``ldb_ingress`` with ``ldb_ing_stats``, ``ldb_ing_skew``,
       ``ldb_ing_iq``
     - one each
     - 8,163, 13,020, 136,155, 61,220
     - 17, 241, 5, 18
   * - ``ldb_cd_bulk`` with ``ldb_fft``, ``ldb_ifft``
     - one, two, two
     - 184,597, 68,886, 78,980
     - -1, 7, 26
   * - ``ldb_dbp_chain`` with ``ldb_dbp_nl``, ``ldb_dbp_fir``
     - one, six, six
     - 12, 96,461, 423,240
     - 561 (wires only), 13, 12
   * - ``ldb_mimo_eq`` with ``ldb_mimo_sym``, ``ldb_mimo_grad``
     - one, eight, 60
     - 74,675, 90,025, 8,217
     - 54, 4, 7
   * - ``ldb_cpr`` with ``ldb_cpr_est``
     - one, two
     - 56,594, 143,160
     - 45, 71
   * - ``ldb_top``
     - one
     - 16
     - 253 (synthesis), 300 (between units)

At LANES = 256 the run (``make synth``) did not reach the top. The blocks
below were synthesized at full width. The others were not run to an end,
for the reasons given in the last column.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 256
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Worst path
     - State
   * - ``ldb_mimo_sym``
     - 90,025
     - 13,655
     - 4
     - ``win_y[1]`` to ``g_out[1].g_in[1].g_tap[14].rr[24]``
     - model written
   * - ``ldb_mimo_grad`` (UPD = 16)
     - 29,936
     - 4,171
     - 4
     - ``smp[181]`` to ``g_sym[9].rr[24]``
     - model written
   * - ``ldb_mimo_eq`` (128 symbols and 60 taps as models)
     - 317,408 (13.6 million with its units)
     - 2,062,409 with its units
     - 23
     - ``u_update.u_check.chk_dc[2][1]`` to ``u_update.u_check.chk_b_rr[30]``
     - model written
   * - ``ldb_cpr_est`` (``make synth UNIT=ldb_cpr_est LANES=256``)
     - 2,419,727
     - 346,113
     - -11
     - ``sym_in[2965]`` to ``g_sym[123].u_dist.g_step[16].cos_q[18]``
     - no model: the port timing run was stopped by the machine running
       out of memory (4.9 GB resident at that moment), so ``ldb_cpr`` was
       not run
   * - ``ldb_regs``
     - 14,763
     - 2,352
     - 7
     - ``paddr[10]`` to ``cap_start``
     - model written
   * - ``ldb_foe``
     - 1,567,544
     - 214,298
     - 6
     - ``u_est.level3_re[1][1]`` to ``u_est.word_re[26]``
     - model written
   * - ``ldb_demap``
     - 706,231
     - 97,319
     - 27
     - ``scale_s2[2]`` to ``g_axis[174].g_bit[0].product[24]``
     - model written
   * - ``ldb_llr_pack``
     - 165,642
     - 24,270
     - 155
     - ``cfg_eff_llr_en`` to ``held[0][834]``
     - model written
   * - ``ldb_timing``
     - 259,333
     - 35,141
     - 29
     - ``tr_band_x[83]`` to ``gen_slot[1].gen_pol[0].prod_ir[30]``
     - model written
   * - ``ldb_ing_stats``
     - 175,915
     - 27,665
     - 14
     - ``total_shift[4]`` to ``biased[115]``
     - model written
   * - ``ldb_ing_iq``
     - 752,393
     - 112,554
     - 45
     - ``g_pol[0].phase_acc[17]`` to ``g_pol[0].g_sample[223].phase_prod_r6[23]``
     - model written
   * - ``ldb_fft``
     - 1,964,703
     - 303,540
     - 16
     - ``u_engine0.g_forward.g_stage[3].g_position[34].g_bfly.u_bfly.bot[16]``
       to a twiddle product of ``g_position[50]``
     - model written
   * - ``ldb_ifft``
     - 2,184,593
     - 330,581
     - 18
     - ``twiddle_half_q[125]`` to ``g_stage1[125].u_twiddle1.g_multiply.im_im_q[29]``
     - model written
   * - ``ldb_cd_bulk`` (two of each FFT as models)
     - 2,862,919 (11.2 million with its units)
     - 1,674,923 with its units
     - 14 (146 between its units)
     - ``u_coef.phase[7][7]`` to ``u_coef.phase[7][43]``
     - model written
   * - ``ldb_dbp_nl``
     - 1,574,113
     - 235,955
     - 34
     - ``nl_gamma_active[2]`` to ``g_lane[77].gamma_product_s7[31]``
     - model written
   * - ``ldb_dbp_fir``
     - none
     - none
     - none
     - none
     - out of memory under the 12 GB limit after about a minute, so
       ``ldb_dbp_chain`` was not run
   * - ``ldb_ing_skew``
     - none
     - none
     - none
     - none
     - stopped twice by the machine running out of memory, at 6.6 GB and
       6.1 GB resident, so ``ldb_ingress`` was not run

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
     - 1,344,308
     - 6
     - ``u_filter.g_sym[6].u_sym.g_out[0].u_tree_im.g_level[4].g_pair[0].total[0]``
     - ``u_filter.g_sym[6].u_sym.g_out[0].u_tree_im.g_level[5].g_pair[0].total[29]``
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
     - 69,569
     - 15
     - ``scan_band_y[65]``
     - ``u_corr.gen_slot[1].gen_pol[1].prod_ri[30]``
     - ``make synth UNIT=ldb_cd_scan LANES=16``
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
     - 10,930
     - 1,054
     - ``u_read.keep_q[2]``
     - ``st_cap_data[0]``
     - ``make synth UNIT=ldb_capture LANES=16``
   * - ``ldb_capture``
     - 64
     - 42,681
     - 777
     - ``u_llr.take_y_64qam_s1``
     - ``u_llr.cap_row_out[1099]``
     - ``make synth UNIT=ldb_capture LANES=64``
   * - ``ldb_capture``
     - 256
     - 169,481
     - 611
     - ``u_llr.take_y_16qam_s1``
     - ``u_llr.cap_row_out[3088]``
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
buffer is 64 × 6,144 bits. The cell areas are 4,915, 16,435 and
65,660 µm², of which the macros take 3,035, 9,104 and 36,418 µm², with
3,815, 14,932 and 59,388 registers. Most registers are the group rows, the
OR-tree rows and the write row of the tap select. The run at 256 lanes took
23 s of CPU and 1.5 GB. With the demapper word and its format taken straight
from the port into the LLR select, the worst path was the format decode,
which fans out to every LLR bit of the row, and its slack at 64 lanes moved
from +457 to +25 ps between two runs that differed only in the RAM read
enable. The LLR group now registers the word and the decoded format first.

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
   * - ``ldb_cpr_est`` at 256, in ``make synth UNIT=ldb_cpr_est LANES=256``
     - ``sym_in`` to ``g_sym[*].u_dist.g_step[16].cos_q``
     - -11
     - The symbol input arrives with the port budget and goes straight into
       the stage 1 products of ``rtl/ldb_cpr_dist.v``, and every input bit
       drives the cosine and sine products of all 17 steps. In ``ldb_cpr``
       the input comes from the stage 0 register (``x_s0``, ``y_s0``), so the
       path can be timed as a whole once ``ldb_cpr`` is assembled. A register
       on the input would take the port budget off it but adds a clock of
       latency. The format select, which missed by 156 ps here while one
       register drove every slicer, is now copied per symbol, and the worst
       path of the run no longer starts at it.
       With one copy per 8-symbol group the same target ended at -198 ps on
       this ``sym_in`` path, so its slack moves widely between builds.
   * - ``ldb_cd_bulk`` at 16, in ``make synth LANES=16``
     - ``u_mult.gen_word[0].gen_lane[1].coef_im_b`` to
       ``u_mult.gen_word[0].gen_lane[1].u_mul_x.prod_ri``
     - -1
     - One multiply stage of ``rtl/ldb_cd_mult.v``. The same unit built flat
       met the clock by 8 ps, so the miss is within the scatter between
       runs.

``ldb_mimo_eq`` at 16 lanes has 196,336 registers and a cell area of
209,891 µm² (``make synth UNIT=ldb_mimo_eq LANES=16``). It met the clock
once the gradient subtracted its ``e_re·s_im`` terms in the first sum level
instead of negating the products. That change alone gave a worst slack of
25 ps, before the tap checks and the radius-directed error were added.

``ldb_regs`` meets the clock, but its worst path is combinational from the
APB address (``paddr``) to the read data (``prdata``) through the group
decoders and the read mux. The APB outputs and the write pulses such as
``mimo_init`` cross a unit boundary at the top, and no unit run times those
paths as one.

Not run
-------

The following has not been run, and these gaps stand as known issues.

* The assembled top at LANES = 256 has not been timed, because
  ``ldb_ing_skew`` and the port timing of ``ldb_cpr_est`` were stopped by
  the machine running out of memory, and ``ldb_dbp_fir`` did not fit in
  the 12 GB limit. ``make synth`` therefore fails at full width. The flow
  itself ran to the end at LANES = 16.
* ``ldb_dbp_fir`` does not fit one shared machine at full width. It holds
  423,240 cells at 16 lanes, so about 6.8 million at 256. The largest width
  that fitted is 64 lanes, where the whole section took 8 GB
  (``make synth UNIT=ldb_dbp_section LANES=64``, table below). A width of
  128 was not tried.
* The port models carry no wire between units, and the second timing of a
  parent leaves high fan-out nets unbuffered (``ldb_mimo_eq`` at 256 shows
  -461 ps there on ``u_update.mup_read_addr``, which drives 59 pins from
  one inverter), so only the synthesis estimate decides inside a block.
* ``make synth UNIT=ldb_mimo_eq LANES=64`` ran out of memory under a
  limit of 8 GB, so the equalizer has no figures at 64 lanes as a single
  unit. Its tap copy is split per group of 16 output symbols for the full
  width, and the full-width blocks above time it.
* Hold is not timed in synthesis, and the netlists have been neither
  simulated nor checked for equivalence against the RTL, except those of
  ``ldb_capture`` in the table under Equivalence.
