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
       ``ldb_cd_scan``, ``ldb_seq``, ``ldb_capture`` and its LLR tap
       ``ldb_capture_llr``
     - one
   * - ``ldb_regs``, ``ldb_timing``, ``ldb_foe``, ``ldb_demap``,
       ``ldb_llr_pack``, ``ldb_pmon``, ``ldb_cd_scan``, ``ldb_seq``,
       ``ldb_capture``, ``ldb_capture_llr``
     - none
     - one each

The synthesis tool refuses a Liberty cell of 65,000 pins or more, which was
found by reading cells of made-up pins. The model of the whole chain is over
that limit at LANES = 256, so the glue logic of ``ldb_dbp_chain`` (the
section sequence and its capture taps) is synthesized with the top, and the
six ``ldb_dbp_nl`` and six ``ldb_dbp_fir`` are its blocks. The capture taps
(``ldb_capture_tap``) take their parameters from each boundary, so they are
synthesized with their parent rather than as blocks. ``ldb_seq`` is a block
of its own so that its reset registers hang on its own reset input.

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
in the same clock through register-to-register paths. ``ldb_regs``,
``ldb_timing`` and ``ldb_cd_scan`` take one leaf per register group (15, 3
and 2 bits of ``rst_n``), because their 3,435, 1,622 and 1,361 reset
registers at LANES = 256 are more than one net may reach. In their netlists
no leaf reaches more than 394, 768 and 788 reset pins. The groups were
counted when these units held the second stage themselves, and the leaves
reach the same registers. ``ldb_cd_scan`` and
``ldb_seq`` are blocks of their own so that their reset registers hang on
their own reset input. Synthesized inside the top, their 1,167 (at
LANES = 16) and 156 reset pins hung on one net of the linked netlist.
The port models give a reset input no load beyond one pin, because a port is
timed from an ideal driver, so the linked top does not see how many reset
pins a leaf reaches inside a block. ``syn/reset_loads.py`` counts them in a
block netlist. It follows each reset net back through buffers and
inverters to its source and counts the clear and preset pins below it
(``python3 syn/reset_loads.py NETLIST LIBERTY...``, with the libraries of
``SYN_LIBERTY`` in ``tools/tools.mk``).

``ldb_mimo_eq`` takes ten leaves in the same way (MIMO page, Reset). In its
block netlist of ``make synth LANES=16``, made when the unit held these
copies itself, no copy reached more than 720 reset pins. The unit has 4,987 reset pins, about as many as at 256, because its
reset registers do not depend on LANES.

The other blocks were counted in the same run. Before the change,
``ldb_ing_skew``, ``ldb_dbp_fir`` and ``ldb_dbp_nl`` hung 1,682, 1,593 and
892 reset pins on their reset input at LANES = 16, most of them on the
copies of their settings trees, whose number grows with LANES. These trees
now have no reset (common page, Fan-out tree), and the three blocks have
890, 296 and 95 reset pins, none of which grow with LANES. No other block
has more than 643 (``ldb_cpr``).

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
   * - ``ldb_regs``
     - 16
     - equivalent
     - 11 s after synthesis
     - ``make equiv UNIT=ldb_regs LANES=16``
   * - ``ldb_timing``
     - 16
     - equivalent
     - 15 s after synthesis
     - ``make equiv UNIT=ldb_timing LANES=16``
   * - ``ldb_cd_scan``
     - 16
     - equivalent
     - 78 s after synthesis
     - ``make equiv UNIT=ldb_cd_scan LANES=16``

A netlist with one output inverter of ``ldb_capture`` replaced by a buffer
was reported as not equivalent, so the check can fail.

The checker takes a clear only from an input or from a register that it can
pair with one of the RTL. A register that a unit holds for its own reset
copies is loaded from a constant, and synthesis leaves it with no such
partner, so the proof gives no answer. For this reason every clear inside a
unit comes from its ``rst_n`` input, one bit per reset group. The figures are for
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

At LANES = 256 (``make boundary LANES=256``, on the netlist linked by
``make synth LANES=256``) the check took 18 minutes and 1.9 GB, and it
finds 285 ports of 32 block instances that break the rule. Most are inputs
that feed a multiplier, an adder or a wide select straight from the port,
which the synthesis of the block times against the port budget but which
leave no register at the boundary. The outputs of ``ldb_regs`` are decoded
from the APB access in the clock of the access. ``ldb_seq`` loads
``scan_start`` and ``st_locked`` into registers from its next state, so
they leave it in the same clock as the decodes they replaced. The table
lists every port that breaks the rule, with the instances of the six
sections and of the capture groups taken together.

.. list-table::
   :header-rows: 1

   * - Instance
     - Outputs not driven by a register (levels)
     - Inputs with more than one level to the next register
   * - ``u_capture.g_group[*].u_group``
     -
     - ``cap_rows``, ``cap_sel``
   * - ``u_capture.u_llr``
     -
     - ``cap_llr_format``, ``cap_sel``
   * - ``u_capture.u_read``
     - ``cap_entry`` (1), ``cap_fetch`` (3+), ``cap_ready`` (1)
     - ``cap_lane``, ``cap_rdata``, ``cap_read``, ``cap_word``, ``cap_write``
   * - ``u_cd_bulk``
     - ``cdc_busy`` (1)
     - ``cdc_start``, ``commit_now``, ``seq_swap``, ``sh_cd_edge``,
       ``sh_cd_trim``
   * - ``u_cd_scan``
     - ``scan_busy`` (2)
     - ``cfg_scan_ctrl_log2_blocks``, ``cfg_scan_step_coarse``,
       ``cfg_scan_step_fine``, ``scan_abort``, ``scan_band_x``,
       ``scan_band_y``, ``scan_bin_half``, ``scan_bin_valid``, ``scan_start``
   * - ``u_cpr``
     - ``inc_slip_x`` (1), ``inc_slip_y`` (1)
     - ``cfg_cpr_slip``, ``cfg_eff_cpr_en``, ``commit_now``, ``sh_cpr_win``
   * - ``u_dbp_chain.g_section[*].u_section.u_fir``
     -
     - ``commit_now``, ``fir_valid_in``, ``sh_bypass``, ``sh_taps``
   * - ``u_dbp_chain.g_section[*].u_section.u_nl``
     -
     - ``commit_now``, ``nl_x_in``, ``nl_y_in``, ``sh_bypass``,
       ``sh_smooth_en``
   * - ``u_demap``
     -
     - ``commit_now``, ``dmp_token_in``, ``dmp_valid_in``, ``dmp_x_in``,
       ``dmp_y_in``
   * - ``u_foe``
     -
     - ``cfg_eff_foe_en``, ``cfg_foe_ctrl_acq``, ``cfg_foe_ctrl_gain_shift``,
       ``cfg_foe_ctrl_log2_avg``, ``cfg_foe_freq``, ``commit_now``,
       ``foe_freq_wr``, ``foe_valid_in``
   * - ``u_ingress``
     - ``inc_clip_xi`` (1), ``inc_clip_xq`` (1), ``inc_clip_yi`` (1),
       ``inc_clip_yq`` (1)
     - ``cfg_ing_ctrl_clip_freeze``, ``cfg_ing_ctrl_dc_en``,
       ``cfg_ing_ctrl_dc_shift``, ``cfg_ing_ctrl_iq_adapt``,
       ``cfg_ing_ctrl_iq_en``, ``cfg_ing_iq_host_x``, ``cfg_ing_iq_host_y``,
       ``cfg_ing_los_thresh``, ``cfg_ing_los_words``,
       ``cfg_ing_pwr_win_log2_words``, ``commit_now``, ``ing_token_in``
   * - ``u_llr_pack``
     - ``m_axis_tdata`` (3+), ``m_axis_tuser`` (3+)
     - ``cfg_eff_llr_en``, ``m_axis_tready``, ``pk_format_in``,
       ``pk_llr_in``, ``pk_valid_in``
   * - ``u_mimo``
     -
     - ``cfg_eff_mimo_mode``, ``cfg_mimo_centre_en``,
       ``cfg_mimo_ctrl_init_spike``, ``cfg_mimo_tap_data``,
       ``cfg_mimo_tap_sel_filter``, ``cfg_mimo_tap_sel_tap``, ``commit_now``,
       ``mimo_init``, ``mimo_tap_wr``, ``mimo_valid_in``, ``mup_dd_valid``,
       ``sh_mimo_taps``
   * - ``u_pmon``
     -
     - ``cfg_pmon_ctrl_log2_symbols``, ``commit_now``, ``pmon_ctrl_wr``,
       ``pmon_token_in``, ``pmon_valid_in``, ``pmon_x_in``, ``pmon_y_in``,
       ``sh_format``
   * - ``u_regs``
     - ``cap_addr_wr`` (3+), ``cap_start`` (3+), ``cfg_eff_cpr_en`` (1),
       ``cfg_eff_foe_en`` (1), ``cfg_eff_llr_en`` (1), ``cfg_eff_mimo_mode``
       (1), ``cfg_eff_scan_est`` (1), ``cfg_eff_tr_en`` (1),
       ``cfg_foe_ctrl_acq`` (2), ``cfg_foe_freq`` (2), ``cfg_mimo_tap_data``
       (2), ``cfg_tr_phase`` (2), ``commit_now`` (3+), ``foe_freq_wr`` (3+),
       ``ing_token_in`` (1), ``irq`` (2), ``mimo_init`` (3+), ``mimo_tap_wr``
       (3+), ``pmon_ctrl_wr`` (3+), ``prdata`` (3+), ``pready`` (3+),
       ``pslverr`` (3+), ``regs_bank_busy`` (1), ``regs_bank_done`` (3+),
       ``regs_bank_swap`` (3+), ``regs_commit_busy`` (1),
       ``regs_format_done`` (3+), ``regs_stall`` (3+), ``scan_start`` (3+),
       ``tr_phase_wr`` (3+)
     - ``adc_valid``, ``cdb_bin_half``, ``cdb_bin_valid``, ``cdc_busy``,
       ``cdc_done``, ``ev_cap_done``, ``inc_clip_xi``, ``inc_clip_xq``,
       ``inc_clip_yi``, ``inc_clip_yq``, ``inc_cma_restart``,
       ``inc_mimo_drop``, ``inc_mimo_repeat``, ``inc_overflow``,
       ``inc_partial``, ``inc_reacq``, ``inc_slip_x``, ``inc_slip_y``,
       ``paddr``, ``penable``, ``pk_token_out``, ``psel``, ``pstrb``,
       ``pwdata``, ``pwrite``, ``scan_host_done``, ``seq_bank_req``,
       ``seq_cpr_en``, ``seq_foe_en``, ``seq_llr_en``, ``seq_mimo_mode``,
       ``seq_scan_est``, ``seq_tr_en``, ``st_cap_busy``, ``st_cap_data``,
       ``st_cap_done``, ``st_cap_ready``, ``st_cd_bank_sel``,
       ``st_cpr_phase_x``, ``st_cpr_phase_y``, ``st_foe_est``,
       ``st_foe_freq``, ``st_ing_dc``, ``st_ing_iq_x``, ``st_ing_iq_y``,
       ``st_ing_power``, ``st_locked``, ``st_los``, ``st_mimo_tap``,
       ``st_pmon_sig_x``, ``st_pmon_sig_y``, ``st_scan_cost``,
       ``st_seq_state``, ``st_tr_err``, ``st_tr_phase``
   * - ``u_seq``
     - ``scan_host_done`` (1)
     - ``adc_valid``, ``cfg_ctrl_auto``, ``cfg_foe_ctrl_log2_avg``,
       ``cfg_ing_ctrl_clip_freeze``, ``cfg_ing_los_thresh``,
       ``cfg_seq_slip_max``, ``cfg_seq_to_cma``, ``cfg_seq_to_dd``,
       ``cfg_seq_to_freq``, ``cfg_seq_to_radius``, ``cfg_seq_to_scan``,
       ``cfg_seq_to_signal``, ``cfg_seq_to_timing``, ``cfg_seq_tr_err_max``,
       ``host_scan_start``, ``inc_clip_xi``, ``inc_clip_xq``,
       ``inc_clip_yi``, ``inc_clip_yq``, ``inc_cma_restart``, ``inc_slip_x``,
       ``inc_slip_y``, ``pmon_snr_low``, ``regs_bank_done``,
       ``regs_format_active``, ``regs_format_done``, ``regs_stall``,
       ``scan_bin_half``, ``scan_bin_valid``, ``scan_done``,
       ``st_ing_power``, ``st_los``, ``st_tr_err``
   * - ``u_timing``
     -
     - ``cfg_eff_tr_en``, ``cfg_tr_gain_ki_shift``, ``cfg_tr_gain_kp_shift``,
       ``cfg_tr_phase``, ``commit_now``, ``sh_sec_ctrl_bypass``,
       ``sh_sec_disp``, ``tr_band_x``, ``tr_band_y``, ``tr_bin_valid``,
       ``tr_phase_wr``, ``tr_swap``

The register block and the ports of the bulk CD unit were then reworked
(register block page, APB access, Port samples and Token placement and input
stall, and bulk CD page, Select fan-out). Every output of ``ldb_regs`` now
leaves a register, its unit inputs are registered at the port, and
``adc_valid`` meets one gate before its registers. The ADC word is
registered once at the top, so that the token and ``commit_now`` can leave
registers and still stay on their word. The bank swap is decided one clock
ahead from the early bin flags of the forward FFT. ``ldb_cd_mult`` registers
``commit_now``, ``seq_swap``, the shadow trim and edge and the bin controls
at its ports, and the root of the select tree is formed from these
registers. ``ldb_cd_bulk`` registers ``cdc_start`` and ``commit_now`` and
drives ``cdc_busy`` from a register. ``make synth LANES=16`` passes with
these changes (linked top 331 ps, worst block 0 ps), and ``make boundary
LANES=16`` took 257 s on its netlist. The ports of the control plane that
still break the rule at LANES = 16 are listed below. The count of all ports
that break the rule at LANES = 16 fell from 283 to 185.

.. list-table::
   :header-rows: 1

   * - Instance at LANES = 16
     - Outputs not driven by a register (levels)
     - Inputs with more than one level to the next register
   * - ``u_regs``
     -
     - ``ev_cap_done`` (the output of ``u_capture``), ``seq_llr_en`` (2)
   * - ``u_cd_bulk``
     -
     -
   * - ``u_seq``
     - ``scan_host_done`` (1)
     - ``adc_valid``, ``cfg_ctrl_auto``, ``cfg_foe_ctrl_log2_avg``,
       ``cfg_ing_ctrl_clip_freeze``, ``cfg_ing_los_thresh``, the
       ``cfg_seq_*`` limits, the ``inc_*`` counts, ``pmon_snr_low``,
       ``regs_bank_done``, ``regs_format_active``, ``regs_format_done``,
       ``regs_stall``, ``scan_bin_half``, ``scan_bin_valid``, ``scan_done``,
       ``st_ing_power``, ``st_los``, ``st_tr_err``
   * - ``u_timing``
     -
     - ``cfg_tr_gain_ki_shift``, ``cfg_tr_gain_kp_shift``, ``cfg_tr_phase``,
       ``commit_now``, ``sh_sec_ctrl_bypass``, ``sh_sec_disp``,
       ``tr_band_x``, ``tr_band_y``, ``tr_bin_valid``, ``tr_phase_wr``
   * - ``u_cd_scan``
     - ``scan_busy`` (2)
     - ``cfg_scan_ctrl_log2_blocks``, ``cfg_scan_step_coarse``,
       ``cfg_scan_step_fine``, ``scan_abort``, ``scan_band_x``,
       ``scan_band_y``, ``scan_bin_half``, ``scan_bin_valid``, ``scan_start``
   * - ``u_capture``
     - ``ev_cap_done`` (3+), ``st_cap_data`` (1), ``st_cap_ready`` (1)
     - ``cap_start``, ``cfg_cap_addr_lane``, ``cfg_cap_addr_word``,
       ``cfg_cap_ctrl_pol``, ``cfg_cap_ctrl_tap``, ``cfg_cap_ctrl_trig``,
       ``inc_slip_x``, ``inc_slip_y``

In that run ``ldb_cd_bulk`` timed with its units missed on the trim select
(``mul_trim``), which one register of ``ldb_cd_mult`` drove into all 512
multiplier slices, and ``ldb_ing_skew`` missed on the delay select that one
register drove into the whole window of a lane. The bank select, all-pass
flag, trim, edge and block clock of the bulk CD now reach the slices
through a register tree of two stages with one copy per 32 slices, and the
bins wait two clocks in each slice (bulk CD page, Select fan-out). The skew
delays and taps reach the window and the sample slices through trees of the
same shape (ingress page). The blocks below were then built again at full
width with their units, by ``syn/assemble.sh`` as ``make synth`` runs it,
with ``SYN_TREE`` cut down to the CD blocks (``ldb_fft_engine`` to
``ldb_cd_bulk``) and to the ingress blocks. The linked top has not been timed
since.

.. list-table::
   :header-rows: 1

   * - Block at LANES = 256, with the select trees
     - Cells
     - Slack (ps)
     - Slack with its units (ps)
     - Worst path with its units
   * - ``ldb_cd_mult_lane``
     - 6,914
     - 45
     -
     -
   * - ``ldb_cd_bulk``
     - 98,791
     - 4
     - 232
     - ``u_coef.a_twice_gg[11]`` to ``u_coef.init_v[43]``, and 462 at the
       slice inputs
   * - ``ldb_ing_skew_sample``
     - 2,382
     - 0
     -
     -
   * - ``ldb_ing_skew``
     - 115,236
     - 227
     - 378
     - ``window[1124]`` to the sample slices
   * - ``ldb_ingress``
     - 53,239
     - 17
     - 65
     -

The datapath units now register their inputs at the port before any logic
(section, MIMO, performance monitor and output pages), and the CPR gates its
slip increments before their last register. ``make boundary LANES=16``, run
on the netlist of ``make synth LANES=16``, then finds 211 ports that break
the rule, where the same check on the tree before these changes found 283.
A full synthesis run took 457 s from an empty build folder and the check about
three minutes. The ports below are no longer reported at LANES = 16.

.. list-table::
   :header-rows: 1

   * - Instance
     - Ports that now meet the rule
   * - ``u_dbp_chain.g_section[*].u_section.u_nl``
     - ``nl_x_in``, ``nl_y_in``, ``sh_bypass``, ``sh_smooth_en``
   * - ``u_dbp_chain.g_section[*].u_section.u_fir``
     - ``fir_valid_in``, ``fir_token_in``, ``sh_bypass``, ``sh_taps``
   * - ``u_demap``
     - ``dmp_x_in``, ``dmp_y_in``, ``dmp_valid_in``, ``dmp_token_in``
   * - ``u_mimo``
     - ``mimo_valid_in``, ``mup_dd_valid``, ``cfg_mimo_centre_en``,
       ``cfg_mimo_ctrl_init_spike``, ``sh_mimo_taps``
   * - ``u_pmon``
     - ``pmon_x_in``, ``pmon_y_in``, ``pmon_valid_in``, ``pmon_token_in``,
       ``cfg_pmon_ctrl_log2_symbols``, ``sh_format``
   * - ``u_llr_pack``
     - ``m_axis_tdata`` and ``m_axis_tuser`` (outputs), ``m_axis_tready``,
       ``pk_llr_in``, ``pk_format_in``, ``pk_valid_in``, ``cfg_eff_llr_en``
   * - ``u_cpr``
     - ``inc_slip_x``, ``inc_slip_y`` (outputs)

The ports of these units that are still reported fall into three groups.
``commit_now``, ``mimo_init``, ``mimo_tap_wr``, ``pmon_ctrl_wr``,
``cfg_mimo_tap_data`` and ``cfg_eff_mimo_mode`` leave logic in
``ldb_regs``. The sections, the demapper, the MIMO and the monitor register
them at the port, so they will meet the rule once the register block drives
them from registers. ``ldb_foe``, ``ldb_ingress`` and ``ldb_cpr`` have no
port stage yet, so their settings, ``foe_valid_in``, ``ing_token_in`` and
``commit_now`` still reach logic from the port, and the clip counts of the
ingress leave one level of logic (a select by the valid). The MIMO takes
the tap select of its read-back (``cfg_mimo_tap_sel_filter``,
``cfg_mimo_tap_sel_tap``) as it arrives, because an APB read can follow the
select write by two clocks.

The linked top at LANES = 16 holds 6,398,639 cells in 936,090 µm² and meets
the clock by 331 ps, every block by its own synthesis. The MIMO block timed
with its units and no buffering shows −2,356 ps, on the recovery of the
accumulators from a reset copy of 720 pins behind one inverter, which its
synthesis buffers (0 ps).

On the tree with the control-plane and the datapath port stages merged,
``make synth LANES=16`` passes with 6,418,345 cells in 939,292 µm², the
linked top meeting the clock by 331 ps and every block by its own
synthesis (worst 0 ps), in 218 s from an empty build folder. ``make boundary LANES=16`` then
finds 100 ports that break the rule (84 s).

.. list-table::
   :header-rows: 1

   * - Instance
     - Ports that break the rule at LANES = 16
   * - ``u_seq``
     - 34
   * - ``u_ingress``
     - 16
   * - ``u_capture``
     - 11
   * - ``u_timing``, ``u_cd_scan``
     - 10 each
   * - ``u_foe``
     - 8
   * - ``u_cpr``
     - 4
   * - ``u_mimo``
     - 3
   * - ``u_regs``, ``u_cap_tap_llr``
     - 2 each

The FOE, the ingress, the CPR, the MIMO, the packer and the capture unit
were then given port registers where no clock of their pages changes, or
where the unit page states the new clock (FOE page, Port stage, ingress
page, Commit token and skew settings, CPR page, Cycle slips and Commit
token). The FOE registers every input but the CPR increment with its words,
its valid as one copy per 32 estimator slices and one for the loop, and
takes one clock more (7). The ingress registers its DC, IQ, clip, power and
loss-of-signal settings and its skew shadow, and clears the clip counts in
the last register of their tree. The CPR registers FORMAT and CPR_SLIP. In
the ingress, the CPR and the MIMO ``commit_now`` acts in the last level of
every register it reaches. The
demapper tap of the capture chain decodes its enables and format behind a
register, and the capture unit joins the slip counts after their register
and registers CAP_DATA and its ready flag. The packer selects the chunks of
every 32 lanes from its own copies of the accept, the format and the fill.

``make synth LANES=16 SYN_THREADS=2`` then passes with 6,418,699 cells in
939,458 µm², the linked top meeting the clock by 331 ps and every block by
its own synthesis (worst 0 ps, ``ldb_foe`` and ``ldb_ing_skew_sample``). A
run from an empty build folder took 775 s on a shared machine. ``make
boundary LANES=16`` finds 68 ports that break the rule (114 s), where it
found 100. Of the units named above, 12 ports remain.

.. list-table::
   :header-rows: 1

   * - Instance
     - Ports that still break the rule at LANES = 16 (levels)
   * - ``u_capture``
     - ``cap_start``, ``cfg_cap_addr_lane``, ``cfg_cap_addr_word``,
       ``cfg_cap_ctrl_pol``, ``cfg_cap_ctrl_tap``, ``cfg_cap_ctrl_trig`` and
       the output ``ev_cap_done`` (3+)
   * - ``u_cpr``
     - ``cfg_eff_cpr_en`` (3+), ``commit_now`` (2)
   * - ``u_mimo``
     - ``cfg_mimo_tap_sel_filter``, ``cfg_mimo_tap_sel_tap`` (3+),
       ``sh_format`` (2)

The capture ports act in the clock of the START write and the completion
pulse in the clock of the 64th write, as the capture page gives, and
registering them would move BUSY, DONE and the interrupt by a clock. The
MIMO now takes ``sh_format`` through the token select and then the commit
select, so that ``commit_now`` meets one gate. A port register on the shadow
format moves the format commit against the output words of the MIMO unit
tests, so it needs its own line on the MIMO page first. The CPR enable is
taken where the angles are formed, four clocks before the output word. In
the CPR one path of ``commit_now`` still meets two gates, although every
register it reaches in the RTL takes it in the last level.

The sequencer, the timing unit and the blind CD scan were then given port
stages (sequencer page, States, timing page, and scan page). Each registers
every input at its port. ``ldb_seq`` also drives ``scan_host_done`` from a
register, and ``ldb_cd_scan`` drives ``scan_busy`` from a register. The
timing loop and T_D of the scan take one clock more. ``make synth LANES=16
SYN_THREADS=2`` then passes with 6,418,576 cells in 939,565 µm², the linked
top meeting the clock by 443 ps and every block by its own synthesis (worst
0 ps). ``make boundary LANES=16`` finds 46 ports that break the rule
(192 s) on that tree alone, where the list above has 100. ``u_seq``, ``u_timing`` and
``u_cd_scan`` are no longer reported. Two inputs of ``u_regs`` still are.
``ev_cap_done`` is registered at the port of the register block, and its
levels lie in ``ldb_capture``. Synthesis folds the select of ``seq_llr_en``
into the terms of the CTRL bits and the format hold, so it passes two cells
(an AND5 and an AO32) before ``eff_llr_en``.

With both sets of port stages in one tree, ``make synth LANES=16
SYN_THREADS=2`` passes with 6,418,987 cells in 939,731 µm², the linked top
meeting the clock by 1,213 ps and every block by its own synthesis (worst
0 ps), and ``make boundary LANES=16`` finds 14 ports that break the rule:
the seven capture ports of the table above, the three MIMO and two CPR ports
named there, and ``ev_cap_done`` and ``seq_llr_en`` at ``u_regs``.

Results of the assembled top
----------------------------

On the current tree ``make synth`` (LANES = 256) passes from an empty build
folder in about 30 minutes on a shared machine. The design holds 92,471,796
cells in 13,784,977 µm². Every block meets the clock by its own synthesis,
with 1 ps to spare in the worst case (``ldb_timing``, from a port register
of the FFT bins to a product of its correlator), and the linked top meets it
by 839 ps (``u_regs/cfg_cap_addr_lane`` into ``u_capture``). The
decision-directed error return has 1,964 ps to spare, the CPR-to-FOE word
increment 1,849 ps and the reset recovery at the top 1,682 ps. ``ldb_foe``
meets by 68 ps, because the phase difference of its power slices now takes
bits 23:8 of one sum of the products and the rounding half, and saturates
only the one input that leaves the 16-bit range. ``ldb_cd_scan`` meets by
32 ps.

On the earlier tree with the datapath port stages, the registered
register-block outputs, the frequency loop and the CPR look-ahead, ``make
synth LANES=256 SYN_THREADS=3`` passed from an empty build folder in 39
minutes. The design
holds 96,271,599 cells in 14,015,677 µm². Every block meets the clock by
its own synthesis, with 0 ps to spare in the worst case
(``ldb_ing_skew_sample``), and the linked top meets it by 278 ps, on the
path from ``u_regs/cfg_ing_ctrl_dc_shift`` into ``u_ingress``. The
decision-directed error from the CPR to the MIMO has 1,964 ps to spare, the
word increment from the CPR to the FOE 1,848 ps and the reset recovery at
the top 1,682 ps. Timed with the models of their units and ideal clocks,
for reference, ``ldb_ingress`` shows −34 ps and ``ldb_mimo_eq`` −2,356 ps,
the latter on the recovery of its accumulators from a reset copy of 720
pins behind one inverter, which the synthesis of the block buffers. The
block table below is from the earlier run described next.

``make synth LANES=256 SYN_THREADS=4`` passes. Every block of the tree was
synthesized at full width within the 7 GB limit, the top read the models of
all its blocks, and the linked top was timed at the slow corner, reset
release included. The design holds 95,753,083 cells in an area of
13,946,670 µm². Every block meets the clock by its own synthesis, with 0 ps
to spare in the worst case (``ldb_ing_skew_sample``), and the linked top
meets it by 312 ps. The run reused the blocks of an earlier run of the same
tree whose sources had not changed. A full run of every block took 3,966 s
on a shared machine, with a peak of 3.5 GB resident (``ldb_foe``).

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
     - 30,006
     - 85
     -
     - ``g_tap[12].xq_s2[1]`` to ``g_tap[12].x_ri_s3[19]``
   * - ``ldb_dbp_fir``
     - 6
     - 99,087
     - 687
     - 722
     - ``u_coef_fanout.g_stage[2].g_copy[6].copy_q[232]`` to ``g_lane[24].u_lane/fir_coef[232]``
   * - ``ldb_dbp_nl_lane``
     - 1,536
     - 5,816
     - 11
     -
     - ``nl_c0[2]`` to ``product0_s5[24]``
   * - ``ldb_dbp_nl``
     - 6
     - 153,077
     - 357
     - 386
     - ``u_settings_fanout.g_stage[2].g_copy[122].copy_q[12]`` to ``g_lane[122].u_lane/nl_c1[2]``
   * - ``ldb_cpr_dist``
     - 256
     - 15,071
     - 9
     -
     - ``format_s2[0]`` to ``g_phase[30].err_q_s3[3]``
   * - ``ldb_cpr_est``
     - 2
     - 437,142
     - 83
     - 527
     - ``u_setting_tree.g_stage[1].g_copy[15].copy_q[9]`` to ``g_window[15].g_phase[15].pair_s7[2][15]``
   * - ``ldb_cpr_refine``
     - 2
     - 167,924
     - 22
     -
     - ``term_en_s28[1]`` to ``g_window[0].pair_q_s29[0][18]``
   * - ``ldb_cpr``
     - 1
     - 928,827
     - 30
     - 219
     - ``u_first_y.sin_s1[15][2]`` to ``u_first_y.g_sym[127].is_s2[23]``
   * - ``ldb_ing_skew_sample``
     - 1,024
     - 2,382
     - 0
     -
     - ``skew_taps[23]`` to ``pair[70]``
   * - ``ldb_ing_skew``
     - 1
     - 115,236
     - 227
     - 378
     - ``g_lane[2].u_delay_tree.g_stage[2].g_copy[1].copy_q[2]`` to ``window[6151]``
   * - ``ldb_ing_stats``
     - 1
     - 175,915
     - 14
     -
     - ``total_shift[4]`` to ``biased[115]``
   * - ``ldb_ing_iq``
     - 1
     - 752,393
     - 45
     -
     - ``g_pol[0].phase_acc[17]`` to ``g_pol[0].g_sample[223].phase_prod_r6[23]``
   * - ``ldb_ingress``
     - 1
     - 53,239
     - 17
     - 65
     - ``cfg_ing_ctrl_dc_shift[3]`` to ``g_dc[2].dc_state[31]``
   * - ``ldb_fft_engine``
     - 4
     - 694,097
     - 67
     -
     - ``g_forward.g_stage[1].g_position[179].g_bfly.u_bfly.bot[20]`` to ``g_forward.g_stage[1].g_position[243].g_twiddle.u_twiddle.g_multiply.im_re_q[29]``
   * - ``ldb_fft``
     - 2
     - 624,600
     - 11
     - 4
     - ``s1_twiddle_half_q[186]`` to ``g_stage1[186].u_twiddle_bot.g_multiply.re_im_q[28]``
   * - ``ldb_ifft_engine``
     - 4
     - 726,459
     - 62
     -
     - ``u_engine.g_inverse.g_stage[4].g_position[178].g_bfly.u_bfly.top[3]`` to ``u_engine.g_inverse.g_stage[3].g_position[178].g_twiddle.u_twiddle.g_multiply.re_re_q[28]``
   * - ``ldb_ifft``
     - 2
     - 765,472
     - 33
     - 200
     - ``twiddle_half_q[171]`` to ``g_stage1[171].u_twiddle1.g_multiply.re_im_q[29]``
   * - ``ldb_cd_mult_lane``
     - 512
     - 6,914
     - 45
     -
     - ``coef_re_y_b[1]`` to ``u_mul_y.prod_ir[26]``
   * - ``ldb_cd_bulk``
     - 1
     - 98,845
     - 6
     - 234
     - ``u_coef.a_twice_gg[11]`` to ``u_coef.init_v[43]``
   * - ``ldb_mimo_sym``
     - 128
     - 90,025
     - 4
     -
     - ``win_y[1]`` to ``g_out[1].g_in[1].g_tap[14].rr[24]``
   * - ``ldb_mimo_grad``
     - 60
     - 29,936
     - 4
     -
     - ``smp[181]`` to ``g_sym[9].rr[24]``
   * - ``ldb_mimo_eq``
     - 1
     - 364,402
     - 23
     - −75
     - ``u_update.u_check.g_det[0].u_det.det_q[3]`` to ``u_update.u_check.g_det[0].u_det.det_limit[30]``
   * - ``ldb_capture_llr``
     - 1
     - 48,356
     - 1272
     -
     - ``cap_bus_out[1779]`` to ``cap_bus_out[1779]``
   * - ``ldb_capture``
     - 1
     - 19,430
     - 1052
     -
     - ``cap_start`` to ``ev_cap_done``
   * - ``ldb_regs``
     - 1
     - 15,051
     - 11
     -
     - ``paddr[15]`` to ``cap_addr_wr``
   * - ``ldb_foe``
     - 1
     - 1,563,971
     - 9
     -
     - ``u_est.g_pol[0].g_sym[53].u_power.square_im[3]`` to ``u_est.g_pol[0].g_sym[53].u_power.ss_ri[30]``
   * - ``ldb_demap``
     - 1
     - 692,123
     - 44
     -
     - ``u_scale_tree.g_stage[1].g_copy[6].copy_q[2]`` to ``g_axis[212].g_bit[0].product[24]``
   * - ``ldb_llr_pack``
     - 1
     - 165,642
     - 155
     -
     - ``cfg_eff_llr_en`` to ``held[0][834]``
   * - ``ldb_pmon``
     - 1
     - 164,910
     - 35
     -
     - ``ratio_held[2]`` to ``error_y_low[31]``
   * - ``ldb_timing``
     - 1
     - 259,304
     - 34
     -
     - ``tr_band_x[977]`` to ``gen_slot[15].gen_pol[0].prod_ii[30]``
   * - ``ldb_cd_scan``
     - 1
     - 788,294
     - 22
     -
     - ``u_corr.front_tag[3][1]`` to ``u_corr.gen_cand[2].gen_term[20].prod_ii[27]``
   * - ``ldb_seq``
     - 1
     - 1,149
     - 327
     -
     - ``state[2]`` to ``state_words[11]``
   * - ``ldb_top``
     - 1
     - 186,345
     - 67
     - 312
     - ``u_regs/prdata[10]`` to ``prdata[10]``

The slack is the synthesis estimate of the layout and decides for every
block. The slack with its units is that of the netlist linked with the
models of its units, with ideal clocks and no buffering, and is kept for
reference. It is negative only in ``ldb_mimo_eq`` (−75 ps, in the
singularity test of the tap check, ``u_update.u_check``).

The linked top is timed from the models of its blocks in the same way.

.. list-table::
   :header-rows: 1

   * - Path in the linked top at LANES = 256
     - Slack (ps)
   * - Worst endpoint, ``tr_band_y`` into ``u_timing`` (and ``scan_band_y``
       into ``u_cd_scan``)
     - 312
   * - Worst endpoint in ``ldb_regs`` (``inc_clip_yq[0]``)
     - 317
   * - The decision-directed error, ``u_cpr`` to ``u_mimo``
       (``blocks/ldb_top/sta/through.txt``)
     - 1,674
   * - Reset release, worst recovery check (``rst_n`` to the first stage of
       the reset tree)
     - 1,682

An earlier run of the same tree missed by 7,985 ps on reset recovery. The
capture taps inside ``ldb_dbp_chain`` and in the top were reset from the
leaves of the chain and of the capture unit, which then drove several
thousand tap registers each. The tap chain now has no reset (capture page,
Reset), and every leaf drives block inputs only. A run made before the
fan-out trees of the units missed by 2,653 ps on the selects of the CD
multiplier (``sh_cd_trim``, ``sh_cd_edge``, ``commit_now`` and ``seq_swap``
into ``ldb_cd_bulk``), which the select tree of the bulk CD page removed.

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
The rows of ``ldb_foe`` and ``ldb_cpr`` at 16 lanes include the
decision-aided frequency loop, and the row of ``ldb_foe`` at 64 lanes was
measured before it.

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
     - 17,150
     - 23
     - ``tr_band_y_q[81]``
     - ``gen_slot[1].gen_pol[1].prod_ir[30]``
     - ``make synth UNIT=ldb_timing LANES=16``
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
     - 112,670
     - 24
     - ``foe_gain[2]``
     - ``foe_freq[22]``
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
     - 393,032
     - 5
     - ``u_est_x.format_s2[6]``
     - ``u_est_x.g_sym[3].u_dist.g_phase[30].err_q_s3[0]``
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
     - 71,467
     - 3
     - ``scan_band_x_q[51]``
     - ``u_corr.gen_slot[0].gen_pol[0].prod_ri[30]``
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
     - 1,482
     - 321
     - ``state[2]``
     - ``timing_count[6]``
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

* The port model of a block gives its reset input the load of one pin, so
  the linked top does not see the reset pins inside a block. They were
  counted with ``syn/reset_loads.py`` at LANES = 16 only.
* ``make synth LANES=16`` passes on the tree before the port stages of the
  units, with 6,371,230 cells, 0 ps to spare in the worst block and 331 ps in
  the linked top. The block table above was measured before the reset and
  fan-out trees were built.
* The flat targets ``make synth UNIT=ldb_dbp_section LANES=256``,
  ``UNIT=ldb_cd_bulk``, ``UNIT=ldb_fft`` and ``UNIT=ldb_cpr_est`` were not
  run at 256 lanes, because the assembled top builds these units from their
  slices.
* The port models carry no wire between units, and the second timing of a
  parent leaves high fan-out nets unbuffered (``ldb_mimo_eq`` at 256 shows
  -461 ps there), so only the synthesis estimate decides inside a block.
* ``make synth UNIT=ldb_mimo_eq LANES=64`` ran out of memory under a
  limit of 8 GB, so the equalizer has no figures at 64 lanes as a single
  unit. Its tap copy is split per group of 16 output symbols for the full
  width, and the full-width blocks above time it.
* Hold is not timed in synthesis. It is timed in layout, where the blocks
  are also proved equal to their RTL after routing, and the linked
  LANES = 16 netlist is simulated (``doc/layout.rst``).
