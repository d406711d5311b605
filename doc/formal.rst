Formal proofs
=============

Each proof wraps one unit or a group of units in a harness of its own under
``dv/formal``. The harness resets the design in the first clock, leaves
every other input free except for the stated assumptions, and checks the
properties as immediate assertions against auxiliary state: a reference
queue, a shadow counter or a tracked row. Where a unit is too large for the
prover, its datapath is cut. Port-only copies of the cut modules are made
from the RTL for each run, so their outputs are free in every clock and the
proof holds for any value they could give. The same properties are checked
as concurrent assertions by the bound checkers (``dv/checkers``,
``dv/cd/ldb_cd_chk.sv``) in every simulation that binds them, except the
COMMIT_BUSY bound, the shadow hold and the MIMO apply stage, which are
checked only by the proofs.

``make formal`` runs every ``.sby`` file of ``dv/formal`` with one job per
core. A proof passes only when SymbiYosys returns PASS. A failure, an
undecided induction, a time-out (10 minutes) or a run that cannot start
fails the target, except for a failing proof that is listed as
``formal_NAME`` in ``dv/known_failures.list``.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 10 20 14 32 24

   * - Proof
     - Design
     - Bound
     - Properties
     - Left out
   * - ``fifo``
     - ``ldb_fifo``, DEPTH = 4, WIDTH = 4
     - unbounded (PDR)
     - Every word popped is the oldest word pushed and not yet popped,
       COUNT follows the traffic, FULL and EMPTY are exact.
     - None.
   * - ``pack``
     - ``ldb_llr_pack`` with its skid FIFO, LANES = 1
     - unbounded (PDR)
     - Against a reference packer and queue: each beat holds three
       consecutive chunks, beats leave once and in order, every beat that
       finds the FIFO full is counted once by ``inc_overflow``, a partial
       beat at an enable fall is counted by ``inc_partial``, and TVALID,
       TDATA and TUSER hold until TREADY.
     - The LLR values, which are replaced by running chunk numbers.
   * - ``seq``
     - ``ldb_seq`` and ``ldb_regs_ctrl``, LANES = 16
     - unbounded (k-induction, depth 8)
     - ``cfg_eff_llr_en`` is high only in LOCKED with CTRL.AUTO set or with
       the host LLR_EN set in manual mode. A state with a non-zero time-out
       is left, or entered again, before it has seen more valid words than
       its time-out.
     - Time-outs are held constant. The loss inputs are free.
   * - ``top``
     - ``ldb_top``, LANES = 16, with every unit but the register block,
       the sequencer, the packer and the reset synchronizer cut
     - unbounded (k-induction, depth 4)
     - No copy of the reset tree is released ahead of its parent. PREADY
       is high only when every unit is out of reset. PSLVERR is
       high only in a completing access, PRDATA is zero outside a good
       read. TVALID is low in reset and TVALID, TDATA and TUSER hold
       until TREADY. ``rst_n`` may fall again at any clock after the
       first.
     - The datapath of every cut unit.
   * - ``regs``
     - ``ldb_regs`` and ``ldb_capture_read``, LANES = 16
     - 12 clocks (BMC), enough for a COMMIT and a shadow write after it
       with two wait states each
     - No shadow field changes while a host commit is busy. PSLVERR only
       in a completing access. A capture read-out holds an access for at
       most (log2(LANES) + 1)/2 + 1 clocks (3 at LANES = 16) beyond its
       two wait states.
     - The capture buffer, whose status is free.
   * - ``commit``
     - ``ldb_regs_commit``
     - 30 clocks (BMC)
     - One token per commit, on a valid word in a commit, never with
       ``commit_now``. ``commit_now`` only in a stall without a valid word.
       ``pk_token_out`` only with the one token of the commit. COMMIT_BUSY
       ends within 2 + G + 1 + 2·STALL_CLOCKS + 3 + F + 2 clocks. The
       token and ``commit_now`` are checked against ``adc_valid`` of the
       clock before, which is the valid of the ingress input.
     - The generator is modelled as done 3 to G = 4 clocks after its last
       start and the chain as returning the token within F = 3 clocks,
       dropped by ``commit_now``. STALL_CLOCKS is 3, every section is
       bypassed and the settings hold from the COMMIT write on, so the bound
       is 21 clocks. Sequencer bank updates are excluded.
   * - ``cdb``
     - ``ldb_cd_bulk``, LANES = 16, with the FFT and IFFT engines, the
       coefficient generator and the lane multipliers cut
     - unbounded (PDR)
     - The bank select never changes between the two bin clocks of a
       block.
     - Tokens only on even words, ``commit_now`` and stalled bank swaps
       only after 40 clocks without a valid word.
   * - ``cdb_token``
     - as ``cdb``
     - unbounded (PDR)
     - After ``commit_now`` no token leaves the FFT or the unit until a new
       token enters.
     - As ``cdb``.
   * - ``mimo``
     - ``ldb_mimo_update``, LANES = 16, with the error, gradient and tap
       check modules cut and the RAMs storing the top bit of each row
     - unbounded (k-induction, depth 6)
     - The delay-line row read with input word m is the row written for
       output word m − 95 and is read once. Its mode and its error kind
       reach the apply stage with input word m + 9, so the update of output
       word n applies with input word n + 104, which forms output word
       n + 103. Rows read before input word 95 are never applied.
     - The filter is modelled as giving output word n 10 clocks after input
       word n + 1. The tap values.
