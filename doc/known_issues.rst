Known issues
============

Each entry is a missing feature, a missed target, a failing test or a known weakness, with
its reason. A test named here runs in ``make test`` and is listed in
``dv/known_failures.txt``, so it is reported but does not fail the run.

Missing features
----------------

None. Every unit of the specification is built and runs at the top level.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Fill bandwidth is 0.97 beats per cycle per slice against one (``top_fill_bw``,
       ``make test``, one slice, 60-cycle memory, every read a miss). The test checks 0.99.
     - An MSHR now turns over in 64 cycles at best (AR from P5, freed as its last beat enters
       the R register), which is exactly what 32 MSHRs need, so nothing is left for delays.
       Each line also takes two pipeline slots, so one beat per cycle needs every slot. In a
       5,000-cycle window about 3% of slots stay empty while the MSHR gate waits for an MSHR
       to come due, and the average turnover is about 66 cycles: 63.4 to the free, because
       reads made ready together meet on R, and 2.6 from the free to the next allocation,
       because the read that refills an MSHR and the install of the fill before it want the
       same slots. In about 1.5% of cycles an MSHR is free but no read waits anywhere in the
       slice, because every core has all 16 of its transactions open. A timing-only trial
       that freed each MSHR at its first beat measured 0.977. One beat per cycle needs more
       MSHRs or a second pipeline slot for installs.

   * - The slice layout does not include the last change to three slice files.
     - ``make pnr`` of one slice at the layout size, with hold repaired to a 20 ps margin,
       routed all 357,735 signal nets with no router DRC violation, met setup and hold at
       both corners (figures in the README) and was proved equal to its RTL. That RTL lacks
       the last change to ``isl_tag_choose.v``, ``isl_grant_tab.v`` and ``isl_snoop.v`` (a
       protocol event held one cycle beside a parity event, and one INFO layout for protocol
       events), which adds one register and changes which bits a log field takes. The run
       before it, without the margin, missed BC hold by 6.3 ps at a tag RAM write-data pin.
   * - The full-size synthesis estimate misses 1739 ps by 26 ps.
     - ``make synth`` (1.26 million cells, 280,786 register bits) estimated the layout 1.5%
       short on the path from the front-end request FIFO read pointer into the wait-buffer
       slot state, within the 3% by which the estimate and a layout differ. It took the RTL
       before the window, maintenance, front-end and MSHR changes of this release, and was
       not run again on the final RTL for lack of time. The layout of one slice of the final
       RTL meets the clock, so the miss is of the estimate only.

Weaknesses and gaps in verification
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The read throughput during a window opening (``top_perf_window``, 82% of steady)
       depends on how the L2 models pace the WriteBacks of a range recall.
     - The L2 models let recall WriteBacks take at most half of a core's transaction IDs and
       every other request slot. With no such limit the test measured 52% (one window line
       in four modified) and 68% (one in eight), because each WriteBack takes two pipeline
       slots and the slice is then about 95% busy during the recall. The opening itself took
       9,384 cycles against 10,000, so the margin is 6%.
   * - Formal proofs are bounded only (depth 19 to 30 cycles after the reset walk).
     - Induction did not finish on the block. The depths reach the first fills but no
       snoop, so snoop races are left to simulation. See the Verification document.
   * - CI runs two of the seven formal proofs.
     - The seven take about 66 minutes of one core, so CI runs ``isl_llc_p2`` and
       ``isl_llc_p4``, and the rest run with ``make formal``.
   * - The concurrent twin of property 3 (no RO grant) holds only until a window is first
       enabled.
     - An RO fill may finish after its window has closed, so the twin that the top-level
       testbench runs stops checking once a window has been enabled, which matches the
       proof, whose setting never enables one.
   * - ``top_r2_crit_block``, ``tb_isl_data_ctl`` (both seeds) and ``tb_isl_slice_fe`` fail
       under Verilator only, so ``make coverage`` does not count them (``coverage:`` lines in
       ``dv/known_failures.txt``).
     - The cause is not found. The window tests failed the same way until the window
       controller checker stopped using ``$past`` inside a generate loop, where Verilator
       read another copy's value, and other checkers still use it there.
   * - One of the 72 cover points (poison on WDAT, ``c_wdat_poison``) is not hit in the
       coverage run (``coverage_cover_points``).
     - Only the error tests of ``dv/coverage/left_out.txt`` send poisoned write data.
   * - The six error tests that write through the RAM probes do not run under Verilator.
     - The probes find no line there, so ``dv/coverage/left_out.txt`` leaves these tests out
       of the coverage run.
   * - Coverage takes 20 to 26 minutes on two cores, so CI runs for longer than half an hour.
     - Each testbench is built once with coverage and every top-level test runs at 256 sets,
       and the build of the top-level testbench alone takes most of that time.
   * - Some error timing and limits are not checked from the ports.
     - No test checks that ``ERR_STATUS`` and ``irq`` follow an event by the stated cycles,
       that an event in the same cycle as a clear wins, or that ``ERR_CORR_COUNT``
       saturates, and uncorrectable errors are injected only in directed tests.
   * - ``top_win_random`` makes about 11 configuration changes in 40,000 cycles.
     - Each window opening under traffic takes about 9,000 cycles, so the live
       reconfiguration test sees few commits per run.
   * - ``top_mnt_dirty_set`` cannot show from the ports that every writeback entry was in use.
     - It keeps memory writes slow so that core evictions hold the entries, and checks that
       the range INVALIDATE finishes with nothing lost.
   * - ``top_fill_bw`` runs with a memory that returns the two beats of a burst back to back.
     - The sizing of 32 MSHRs assumes it. With beats of different reads interleaved the
       figure was 0.957 beats per cycle.
   * - The top-level testbench does not run at the proof size.
     - Its address generation aliases at 16 address bits, so the proof-size build is checked
       by lint, elaboration, the unit tests and the formal runs only.
   * - A third scrub that arrives while two are pending is dropped.
     - The data array controller keeps two pending scrubs. A third is logged (bit 15 of the
       error info) and not written back, so its corrected data is lost from the array until
       the line is written again. The corrected beat still reached its reader.
   * - The message model has one home.
     - The barrier between slices before the range recall (R2-1) is checked by the separate
       two-slice range model instead.
   * - The two-slice range model takes about 200 seconds on a loaded machine.
     - That is inside the five-minute limit of the protocol models, but by a small margin.
