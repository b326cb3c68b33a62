Known issues
============

Each entry is a missing feature, a missed target, a failing test or a known weakness, with
its reason. A missed figure named here is listed in ``dv/known_failures.txt`` beside its test,
so that figure is reported but does not fail the run, and any other failure of the test does.
The same file lists
the planted faults that still survive (``mutant:ID``), which ``make mutants`` reports as
``KNOWN``.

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
   * - Fill bandwidth is 0.948 beats per cycle per slice against one with the eight streams in
       staggered sets, and 0.917 with the streams in neighbouring sets (``top_fill_bw``,
       ``make test``, full size, 60-cycle memory, every read a miss, see the Verification
       document, section Fill bandwidth measurement). Both figures are listed in
       ``dv/known_failures.txt``.
     - An MSHR now turns over in 64 cycles at best (AR from P5, freed as its last beat enters
       the R register), which is exactly what 32 MSHRs need, so nothing is left for delays.
       Each line also takes two pipeline slots, so one beat per cycle needs every slot. In a
       5,000-cycle window, measured on one slice of 256 sets, about 3% of slots stay empty
       while the MSHR gate waits for an MSHR to come due, and the average turnover is about
       66 cycles: 63.4 to the free, because
       reads made ready together meet on R, and 2.6 from the free to the next allocation,
       because the read that refills an MSHR and the install of the fill before it want the
       same slots. In about 1.5% of cycles an MSHR is free but no read waits anywhere in the
       slice, because every core has all 16 of its transactions open. A timing-only trial
       that freed each MSHR at its first beat measured 0.977 there. One beat per cycle needs
       more MSHRs or a second pipeline slot for installs. Why the neighbouring-set case is
       lower was not looked into.
   * - Property 7 (a reply to every request within a stated depth) is not met, and no
       block-level proof of it runs.
     - The block gives no reply bound. Requests to different lines are served in any order, so
       a request can be passed by later ones. At the proof size with four core ports, two of
       them driven, L2s answering snoops in the next cycle and memory within four cycles,
       ``top_bound_cases`` took 35 cycles for a ReadUnique of a line the other core holds M,
       ``top_bound_serial`` 35 cycles over 1,252 requests sent one at a time after 16 idle
       cycles, and ``top_bound_random`` (two requests per core, no stash writes) 124 cycles,
       for a ReadShared passed by two later requests. Longer runs reached 151 cycles. A
       bounded search from the idle preloaded block, with one request in its first 8 cycles,
       found a reply of 36 cycles or more at depth 37, which was not analysed, and took about
       49 minutes of CPU, beyond what CI can give. The block-level job of property 7 was taken
       out, because at a depth that CI can reach it could not see a late reply.

Failing tests
-------------

One test misses a target figure, ``top_fill_bw``. It is listed in ``dv/known_failures.txt``
for its two missed figures only, and every other check of it passes.

Weaknesses and gaps in verification
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The range CLEAN case of ``top_pf_drops`` relies on the CLEAN outlasting the prefetch.
     - The prefetch arrives tens of cycles after START, and the CLEAN ran at least 240 cycles
       longer at 256 sets. The case checks ``MNT_STATUS.BUSY`` at the drop, so a short CLEAN
       fails the test.
   * - ``top_pf_drops`` takes the prefetch MSHR cap (8) and the writeback entry count from
       constants of the test.
     - The top-level test module is not given ``P_PF_MSHRS`` or ``P_WBS``, as for the
       bandwidth tests' ``BW_WBS``.
   * - ``top_pf_mnt_slow`` does not show a prefetch passing between the ops of a running
       walker.
     - On the RTL with the seven-cycle drop hold, the slowed slice dropped every prefetch in
       the test despite gaps of up to 3,855 cycles between its writes, and the test failed only
       on the slices that finished their scans before DONE. The gap case rests on
       ``tb_isl_slice_fe`` and ``tb_isl_maint``, which fail on a copy with the hold put back.
   * - ``top_pf_mnt_slow`` passes only while its slowed slice outlasts the readers.
     - Its B and snoop delays leave about 2,400 cycles between the readers stopping and DONE
       at 256 sets. It was run on seeds 134 and 135 only.
   * - Prefetches issued into a slice's tag pipeline up to the second cycle after the START
       write still fill, and a range operation skips a line whose fill is pending.
     - Up to ``min(P_PF_MSHRS, P_MSHRS)`` prefetched lines per slice can therefore be present
       after a range operation's DONE. The Interface specification states this.
   * - During a range operation, a slice whose walker finished early keeps dropping its
       prefetches until DONE.
     - Every slice is busy from the START write to DONE, so that no prefetch is served before
       software can read DONE. A long operation in one slice costs the other slices their
       prefetches meanwhile.
   * - DONE of a range CLEAN or INVALIDATE does not wait for the memory writes that the
       operation started, and the block gives software no signal when their B responses are in.
     - A slice issues no AW while ``P_WATS`` of its writes await B. With B answered 2,500 to
       4,000 cycles late, 8 of 128 dirty lines of the slowed slice at full size, and 11 or 12
       at 256 sets, had no AW at DONE, and the first came about 1,000 cycles after it. The
       Interface specification, section Maintenance, states this. An agent that reads memory
       directly must learn from the memory system when the writes are done.
   * - No test opens a window or runs a maintenance range whose base page is above its limit
       page, and the L2 model fails on a range snoop with ``snp_addr`` above ``snp_limit``.
     - The Interface specification says such a window or range covers no line. The model's
       check is older than that rule.
   * - Several rules of the Interface specification have no top-level test: a COMMIT that
       moves a window in the same write that enables or disables it, the pinned age after a
       stash that rewrites a pinned line in place, and RECALL's DONE before its snoops are
       answered.
     - The tests of range operations wait for quiet after DONE, and no test orders pinned
       victims after an in-place rewrite.
   * - The end-of-test check ``PF_ISSUED = PF_DROPPED + PF_READS`` catches a counter clear
       under traffic only when a prefetch happens to be in flight at the clear.
     - Over 28 seeds of ``top_pf_rate_256_dirty`` with its old clear, 4 had prefetches in flight
       and failed. Nothing makes a test check for a quiet point before it clears the counters.
   * - The floor of ``top_reconf_stress`` on commits accepted under traffic (200) depends on
       the seed. Seed 17 accepted only 132 under ``make regress`` on the release 1.0 RTL.
     - The floor checks the stimulus, not the block, and every data, order and ownership check
       of that run passed. On the release 1.1 RTL, whose random traffic includes hinted
       stashes, all 20 seeds pass with 261 to 455. Why seed 17 met more refusals on the
       release 1.0 RTL (28 for BUSY) was not looked into.
   * - Seven planted faults (M43, M78, M91, M92, M93, M98, M107) are proved equivalent
       on the module that holds the register alone, with some outputs compared only under
       the valid that qualifies them.
     - That the units around each module read those outputs only under their valids is not
       proved. For M78 the front end copies queue-head fields into ops of other kinds whatever
       the head's valid, so the row is equivalent at the ports only if the tag pipeline ignores
       those fields there. See the Verification document, section Planted faults.
   * - Block-level formal runs are bounded only (depth 16 to 18 cycles after the preload) and
       start from four points of one preload script.
     - Search time about triples per cycle beyond about 16 cycles. The preload puts owned,
       shared and pinned lines and an OPEN window in the cache so that snoops are reached
       within the depth, and three jobs start inside the window transitions that its last
       COMMIT begins. Window states are therefore checked only along the orders of events
       that the script takes before each start point. No search covers a whole window
       opening, which takes 23 cycles from the barrier go. No reset is applied after the
       preload and no array error is injected. See the Verification document.
   * - The block-level formal runs reach a granted pull only through the preload of
       ``isl_llc_p124``, and the jobs of property 3 reach none.
     - An offer made inside the search needs about 30 cycles from the stash's AW to the last
       beat of its pull, beyond every depth. ``isl_llc_p124`` starts with core 0's pull
       outstanding and an offer at core 1, so properties 1 and 2 are checked for pulls of lines
       outside the windows. A pull granted RO or meeting a window transition, a snoop of the
       pulled line itself (which needs a stale presence bit), offer answers later than the next
       cycle, an accept with an ID in use and answers that name no entry are checked in
       simulation only.
   * - Property 2, and the half of property 1 that forbids an E grant beside another grant,
       have no unbounded proof.
     - The unit proofs cover properties 4, 5, 6, the exclusive-owner half of 1 and parts of 3.
       The others rest on the bounded block runs and on simulation.
   * - The contracts behind the unit proofs of properties 4, 1 and 3 (MSHR allocation,
       install, range snoop) are checked only in simulation.
     - They are asserted in every top-level test. The tag pipeline's lookup and hazard logic
       behind property 4 is not proved.
   * - Few top-level allocations meet a commit between their generation read and their
       allocation.
     - The allocation checker saw 20 such allocations in 81,360 over the tests that existed
       before ``top_reconf_stress``, which places commits while fills are in flight on
       purpose.
   * - ``top_reconf_stress`` keeps way 15 out of every mask and pinned set, and sends every
       request and stash of a line with one partition.
     - The occupancy check reads every line through the always-empty way 15, so that a miss
       installs nothing. The specification does not say whether a hit from another partition
       moves a line to it.
   * - No random hinted stash meets a read-only window, so no random pull is granted
       ``GNT_RO`` and no random hinted line is refused.
     - The windows of ``top_win_random`` cover pages of the core lines, and the packet engine
       stashes only into a pool outside them, because a stash into an open window must be
       answered SLVERR and the random stashes expect OKAY. ``top_l2s_window`` covers offers
       and pulls meeting a window opening.
   * - Hinted stashes that name a missing core run only in ``top_random_c4`` (four cores,
       10,000 cycles) and ``top_l2s_hint_cores``.
     - ``s_awuser`` names eight cores, so only a build with fewer cores can name a missing one.
   * - ``top_err_uncorr_random`` puts errors only into lines with no traffic at the ports for
       50 cycles.
     - A line being written while its error is injected would let a memory write carry
       either version, which the model cannot tell apart.
   * - The ring tests run at 256 sets per slice with two pinned ways, as ``top_stash_rate``
       does, not at the full 2,048 sets.
     - Four laps at full size would take 65,536 stashes and a RECALL and CLEAN of all 8 MiB
       per test. The ring covers every set of every slice at the smaller size.
   * - The hinted ring tests (``top_l2s_ring_fits``, ``top_l2s_ring_large``) meet their
       targets only with L2 models that answer every snoop and offer within 4 cycles and
       return its SNP credit with the answer, which is the condition of the Performance
       table.
     - The earlier figures were taken with SNP credits returned 1 to 7 cycles after the
       snoop and line snoop answers queued behind CompAcks. With that timing the ring that
       fits answered B within 34 cycles (22.4 on average) against 30, and the larger ring
       skipped 3 of 16,384 offers, because an offer that waits for a second SNP credit holds
       its offer entry longer. Both rings now give B within 27 and 15 cycles with no offer
       skipped.
   * - The reference model checks at B that every core that held a tracked copy of a line
       when a full-line stash was offered has lost it. A copy granted between the AW and the
       write of the line is checked only by later loads and reads.
     - The model keeps the state of each copy but not its data.
   * - A full-line stash over a line that a core holds modified, whose returned data must be
       discarded, is tested only by the six directed cases of ``top_stash_recall``, not at
       the full stash rate.
     - The ring tests read every line with ReadShared, so their holders are clean.
   * - No top-level test is known to make a slice count an error event behind a held one
       (``sl_err_more`` above zero).
     - That path is checked by ``tb_isl_slice_err`` and ``tb_isl_cfg`` only.
   * - A protocol event that the tag pipeline holds beside a parity event is not merged with
       the stray messages that the snoop engine and the offer table found in its slice edge
       cycle, so a higher core can be logged ahead of it. Every message is still counted.
     - The held event reaches the slice error merge one cycle late and meets the events of
       the next slice edge cycle. Only ``tb_isl_tag_pipe`` places a CompAck beside a parity
       error.
   * - The read throughput during a window opening (``top_perf_window``, 82% of steady)
       depends on how the L2 models pace the WriteBacks of a range recall.
     - The L2 models let recall WriteBacks take at most half of a core's transaction IDs and
       every other request slot. With no such limit the test measured 52% (one window line
       in four modified) and 68% (one in eight), because each WriteBack takes two pipeline
       slots and the slice is then about 95% busy during the recall. The opening itself took
       9,384 cycles against 10,000, so the margin is 6%.
   * - A CI run on two cores leaves about 15 minutes of its 100 to later work.
     - A run on a clean clone with an empty HOME under ``taskset -c 0,1``, with other work on
       the machine's other cores, took 5,072 s (85 minutes) and counted 369 passed and none
       failed: lint 54 s, elaboration 3 s, ``make test-uncovered`` 168 s, the planted faults
       1,430 s, the unit proofs 748 s and ``make formal-ci`` 2,504 s in one lane, and the
       top-level build (2,505 s) and ``make coverage`` (2,564 s) in the other. An earlier run
       with the same steps took 4,146 s. Every further test, planted fault or proof eats into
       the margin.
   * - Earlier CI times on two cores.
     - Both runs were on a clean clone with an empty HOME under ``taskset -c 0,1``, with
       nothing else on those two cores. On the release 1.1 follow-up RTL, after the changes
       to the coverage build, a run took 2,641 s (44 minutes, 297 passed and none failed):
       lint 43 s, elaboration 2 s, ``make test-uncovered`` 56 s, the planted faults 817 s,
       the wait for the top-level coverage build 884 s (the build took 1,798 s beside the
       steps before it), the coverage step 499 s, the unit proofs 11 s and the two block-level
       formal jobs 329 s. On the release 1.2 RTL a run took 3,689 s (325 passed and none
       failed): lint 51 s, elaboration 1 s, ``make test-uncovered`` 62 s, the planted faults
       872 s, the wait 1,388 s (the build took 2,374 s), the coverage step 905 s, the unit
       proofs 33 s and the formal jobs 377 s, with other work on the machine's other cores.
       The model of the top-level coverage build is compiled at ``-O1`` except its test
       program, which stays at ``-O0``. Each test is simulated once per run, in the coverage
       build or, where that build cannot run it, in the simulator. The four window jobs would
       need about 14 more minutes on two cores. Every further test, planted fault or proof in
       CI eats into the margin.
   * - The accuracy of bandwidth limits is measured with a memory that answers each read in
       20 to 40 cycles, not with the testbench's usual 20 to 80.
     - With the usual memory, four cores of one partition missing on every read moved 452
       beats per 1,024 cycles per slice with clean victims and no limit, below the 480 that
       RATE 384 needs to be the figure measured (1.25 times RATE). The figures of the faster
       memory are in the Verification document.
   * - The isolation test with the usual memory shows little of a limit's effect on
       partition A's first-beat latency.
     - A's 99th percentile is 90 cycles with B idle, 90 with B limited to RATE 128 and 96 with
       B unlimited (``top_bw_isolation``, ``make test``), so the 15% target would be met with
       no limit. The effect shows in A's hits, 16, 20 and 33 cycles at the 99th percentile in
       the same three runs. With the memory models sharing one service rate
       (``top_bw_isolation_shared``) the figures are 55, 63 and 100 cycles, so the limit is
       what keeps A within its target there.
   * - At full size ``top_bw_isolation_shared`` meets its isolation figure by a quarter of a
       cycle (63 cycles against 63.25, ``make test``).
     - The bound, 15% above the 55 cycles of A alone, leaves no whole cycle of margin, so a
       change that moves the timing of A's misses by one cycle can miss it. The coverage build at 256
       sets runs the same test in CI.
   * - ``top_pf_load`` and ``top_pf_load_small`` count the prefetch MSHRs of a slice at its
       memory port.
     - A prefetch MSHR is seen there from its AR to its last R beat, so the count can only be
       lower than the number open in the slice. The cap itself is asserted inside the slice
       in every test.
   * - ``isl_pf_unit`` is not proved at the full 34-bit line address.
     - Its proofs run at ``P_PA=16``, because k-induction at the full width did not finish in
       about 25 minutes.
   * - ``top_pf_ring_stash`` leaves out the snoop, memory-write and holder checks of
       ``top_stash_ring_large``.
     - A stash over a prefetch fill lands in the way chosen for the prefetch.
   * - The concurrent twins of property 7 (``p7_reply_bound`` and ``p7_pull_bound``, a
       2,000-cycle hang bound) are stopped in the random and reconfiguration tests while a
       bandwidth limit is enabled.
     - A read held by a limit can wait longer than that. The tests stop the twins before they
       write an enabled limit, dropping the attempts in flight, and start them again once
       every limit is disabled and adopted and ``BW_HELD`` reads 0, at the latest before the
       drain.
   * - The lower bound of a bandwidth level is proved on the regulator only under the
       assumption that the debiting beats since the level was last at one beat or more total
       at most ``D``.
     - That total is bounded by the requests the cores can have outstanding, which the
       regulator cannot see. The bound checker asserts the level's bounds in every test that
       binds it. ``tb_isl_bw_reg`` drives a debt of 578.75 beats at full size, where ``D`` is
       592, and of 141.7 at the proof size, where ``D`` is 148, and checks its repayment
       against the model's cycle count.
   * - The charge fields of a pull whose line missed are checked at full size only
       (``tb_isl_slice``), and ``tb_isl_slice_fe`` does not check the pull flag that rides in
       the payload's stash pin bit.
     - At the proof size the slice testbench shares its sets, and its pull hit. The pull
       flag is checked end to end by the charges of ``tb_isl_slice`` and by ``top_bw_stash``.
   * - In CI, the top-level tests run at 256 sets per slice, not at the full 2,048, except
       ``top_pf_load``.
     - CI runs each of them once, in the coverage build, which builds the top-level testbench
       at 256 sets. ``top_pf_load`` sets ``P_SETS=2048`` and runs in ``make test-uncovered``
       instead, because its target is stated at full size. The full size runs in
       ``make test``, which every figure of the README comes from, and in ``make synth``.
   * - In CI, the tests of the coverage build are not checked for unknown values.
     - Verilator has two states only, so ``$isunknown`` assertions and the check of known
       control outputs after reset cannot fail there. ``make test`` runs every test in the
       simulator, where the testbench's signals have four states, and ``make gls`` runs the
       netlists from unknown state.
   * - Gate-level runs (``make gls``) are outside CI and run one testbench on each netlist.
     - The slice netlist runs ``tb_isl_slice`` without its DR8 case, which flips a bit inside
       the RTL data array, and the full-size netlist runs ``top_req_types`` only. No run
       takes timing from the cells.
   * - A clear that meets an event, ``ERR_CORR_COUNT`` saturation and the timing of slice
       events are checked in ``tb_isl_cfg`` only.
     - Slice events are timed from the cycle they happen in the slice, which no port shows,
       so their two cycles are checked at the configuration block's inputs. Crossbar events
       are timed from the ports, which ``top_err_proto_timing`` checks. A protocol event
       held one cycle beside a parity event is not tested.
   * - Register field widths at sizes other than full size are not tested, and some INFO
       fields are not checked (UNCORR bits 15, 14 to 12 and 11 to 8, MEM_READ bits 7 and 6).
     - ``top_registers`` runs at full size only.
   * - ``top_mnt_dirty_set`` cannot show from the ports that every writeback entry was in use.
     - It keeps memory writes slow so that core evictions hold the entries, and checks that
       the range INVALIDATE finishes with nothing lost.
   * - ``top_fill_bw`` runs with a memory that returns the two beats of a burst back to back.
     - The sizing of 32 MSHRs assumes it. With beats of different reads interleaved and ready
       reads served in random order, the figures at full size were 0.940 and 0.917 beats per
       cycle.
   * - Only the three reply-time tests (``top_bound_cases``, ``top_bound_serial`` and
       ``top_bound_random``) run the top-level testbench at the proof size, and they build it
       with four core ports in place of two, two of them driven.
     - The other tests name more cores and generate addresses that alias at 16 address bits,
       so the two-core proof-size build is checked by lint, elaboration, the unit tests and
       the formal runs only.
   * - The line-by-line match of offers in the random tests has met no skipped offer and no
       refused hinted stash.
     - Every run of ``top_random``, ``top_random_small``, ``top_random_hot``,
       ``top_win_random``, ``top_reconf_stress`` and ``top_random_c4`` read ``L2S_SKIPPED`` 0,
       and none answered a hinted stash SLVERR, so the writes left without an offer were
       checked only at zero. Skipped offers are checked by ``top_l2s_table_full``.
   * - An accept with an ID that the core already has open (``top_l2s_proto``) is tested only
       with the pull served before the open request's response.
     - The L2 model gives the first response on the doubly used ID to the pull, which holds
       when memory keeps the open read's fill back, as the test does. The Interface
       specification leaves the order of the two responses to the block.
   * - The L2 stash counters are not tested at the top level for saturation or for an event
       in the cycle of a clearing write.
     - Saturation needs 2\ :sup:`32` offers. An offer in the cycle of the write cannot be
       placed from the ports, so both rest on ``tb_isl_cfg``.
   * - The pipeline model leaves out training, streams and DISTANCE, more than one prefetch
       queue entry or prefetch MSHR, pinned ways, the LLC dirty bit, the window, hold and
       sweep drops, fill errors and the prefetch counters.
     - They are left to simulation and, for the streams, to ``isl_pf_unit``. See the
       Verification document, section Pipeline model.
   * - The message model has one home.
     - The barrier between slices before the range recall (R2-1) is checked by the separate
       two-slice range model instead.
   * - The protocol models take up to 97 s a run on two threads at a load average of about
       11 (``make model``, 15 minutes for all 21 runs).
     - That is inside the five-minute limit of the protocol models. To stay there, the
       pipeline model runs partial stashes at 3 requests only, and the message model runs
       stashes with commits and fill DECERR at 3 requests only. Its L2 stash runs have one
       way and 3 requests, and the window run stashes only the line in the window.
