Known issues
============

Each entry is a missing feature, a missed target, a failing test or a known weakness, with
its reason. A test named here runs in ``make test`` and is listed in
``dv/known_failures.txt``, so it is reported but does not fail the run.

Missing features
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Read-only windows are not built.
     - Every slice reports CLOSED and a COMMIT that would enable a window is refused with
       ``pslverr``. The window outcomes, the opening barrier between slices (R2-1), the RO
       grant class of fills in a window (R2-2) and the range snoops are specified but not
       implemented. ``top_window`` and ``top_window_drain`` fail, and the window opening
       target (10,000 cycles at 60% load) is not measured.
   * - The maintenance engine is not built.
     - ``MNT_CTRL`` with START answers ``pslverr``. Range and set-way CLEAN, RECALL and
       INVALIDATE are unavailable, DR7 has no test, and a way whose tag failed parity cannot
       be reclaimed. ``top_final_clean`` fails because it needs a range CLEAN before its
       final memory compare, so no test compares the whole memory at the end of a run.
   * - The crossbar drops a request sent without a credit, and WDAT or SRSP naming a slice
       that does not exist, without an ``ERR_PROTO`` log entry.
     - The port checkers flag these in simulation, but the logging path from the crossbar to
       the configuration block is not built.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Fill bandwidth is 0.88 beats per cycle per slice against one (``top_fill_bw``,
       ``make test``, one slice, 60-cycle memory).
     - An MSHR turns over in about 68 cycles (2 to AR, 61 to 62 for the memory model, 2 for
       the beats, 2 until the freed entry is allocated again), so 32 MSHRs cap the slice near
       0.94 beats per cycle. Reaching one beat per cycle needs the MSHR freed at the R
       handshake of its last beat, AR issued from P5, or more MSHRs. Two rounds of changes
       raised the figure from 0.30 to 0.90, and registering the fill lane for timing cost
       a little of that again.

   * - Setup timing misses 1739 ps at the slow corner in layout by 108 ps.
     - ``make pnr`` of one slice at the layout size (second run, after the timing changes of
       this release) routed all 344,134 signal nets with no router DRC violation, met hold at
       both corners (+32.6 ps WC, +8.2 ps BC) and setup at BC (+275.6 ps), and missed setup
       at WC by 107.6 ps (the first run missed by 194 ps). The worst path runs from the
       fill-lane skid target register to the ``ms_rf_data`` slice outputs, which still select
       their data by the skid state in the output cycle, and needs a 2,000 ps period. The
       routed netlist was proved equal to its RTL. ``make synth`` of the full block estimated
       +6 ps (1.25 million cells, 278,582 registers) on the same RTL, so the layout figure is
       the one that counts. The replacement parity bit was moved into P5 after both runs.

Weaknesses and gaps in verification
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Formal proofs are bounded only (depth 19 to 30 cycles after the reset walk).
     - Induction did not finish on the block. The depths reach the first fills but no
       snoop, so snoop races are left to simulation. See the Verification document.
   * - Line and branch coverage is not measured in CI.
     - Coverage joins CI once every unit runs at the top level, and the maintenance engine
       is missing. A Verilator build of the top-level testbench runs, but its figures are
       not recorded here because no make target produces them yet.
   * - Some directed tests are not written.
     - ``top_window_two_slices``, top-level cases of DR1 and DR8 (both are covered in
       ``tb_isl_slice``), a top-level parity injection test for R2-4 (covered in
       ``tb_isl_tag_pipe``) and a fully dirty set under a range operation (DR7).
   * - A partial stash whose fill gets DECERR on its first beat has no test.
     - The specification answers it with SLVERR on B. No unit or top-level test sends DECERR
       to a partial stash fill.
   * - The top-level testbench does not run at the proof size.
     - Its address generation aliases at 16 address bits, so the proof-size build is checked
       by lint, elaboration, the unit tests and the formal runs only.
   * - A third scrub that arrives while two are pending is dropped.
     - The data array controller keeps two pending scrubs. A third is logged (bit 15 of the
       error info) and not written back, so its corrected data is lost from the array until
       the line is written again. The corrected beat still reached its reader.
   * - ``isl_tag_pipe.v`` and ``isl_slice_fe.v`` are longer than the house limit of about
       600 lines of logic.
     - They were not split yet. The split moves code only and changes no behaviour.
   * - The equivalence of planted fault M30 is shown to a depth of 6 cycles only.
     - Induction on the writeback unit miter did not close without extra invariants, so the
       check is bounded. The argument that the state of both copies is equal from the first
       edge after reset on is written beside the check.
   * - The message model has one home.
     - The barrier between slices before the range recall (R2-1) is checked by the separate
       two-slice range model instead.
