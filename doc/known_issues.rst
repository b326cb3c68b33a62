Known issues
============

Each entry is a missing feature, a missed target or a failing test, with the reason.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Read-only windows are not built.
     - Every slice reports CLOSED and a COMMIT that would enable a window is refused with
       ``pslverr``. The window outcomes, the opening barrier between slices (R2-1) and the
       range snoops are specified but not implemented, so ``top_window`` fails.
   * - The maintenance engine is not built.
     - ``MNT_CTRL`` with START answers ``pslverr``. Range and set-way CLEAN, RECALL and
       INVALIDATE are unavailable, DR7 has no test, and a way whose tag failed parity cannot
       be reclaimed.
   * - Fill bandwidth misses its target.
     - ``top_fill_bw`` measures about 0.90 beats per cycle against one with a 60-cycle
       memory, because an MSHR lives about 68 cycles from allocation to reuse, so 32 MSHRs
       carry at most 0.94.
   * - Tests that need a missing feature fail.
     - ``top_window``, ``top_window_drain`` and ``top_final_clean`` need windows or the
       maintenance engine.
   * - Some directed tests are not written.
     - ``top_window_two_slices``, a fully dirty set under a range operation (DR7), top-level
       cases of DR1 and DR8, and a parity injection test for R2-4.
   * - The protocol models are bounded.
     - Each run limits the number of requests (four or five) and switches some features off
       to end within five minutes, so longer sequences are checked only by simulation.
