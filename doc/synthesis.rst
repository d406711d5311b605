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

Running
-------

A run is started from the repository root.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make synth UNIT=<module> LANES=<n>``
     - One module at one width. ``UNIT`` defaults to ``ldb_top``.
   * - ``make synth-units``
     - The list ``SYN_UNITS`` in ``syn/synth.mk``, one unit after the other.
       Every unit is run, and the target fails at the end if any unit
       failed.

The design is read from ``syn/synth.f``, which includes ``rtl/ldb.f``. One
back-propagation section is the module ``ldb_dbp_section`` (``ldb_dbp_nl``
followed by ``ldb_dbp_fir``), which ``ldb_dbp_chain`` instantiates six
times, so a section is synthesized from the same RTL as the chain. Each run
writes its results into ``build/syn/<module>_l<LANES>/``.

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

Results
-------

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

``make synth-units`` took four and a half minutes and at most 4 GB of
memory. The largest single runs above (two million cells) took under two and
a half minutes and 8 GB.

Units that miss the clock
-------------------------

No unit of the table above misses the clock at the widths listed.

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

* The assembled top (``make synth`` of ``ldb_top`` at LANES = 256 and
  480 MHz) is still owed. Runs of single units at reduced width hide the
  widest fan-out paths and never time the paths between units. The inverse
  FFT showed the first effect, since its single twiddle select met the
  clock at 16 lanes and was 150 ps late at 256. The full-width top is to be timed from synthesized
  lane slices and must fail when a unit is missing or narrower. That flow
  is not built. By the sizes measured above, a flat run of ``ldb_top`` at 16
  lanes holds about 5.7 million cells and would need about 22 GB, close to
  the 24 GiB of one machine. At full width it is far beyond that.
* Full width is measured only for ``ldb_regs``, ``ldb_timing``,
  ``ldb_fft``, ``ldb_ifft``, ``ldb_demap`` and ``ldb_llr_pack``. The other
  units grow about linearly with LANES (one section takes 8 GB at 64
  lanes, and ``ldb_mimo_eq`` has 1.4 million cells at 16), so their
  full-width runs are expected to exceed one machine as well.
* ``make synth UNIT=ldb_mimo_eq LANES=64`` ran out of memory under a
  limit of 8 GB, so the equalizer has no figures at 64 lanes. Its tap copy
  is split per group of 16 output symbols for the full width, which no run
  has timed.
* ``ldb_dbp_chain`` is timed through one section. Six sections in one run
  were not synthesized.
* Hold is not timed in synthesis, and the netlists have been neither
  simulated nor checked for equivalence against the RTL.
