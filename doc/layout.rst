Layout
======

Each block of the synthesis tree is placed and routed on its own at
LANES = 16 in the stock OpenROAD flow for the ASAP7 PDK, from the netlist of
the project's synthesis and with the constraints of ``syn/ldb.sdc``
(``doc/synthesis.rst``). The slices (one lane, one output sample or one
symbol) and the units that are one block each are laid out as they are
synthesized. A unit that keeps its slices as black boxes in the assembled
top can be laid out flat with its slices (``PNR_PARENTS`` in
``pnr/pnr.mk``) where that stays near 200,000 cells. A larger unit is
laid out with its laid-out slices placed as hard macros (``PNR_HIER``).
Every block is run with the same flow configuration, ``pnr/config.mk``,
which takes the block name, its netlist and its RAM macros from the caller.
The router and the other tools of each step are listed in
``tools/README.rst``.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Corners
     - WC (SS, 0.63 V, 100 °C) and BC (FF, 0.77 V, 25 °C), regular threshold
     - Setup and recovery are decided at WC, hold and removal at BC, but
       every check is reported at both corners.
   * - Clock and port delays
     - ``syn/ldb.sdc``, 2,083 ps, a fifth of the period at every port,
       minimum delays of zero
     - The same constraints as synthesis.
   * - Core utilisation
     - 40 %, aspect ratio 1, 2 µm margin
     - Leaves room for the hold buffers of the input ports.
   * - Hold margin
     - 10 ps
     - Covers the change from the estimate after global routing to the
       extracted parasitics.
   * - Hold repair after the clock tree (``pnr/hold.tcl``)
     - ``repair_timing -hold`` without a limit on the buffer count
     - An input bit that goes straight to a register needs about 100 ps of
       delay against the propagated clock, because its minimum input delay
       is zero. The flow's own repair stops at a buffer count of a fifth of
       the cells, which left ``ldb_ing_stats`` at −25 ps and
       ``ldb_capture_llr`` at −102 ps of hold slack.
   * - RAM macros
     - LEF and Liberty views of the platform, halo of 2 µm
     - The fakeram views have one timing corner and no GDS, so both corners
       read the same Liberty file.
   * - Last stage
     - The final report, with the routed netlist and DEF, and for a block
       of ``PNR_MACRO_BLOCKS`` or ``PNR_HIER`` the merged GDS
     - The GDS merge of the other blocks is left out to save run time.
   * - Power grid of a block placed as a macro (``pnr/pdn_block.tcl``)
     - Rails on M1 and M2, a ring on M4 and M5, straps on M5, pins on M5,
       and wires up to M5
     - The abstract blocks every layer that the block uses, and the
       parent's M6 straps must reach the M5 pins across the block.
   * - Floorplan of a parent with macros
     - 30 % utilisation, halo of 10 µm around every laid-out block
     - The first ``ldb_dbp_fir`` run, with a halo of 2 µm and 40 %, stopped
       in global routing on congestion between its lanes.
   * - Power grid of a parent with macros (``pnr/pdn_parent.tcl``)
     - Rails on M1 and M2, a ring on M5 and M6, straps on M5 and M6, vias
       from M6 to the M5 pins of every laid-out block and from M5 to the M4
       pins of the RAM macros
     - The laid-out blocks and the RAM macros need their own connections.

Slices as macros
----------------

A block of ``PNR_MACRO_BLOCKS`` goes on after its layout to the GDS merge
and to the flow's abstract step, which writes a LEF view of the routed
block and one Liberty model per corner (``<block>_WC.lib`` and
``<block>_BC.lib``) timed with the extracted parasitics. A parent of
``PNR_HIER`` (``parent:block,block``) reads these views from the results of
its blocks in ``build/pnr/``, so its blocks must be run first. Its
synthesis keeps the blocks as black boxes timed by the slow models, its
layout places them as macros (``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS`` and
the fast models at the BC corner), its GDS takes in the GDS of every block,
and its proof compares the blocks at their pins. The reports of a parent
time its own logic and the paths into and out of its blocks, but not the
paths inside them, which their own runs check.

Five blocks reach GDS: ``ldb_fft``, ``ldb_ifft``, ``ldb_cd_mult_lane`` and
``ldb_dbp_fir_lane`` as macro blocks, and the parent ``ldb_dbp_fir``, whose
merged GDS (``6_final.gds``) takes in the GDS of its lane. The parent misses
timing (Blocks not laid out), so its GDS is not a finished layout.

Sign-off checks
---------------

After the final report of the flow, ``pnr/report.tcl`` times the routed
block with the extracted parasitics at each corner and writes
``6_signoff.rpt``. It gives the worst setup, hold, recovery and removal
slack of each corner, the number of signal nets with two or more pins and
the number of those that have no wire. Recovery and removal are timed to
the asynchronous pins of the registers (``all_registers -async_pins``), and
a block without reset registers reports ``none`` for them.

``pnr/check_layout.py`` reads that report, the cell table and the design
area of ``6_report.log``, the violation count of the detailed router in
``5_2_route.log`` and the router's DRC report ``5_route_drc.rpt``. It fails
on a missing report or section, on a line that it cannot parse, on a
negative slack of any kind at either corner, on an unrouted net and on a
router DRC violation. A hold slack of −0.4 ps, a missing removal line, a
line in an unknown form and one violation in the DRC report were each
written into a copy of the reports of ``ldb_seq``, and the script failed on
each of them.

Equivalence
-----------

The routed netlist (``6_final.v``, without fill and tap cells) is proved
equal to the RTL of the block with the equivalence hook of
``make equiv``, using the hints of the synthesis run that produced the
layout. The RAM macros are compared at their pins. A proof that gives no
answer fails like a difference. A copy of the routed netlist of ``ldb_seq``
with one inverter replaced by a buffer was reported as not equivalent.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make pnr``
     - Every block of ``PNR_BLOCKS`` in ``pnr/pnr.mk`` at ``PNR_LANES``
       (16), one after the other. Every block runs, and the target fails at
       the end if any block failed.
   * - ``make pnr PNR_BLOCKS="<module> ..."``
     - The named blocks.

A block runs synthesis with its stages kept, the layout, the report check
and the equivalence check, and writes into ``build/pnr/<module>_l16/``.
``result.txt`` holds one ``name=value`` per line (cells, area, utilisation,
the slacks, the DRC count, the equivalence result and the run times), and
``summary.txt`` in ``build/pnr/`` holds one row per block. The flow runs on
two cores (``PNR_CORES``) and a block is stopped after 40 minutes
(``PNR_LIMIT_S``, in seconds).

Results
-------

Every row was measured with ``make pnr`` at LANES = 16, one block at a
time on two cores. The cell count is that of the routed block without fill
and tap cells, so it includes the buffers and the clock tree of layout. The
slacks are the worst of their kind over the whole block, in ps, and the
recovery and removal figures are the worst over both corners. The run times
are wall-clock seconds of the layout and of the proof, taken while other
jobs loaded the machine. The largest layout (``ldb_cpr_est`` flat) peaked
at 2.2 GB in the router and took 782 s. The rows of ``ldb_fft``,
``ldb_ifft`` and ``ldb_cd_mult_lane`` come from runs as macro blocks with
the block power grid and wires up to M7, and the row of
``ldb_dbp_fir_lane`` from such a run with wires up to M5. The layout time
of a macro block includes its GDS merge and abstract.

.. list-table::
   :header-rows: 1

   * - Block
     - LANES
     - Cells
     - Area (µm²)
     - Utilisation
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - Recovery, removal (ps)
     - DRC
     - Equivalence
     - Layout, proof (s)
   * - ``ldb_ing_skew_sample``
     - 16
     - 2,639
     - 346
     - 44 %
     - 158.1
     - 943.6
     - 58.3
     - 18.8
     - none
     - 0
     - equivalent
     - 152, 11
   * - ``ldb_dbp_nl_lane``
     - 16
     - 7,151
     - 968
     - 46 %
     - 167.0
     - 956.2
     - 52.2
     - 18.8
     - none
     - 0
     - equivalent
     - 73, 39
   * - ``ldb_cd_mult_lane``
     - 16
     - 7,067
     - 955
     - 45 %
     - 304.6
     - 1119.2
     - 52.4
     - 20.0
     - none
     - 0
     - equivalent
     - 90, 9
   * - ``ldb_mimo_grad``
     - 16
     - 9,201
     - 1,223
     - 44 %
     - 142.7
     - 944.1
     - 61.1
     - 17.8
     - none
     - 0
     - equivalent
     - 95, 12
   * - ``ldb_cpr_refine``
     - 16
     - 12,434
     - 1,821
     - 47 %
     - 479.9
     - 1102.8
     - 51.4
     - 21.0
     - none
     - 0
     - equivalent
     - 72, 29
   * - ``ldb_cpr_dist``
     - 16
     - 16,153
     - 2,224
     - 43 %
     - 630.3
     - 1177.4
     - 80.6
     - 37.0
     - none
     - 0
     - equivalent
     - 84, 43
   * - ``ldb_fft_engine``
     - 16
     - 21,107
     - 2,878
     - 48 %
     - 364.1
     - 1046.6
     - 52.0
     - 22.9
     - none
     - 0
     - equivalent
     - 178, 77
   * - ``ldb_ifft_engine``
     - 16
     - 21,390
     - 2,900
     - 47 %
     - 455.1
     - 1095.4
     - 50.2
     - 20.8
     - none
     - 0
     - equivalent
     - 104, 180
   * - ``ldb_dbp_fir_lane``
     - 16
     - 44,399
     - 5,603
     - 53 %
     - 200.4
     - 984.9
     - 86.0
     - 22.5
     - none
     - 0
     - equivalent
     - 331, 29
   * - ``ldb_ing_stats``
     - 16
     - 20,811
     - 2,726
     - 53 %
     - 475.2
     - 1189.8
     - 52.6
     - 17.0
     - 1463.3, 43.0
     - 0
     - equivalent
     - 77, 17
   * - ``ldb_capture_llr``
     - 16
     - 9,196
     - 1,057
     - 78 %
     - 1412.2
     - 1543.8
     - 48.8
     - 13.8
     - 1412.2, 25.2
     - 0
     - equivalent
     - 60, 4
   * - ``ldb_seq``
     - 16
     - 1,641
     - 199
     - 52 %
     - 480.8
     - 1103.3
     - 42.1
     - 15.3
     - 1480.1, 23.6
     - 0
     - equivalent
     - 53, 5
   * - ``ldb_llr_pack``
     - 16
     - 16,081
     - 2,014
     - 54 %
     - 776.2
     - 1253.3
     - 78.9
     - 20.6
     - 1480.9, 41.3
     - 0
     - equivalent
     - 82, 23
   * - ``ldb_capture``
     - 16
     - 6,181
     - 3,858
     - 46 %
     - 393.5
     - 1082.6
     - 69.7
     - 18.7
     - 1186.8, 39.0
     - 0
     - equivalent
     - 65, 4
   * - ``ldb_pmon``
     - 16
     - 19,399
     - 2,736
     - 49 %
     - 258.6
     - 994.4
     - 50.6
     - 19.8
     - 1445.3, 32.0
     - 0
     - equivalent
     - 113, 17
   * - ``ldb_regs``
     - 16
     - 22,305
     - 3,005
     - 38 %
     - 106.8
     - 708.1
     - 67.5
     - 32.0
     - 1405.1, 36.4
     - 0
     - no answer
     - 142, 69
   * - ``ldb_timing``
     - 16
     - 20,234
     - 2,644
     - 45 %
     - 43.3
     - 898.2
     - 56.2
     - 18.2
     - 1529.7, 39.5
     - 0
     - no answer
     - 125, 141
   * - ``ldb_demap``
     - 16
     - 50,486
     - 6,649
     - 45 %
     - 189.6
     - 1163.5
     - 63.1
     - 27.5
     - 1018.5, 57.8
     - 0
     - equivalent
     - 253, 167
   * - ``ldb_ing_iq``
     - 16
     - 79,899
     - 10,921
     - 48 %
     - 69.1
     - 966.0
     - 50.7
     - 20.5
     - 1263.1, 44.9
     - 0
     - equivalent
     - 284, 196
   * - ``ldb_cd_scan``
     - 16
     - 82,268
     - 11,464
     - 44 %
     - 27.1
     - 903.3
     - 56.2
     - 24.5
     - 1376.7, 61.5
     - 0
     - no answer
     - 278, 385
   * - ``ldb_mimo_sym``
     - 16
     - 145,753
     - 18,726
     - 55 %
     - 28.8
     - 907.9
     - 51.4
     - 21.9
     - none
     - 0
     - equivalent
     - 511, 209
   * - ``ldb_foe``
     - 16
     - 122,925
     - 16,338
     - 44 %
     - 166.4
     - 980.5
     - 45.7
     - 18.9
     - 1148.9, 107.6
     - 0
     - equivalent
     - 258, 81
   * - ``ldb_fft``
     - 16
     - 78,253
     - 11,564
     - 43 %
     - 337.7
     - 1241.1
     - 49.3
     - 19.7
     - 805.6, 81.9
     - 0
     - equivalent
     - 200, 205
   * - ``ldb_ifft``
     - 16
     - 97,857
     - 13,855
     - 46 %
     - 251.1
     - 1105.9
     - 47.1
     - 17.6
     - 501.6, 94.2
     - 0
     - equivalent
     - 402, 611
   * - ``ldb_dbp_nl``
     - 16
     - 120,872
     - 17,054
     - 44 %
     - 305.1
     - 1212.6
     - 42.8
     - 15.3
     - 998.9, 102.0
     - 0
     - equivalent
     - 299, 83
   * - ``ldb_cpr_est``
     - 16
     - 151,037
     - 21,577
     - 42 %
     - 582.8
     - 1284.5
     - 57.7
     - 25.5
     - 923.3, 131.2
     - 0
     - equivalent
     - 782, 460

The layouts of ``ldb_regs``, ``ldb_timing`` and ``ldb_cd_scan`` meet every
check, but their routed netlists are not proved. The checker stops on a
register of the second reset stage that these units hold themselves
(``u_rst_copy.g_stage[1].g_copy[3]`` in ``ldb_regs``, ``g_copy[0]`` in
``ldb_timing`` and ``g_copy[1]`` in ``ldb_cd_scan``) with the answer that
it has no partner of its own in the RTL. The answer comes from the
checker's control rule, which must show that no clear pulses where the RTL
cannot pulse, and which takes a clear from a top input or from a register
that it can pair one to one with the RTL. The functional proof itself
closes. With the control rule left off, the synthesized netlist of
``ldb_timing`` was proved equivalent, which is a weaker claim and is not
counted.

The synthesized netlist of ``ldb_timing`` (``make equiv UNIT=ldb_timing
LANES=16``) gives the same answer as the routed one, so each remedy below
was tried on it, and each ended with no answer:

.. list-table::
   :header-rows: 1

   * - Change to the proof
     - Answer
   * - Hints of the synthesis run (as in every proof), budget of 900 s
     - no partner for ``g_copy[0]``, after 52 s
   * - Every register paired by name
     - registers without a partner, where synthesis merged or removed
       registers (1,764 in the RTL, 1,642 in the netlist)
   * - The registers of ``rst_n`` or of every synchronizer kept
     - ``rst_n`` is read by more than one register in the RTL, or no
       partner for ``g_copy[0]``
   * - ``rst_n`` named as the reset, held for 2 clocks, in the replace and
       reset modes
     - no partner for ``g_copy[0]``
   * - Clears required to come from an input or a synchronizer, or left to
       the timer
     - no partner for ``g_copy[0]``, or the job is refused
   * - The unread inverters of ``rst_n`` and of the copies taken out of the
       RTL reference
     - no partner for ``g_copy[0]``
   * - In a copy of the RTL, the copies loaded from ``rst_n`` in place of
       a constant, or one copy in place of three
     - no partner for ``g_copy[0]``

Neither proof is counted as a pass. The reset copies are kept because each
one bounds the reset load of its group.

Blocks not laid out
-------------------

The units below are too large to lay out flat at LANES = 16, so they are
laid out with their slices as macros (``PNR_HIER``), and their own logic
outside the slices is laid out nowhere until those runs pass.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells at LANES = 16, flat
     - Cells of its own logic, slices as black boxes
     - State
   * - ``ldb_cd_bulk``
     - 481,176
     - 11,262
     - Synthesized with the abstracts of ``ldb_fft``, ``ldb_ifft`` and
       ``ldb_cd_mult_lane`` (1 ps of setup slack), but the floorplan stops
       in the power grid (PDN-0006). Those three blocks were routed
       up to M7, so their abstracts block M6 and M7 and the parent's M6
       straps cannot reach their M5 power pins. They must be run again
       with routing up to M5 before the parent.
   * - ``ldb_dbp_fir``, ``ldb_dbp_section``
     - about 490,000 and 525,306
     - 8,792
     - ``ldb_dbp_fir`` with its 16 lanes as macros (10,445 cells of its own,
       314 ps of setup slack in synthesis) was run twice. The first run,
       with a halo of 2 µm at 40 %, stopped in global routing on congestion
       (GRT-0232) after 670 s. The second, with the wider channels of the
       flow settings, routes every net with no DRC violation in 899 s,
       peaks at 5.9 GB (4.3 GB in the router), over the 4 GB that a run
       should keep to, and reaches the merged GDS, but misses setup at
       WC by 707.4 ps and recovery at WC by 96.1 ps (hold 50.8 ps at WC and
       22.6 ps at BC, setup 610.2 ps at BC). The worst setup path runs from
       a register of the coefficient fan-out tree (``u_coef_fanout``) to a
       lane macro across the die. Its routed netlist was proved equivalent
       to the RTL with the lanes as boxes. This is the best figure, from
       ``make pnr PNR_BLOCKS=ldb_dbp_fir``, and the block is listed as not
       laid out. ``ldb_dbp_section`` was not run.
   * - ``ldb_mimo_eq``
     - 1,388,448
     - 185,834
     - Not run. Its own logic alone is near the size of the largest block
       laid out, and ``ldb_mimo_sym`` has no abstract yet.
   * - ``ldb_cpr``
     - 391,264
     - 84,494
     - Not run, for time. ``ldb_cpr_est`` (flat) and ``ldb_cpr_refine``
       are routed but have no abstract yet.
   * - ``ldb_top``
     - 6,192,145
     - 1,161 and the glue of the chain and the capture unit
     - Not run, because every unit below it must have an abstract first.

The figures of the first column are those of the single-unit synthesis
table, those of the second come from ``make synth LANES=16`` or from the
parent's own run.

Of the units of ``PNR_PARENTS``, ``ldb_fft``, ``ldb_ifft``, ``ldb_dbp_nl``
and ``ldb_cpr_est`` are laid out flat with their slices (rows above).
``ldb_ing_skew`` flat (159,002 cells) misses the clock in synthesis by
124 ps, from the sample window register ``window[177]`` to a pair register
of a skew sample, which the assembled top times as a path between blocks.
It was tried once (``make pnr PNR_BLOCKS=ldb_ing_skew``), and no second
attempt was made because the flow configuration holds no setting that
shortens that path. ``ldb_ingress`` was not run, for time. The report
check and the proof of ``ldb_dbp_nl`` were run by hand with the commands of
``pnr/run_block.sh``, after its ``make pnr`` run had stopped past the
layout.

Netlist simulation
------------------

``make gl-test`` runs the tests of ``dv/gl/gl_tests.list`` on the linked
netlist of ``make synth LANES=16`` in the simulator, in four states from an
unknown start, with the cell models of the platform and no timing. The RAM
macros run from the project's models. The testbench is compiled with
``LDB_NETLIST`` defined, because the netlist has no parameters and its
inner nets lose their names. The boundary monitor then takes each unit's
words from the ports of the block instances (``dv/gl/tb_gl_binds.sv``), and
the checkers that bind to inner nets of the RTL (the reset tree, the access
bound at the top, the monitor and coverage bindings) are left out.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
     - Run time and memory
   * - ``gl_reset`` (``dv/gl/tb_gl_reset.sv``)
     - With every input known and every register unknown, the design is
       held in reset for 8 clocks and released. TVALID, PREADY, PSLVERR,
       ``irq`` and ``tr_valid`` must be known in reset, 16 clocks after the
       release and in each of the 200 idle clocks that follow. TVALID and
       PREADY must be low in reset. ID, PARAMS, STATUS and IRQ_STATUS are
       read with known data, no error and PREADY within 64 clocks, ID and
       PARAMS must hold their reset values and IRQ_STATUS must be zero.
     - pass, 1,029 checks
     - 30 s, about 7 GB
   * - ``gl_top_qpsk``
     - The case of ``top_qpsk``, with every unit boundary, ``tr_phase``,
       TVALID against the output FIFO model in every clock and every LLR
       beat compared with the bit-true model, as at RTL.
     - pass, 61,949 checks (the same count as ``top_qpsk`` at RTL), SNR
       14.15 dB and 0 bit errors in 56,000 as the model, 241 to 242 clocks
       from ADC word to TVALID
     - 513 s, about 8 GB

Both rows were measured on the netlist of ``make synth LANES=16`` at commit
``adf91aa`` (the RTL has not changed since), with the benches of commit
``9bb8733``. The memory figures are resident sizes seen during the runs,
taken while other jobs loaded the machine.

The reset bench runs on the top harness of ``dv/common`` with its checks
and register reads. Its own read counts the clocks to PREADY, so that a
read that never completes fails by the harness watchdog (4,000 clocks)
rather than hanging. A copy of the bench that never asserts ``rst_n``
failed 412 of its 1,029 checks on the RTL in four states, so the checks do
see unknown outputs.

The output FIFO monitor models the packer from its port registers, one
clock behind the ports of ``ldb_llr_pack``. The netlist keeps no name for
those registers, so ``dv/gl/tb_gl_flow_stage.sv`` gives the monitor its own
copy of that port stage. Without it, ``gl_top_qpsk`` failed 4,517 of its
61,949 checks, each a TVALID one clock away from the model, while the data,
SNR and bit errors matched.

Both tests need about 8 GB each, so ``make gl-test`` runs them one at a
time.
