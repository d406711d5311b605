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

The top has about 6.4 million cells at LANES = 16, so it is laid out unit
by unit. Every unit of the synthesis tree is a block of ``make pnr``. The
logic that the top holds itself (the reset synchronizer and its tree, the
ADC word register, the capture taps and the wiring of the section chain)
is timed only in synthesis and is not laid out.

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
   * - Floorplan of ``ldb_cd_bulk`` (``pnr/macro_cd_bulk.tcl``)
     - 35 %, the inverse transforms in the middle column, the multiplier
       lanes in a block of 4 by 4 on either side, the forward transforms in
       the top corners, placed with ``place_macro``
     - The flow's macro placer spread the lanes over an 822 µm die, where a
       lane output took about 70 buffers to its inverse transform. Blocks
       placed off the routing tracks left 7,563 pins without an access
       point in global routing.
   * - Floorplan of ``ldb_dbp_fir`` and ``ldb_mimo_eq``
     - 50 %, and for ``ldb_dbp_fir`` no repair after global routing
       (``SKIP_INCREMENTAL_REPAIR``)
     - At 30 % the FIR lanes spread over a 778 µm die, and the repair after
       global routing added 258,785 buffers and ran past the 40-minute
       limit. The blocks of the equalizer take most of its core, and at
       30 % its die would be 1.3 mm on a side.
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

The macro blocks are ``ldb_fft``, ``ldb_ifft``, ``ldb_cd_mult_lane``,
``ldb_dbp_fir_lane``, ``ldb_cpr_est``, ``ldb_cpr_refine``, ``ldb_ing_skew``,
``ldb_mimo_sym`` and ``ldb_mimo_grad``. Two parents pass with them,
``ldb_ingress`` (with ``ldb_ing_skew``) and ``ldb_cpr`` (with two of each
of its blocks), and their merged GDS takes in the GDS of their blocks.
``ldb_cd_bulk`` and ``ldb_dbp_fir`` reach a merged GDS but miss timing,
and ``ldb_mimo_eq`` stops in global routing (Blocks not laid out).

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
layout. The RAM macros and the blocks placed as macros are compared at
their pins. Every clear inside a block comes straight from one of its
inputs: the register block, the timing unit, the CD scan and the equalizer
take one leaf of the top's reset tree per reset group, because for a reset
copy held inside a unit the checker's control rule found no partner in the
RTL and gave no answer. A proof that gives no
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
       (16), ``PNR_JOBS`` (3) blocks at a time. A parent of ``PNR_HIER``
       starts after those of its macro blocks that run with it. Every block
       runs, and the target fails at the end if any block has no passing
       result.
   * - ``make pnr PNR_BLOCKS="<module> ..."``
     - The named blocks. A parent named without its macro blocks takes
       their views from an earlier run.

A block runs synthesis with its stages kept, the layout, the report check
and the equivalence check, and writes into ``build/pnr/<module>_l16/``.
``result.txt`` holds one ``name=value`` per line (cells, area, utilisation,
the slacks, the DRC count, the equivalence result, the run times and
``status=pass`` when every check passed), and ``summary.txt`` in
``build/pnr/`` holds one row per block. A parent whose macro block failed
is not run and shows ``no_result``. The flow of each block runs on two
cores (``PNR_CORES``) and a block is stopped after 40 minutes
(``PNR_LIMIT_S``, in seconds).

Results
-------

Every row was measured with ``make pnr PNR_BLOCKS=<blocks>`` at LANES = 16
on the current RTL and flow settings, in runs of one to three blocks at a
time while other jobs loaded the machine. The plain ``make pnr`` has not
been run as a whole since the last change. The cell count is that of the
routed block without fill and tap cells, so it includes the buffers and
the clock tree of layout. The slacks are the worst of their kind over the
whole block, in ps, and the recovery and removal figures are the worst
over both corners. The run times are wall-clock seconds of the layout and
of the proof, and the layout time of a macro block includes its GDS merge
and abstract. The peak is the largest resident size of a flow step. Every
row has every net routed.

.. list-table::
   :header-rows: 1

   * - Block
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
     - Peak (MB)
   * - ``ldb_ing_skew_sample``
     - 3,211
     - 409
     - 48 %
     - 277.1
     - 995.4
     - 52.2
     - 17.3
     - none
     - 0
     - equivalent
     - 54, 6
     - 247
   * - ``ldb_dbp_nl_lane``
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
     - 178, 35
     - 291
   * - ``ldb_cd_mult_lane``
     - 7,050
     - 956
     - 45 %
     - 285.9
     - 1127.1
     - 52.9
     - 21.9
     - none
     - 0
     - equivalent
     - 67, 7
     - 297
   * - ``ldb_mimo_grad``
     - 9,267
     - 1,230
     - 45 %
     - 184.4
     - 960.9
     - 77.7
     - 27.1
     - none
     - 0
     - equivalent
     - 181, 7
     - 322
   * - ``ldb_cpr_refine``
     - 12,661
     - 1,864
     - 46 %
     - 597.2
     - 1171.6
     - 48.2
     - 18.2
     - none
     - 0
     - equivalent
     - 58, 10
     - 320
   * - ``ldb_cpr_dist``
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
     - 90, 72
     - 401
   * - ``ldb_fft_engine``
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
     - 257, 135
     - 430
   * - ``ldb_ifft_engine``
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
     - 188, 130
     - 433
   * - ``ldb_dbp_fir_lane``
     - 37,447
     - 5,100
     - 50 %
     - 395.1
     - 1282.6
     - 84.9
     - 22.0
     - none
     - 0
     - equivalent
     - 180, 27
     - 654
   * - ``ldb_ing_stats``
     - 20,610
     - 2,692
     - 53 %
     - 442.8
     - 1139.7
     - 42.6
     - 18.1
     - 1371.8, 36.1
     - 0
     - equivalent
     - 228, 34
     - 408
   * - ``ldb_ing_iq``
     - 80,375
     - 10,952
     - 48 %
     - 126.1
     - 986.7
     - 51.5
     - 20.5
     - 1220.7, 29.1
     - 0
     - equivalent
     - 795, 101
     - 1,226
   * - ``ldb_capture_llr``
     - 9,934
     - 1,083
     - 81 %
     - 1437.4
     - 1548.0
     - 49.1
     - 14.9
     - 1534.0, 30.1
     - 0
     - equivalent
     - 113, 4
     - 271
   * - ``ldb_mimo_sym``
     - 160,639
     - 19,997
     - 59 %
     - 45.7
     - 919.5
     - 46.6
     - 19.5
     - none
     - 0
     - equivalent
     - 2,042, 473
     - 1,932
   * - ``ldb_seq``
     - 3,387
     - 460
     - 66 %
     - 714.9
     - 1426.1
     - 50.3
     - 12.5
     - 1547.9, 24.5
     - 0
     - equivalent
     - 116, 6
     - 249
   * - ``ldb_llr_pack``
     - 23,932
     - 3,120
     - 49 %
     - 1305.7
     - 1494.5
     - 70.2
     - 19.6
     - 1309.3, 33.8
     - 0
     - equivalent
     - 175, 57
     - 514
   * - ``ldb_capture``
     - 5,818
     - 3,807
     - 45 %
     - 816.8
     - 1093.5
     - 70.9
     - 27.3
     - 1173.9, 32.4
     - 0
     - equivalent
     - 109, 4
     - 291
   * - ``ldb_pmon``
     - 19,324
     - 2,809
     - 47 %
     - 268.8
     - 1201.1
     - 46.8
     - 18.8
     - 1385.4, 44.0
     - 0
     - equivalent
     - 187, 14
     - 429
   * - ``ldb_regs``
     - 28,939
     - 3,900
     - 43 %
     - 680.1
     - 1215.0
     - 59.5
     - 27.7
     - 969.6, 40.0
     - 0
     - equivalent
     - 466, 76
     - 602
   * - ``ldb_timing``
     - 21,945
     - 2,883
     - 48 %
     - 171.7
     - 1165.2
     - 57.6
     - 20.2
     - 1202.5, 26.3
     - 0
     - equivalent
     - 444, 56
     - 482
   * - ``ldb_demap``
     - 50,138
     - 6,756
     - 45 %
     - 289.0
     - 1221.6
     - 62.4
     - 28.9
     - 1375.3, 64.2
     - 0
     - equivalent
     - 323, 105
     - 929
   * - ``ldb_cd_scan``
     - 79,283
     - 11,381
     - 43 %
     - 174.0
     - 1163.0
     - 54.0
     - 23.8
     - 1045.4, 77.5
     - 0
     - equivalent
     - 479, 94
     - 1,344
   * - ``ldb_foe``
     - 127,918
     - 17,126
     - 44 %
     - 235.6
     - 1183.6
     - 48.2
     - 20.1
     - 1215.5, 113.4
     - 0
     - equivalent
     - 676, 272
     - 1,951
   * - ``ldb_fft``
     - 77,991
     - 11,561
     - 43 %
     - 339.1
     - 1242.1
     - 46.6
     - 14.1
     - 925.1, 84.0
     - 0
     - equivalent
     - 209, 195
     - 1,123
   * - ``ldb_ifft``
     - 96,319
     - 13,727
     - 46 %
     - 237.7
     - 1192.5
     - 42.8
     - 16.7
     - 685.5, 56.7
     - 0
     - equivalent
     - 317, 1,173
     - 1,265
   * - ``ldb_dbp_nl``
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
     - 1,039, 214
     - 1,715
   * - ``ldb_ing_skew``
     - 183,203
     - 25,129
     - 45 %
     - 223.1
     - 1100.0
     - 59.7
     - 15.2
     - 914.3, 91.4
     - 0
     - equivalent
     - 1,289, 194
     - 2,674
   * - ``ldb_ingress``
     - 116,940
     - 73,622
     - 32 %
     - 225.6
     - 986.2
     - 47.0
     - 14.0
     - 554.0, 173.3
     - 0
     - equivalent
     - 514, 55
     - 2,915
   * - ``ldb_cpr_est``
     - 150,653
     - 21,593
     - 42 %
     - 599.7
     - 1248.5
     - 55.5
     - 24.8
     - 775.3, 140.4
     - 0
     - equivalent
     - 391, 166
     - 2,036
   * - ``ldb_cpr``
     - 166,582
     - 139,015
     - 32 %
     - 151.2
     - 976.6
     - 40.5
     - 14.6
     - 371.9, 266.2
     - 0
     - equivalent
     - 877, 202
     - 4,665

The parents ``ldb_ingress`` and ``ldb_cpr`` count the cells of their own
logic and of layout, not those of the blocks that they place. The area of
a parent is that of its die. ``ldb_regs`` grew from 22,305 cells in the run
before its reset groups became inputs to 28,939, most likely from hold
buffers on the removal paths of its reset pins (not confirmed).

Blocks not laid out
-------------------

Three parents of ``PNR_HIER`` do not pass. Each was run at least twice,
and the rows give the best run. Their macro blocks pass (Results).

.. list-table::
   :header-rows: 1

   * - Block
     - Own cells in synthesis
     - Best run
     - Cause
   * - ``ldb_cd_bulk``
     - 11,262 (the two forward and two inverse transforms and the 16
       multiplier lanes as macros)
     - Routed with no DRC violation, no unrouted net and equivalent, 154,231
       cells, 37 %, peak 4.9 GB, 616 s. Setup at WC −206.5 ps, hold 56.1
       and 21.0 ps, setup at BC +690.7 ps, recovery +233.1 ps
     - The worst path runs from the ``rst_n`` port to the reset pin of a
       forward transform, which ``pnr/macro_cd_bulk.tcl`` places in a
       corner of the die so that the lanes and the inverse transforms sit
       beside each other in the middle. A first run with the flow's macro
       placer stopped in global routing on congestion.
   * - ``ldb_dbp_fir``
     - 8,386 (the 16 lanes as macros)
     - Routed with no DRC violation, no unrouted net and equivalent, 92,764
       cells, 53 %, peak 3.3 GB, 456 s. Setup at WC −126.1 ps, recovery at
       WC −1.7 ps, hold 62.1 and 22.6 ps
     - Each history register of the window sends its word to up to 16
       lanes across the die, and the lane outputs reach the ports through
       long wires. At 30 % (778 µm die) the repair after global routing
       added 258,785 buffers and the run stopped at the 40-minute limit,
       so the block is floorplanned at 50 % and skips that repair. The
       coefficient tree now ends in a register at each lane's pin, which
       took the miss from 707.4 ps in the run before.
   * - ``ldb_mimo_eq``
     - 199,679 (8 symbol and 60 gradient blocks as macros)
     - Stopped in global routing on congestion (GRT-0116) after 2,108 s,
       at 50 % on a core of 1,027,563 µm², peak 6.6 GB. After the clock
       tree, setup at WC was −2,186.7 ps
     - Every window register of the filter feeds up to seven symbol
       windows, and the 1,920-bit tap bus goes from one copy to all eight
       symbol blocks, which the macro placer spread over about 470 by
       630 µm with the gradient blocks scattered over the die. The symbol
       block leaves about 670 ps at its window and tap pins.

The likely remedy for ``ldb_dbp_fir`` and ``ldb_mimo_eq`` is a copy of
the window words held in each lane or symbol block, loaded with the same
enable so that the latency is unchanged, together with a placement that
keeps the blocks beside the registers that feed them. For
``ldb_cd_bulk`` it is a placement of the forward transforms near the
reset and input pins. None of these has been tried. The figures come from
``make pnr PNR_BLOCKS=<block>`` on the current RTL.

The top is laid out unit by unit, because it holds about 6.4 million
cells at LANES = 16. Its own logic (the reset synchronizer and the tree of
40 leaves, the ADC word register, the capture taps and the wiring of the
section chain, 202,793 cells at LANES = 256 in ``make synth``) is timed in
synthesis with the models of its units and is not laid out.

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
``adf91aa``, with the benches of commit ``9bb8733``. The RTL has changed
since (the reset groups of four units became inputs, and the skew slices,
the FIR lanes and the FOE power slices were restructured), and neither
``make synth LANES=16`` nor ``make gl-test`` was run again. The memory figures are resident sizes seen during the runs,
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
