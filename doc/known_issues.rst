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

   * - The full-size synthesis estimate misses 1739 ps by 21 ps.
     - ``make synth`` (1,319,363 cells, 290,441 register bits) estimated the layout 1.2%
       short on the path from the front-end request queue's read pointer into the wait
       buffer's replay choice, within the 3% by which the estimate and a layout differ. The
       run before, on older RTL, missed by 26 ps on the same path. The layout of one slice
       of the same RTL (``make pnr``) meets setup at the slow corner with 34.8 ps to spare,
       so the miss is of the estimate only. A whole-block layout was not run.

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
   * - The seven error tests that write through the RAM probes do not run under Verilator.
     - The probes do not find every line there, so ``dv/coverage/left_out.txt`` leaves these
       tests out of the coverage run. The same tests pass in the simulator.
   * - Gate-level runs (``make gls``) are outside CI and run one testbench on each netlist.
     - The slice netlist runs ``tb_isl_slice`` without its DR8 case, which flips a bit inside
       the RTL data array, and the full-size netlist runs ``top_req_types`` only. No run
       takes timing from the cells.
   * - CI takes about half an hour, and one run went past it.
     - Two runs of ``.ci/run`` on a clean clone took 29 and 34 minutes here. ``make coverage``
       alone took about 15 minutes, because every testbench is built a second time under
       Verilator and the build of the top-level testbench takes most of that time.
   * - Uncorrectable errors under random traffic go only into lines that no core holds and
       that are never evicted (``top_err_uncorr_random``).
     - The reference model does not follow poison through a store over a poisoned line or
       through the silent drop of a clean poisoned victim, so such lines would give false
       failures. Directed tests cover the eviction of dirty poisoned lines.
   * - A clear that meets an event, ``ERR_CORR_COUNT`` saturation and the timing of slice
       events are checked in ``tb_isl_cfg`` only.
     - Slice events are timed from the cycle they happen in the slice, which no port shows,
       so their two cycles are checked at the configuration block's inputs. Crossbar events
       are timed from the ports, which ``top_err_proto_timing`` checks. A protocol event
       held one cycle beside a parity event is not tested.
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
   * - A window wake that meets a park is caught twice.
     - The tag pipeline turns a park for a window into a replay when the window controller's
       wake came while the op was in the pipeline, and the wait buffer also wakes a slot
       parked for a window if such a wake came in the four cycles before. Both cover the same
       cycles, so the wait buffer's copy is redundant logic. It was left in place to keep the
       tested and laid-out RTL unchanged.
   * - The message model has one home.
     - The barrier between slices before the range recall (R2-1) is checked by the separate
       two-slice range model instead.
   * - The two-slice range model takes about 200 seconds on a loaded machine.
     - That is inside the five-minute limit of the protocol models, but by a small margin.
