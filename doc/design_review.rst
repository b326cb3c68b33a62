Design review
=============

The architecture was reviewed before design work by engineers who had no part in it. Each
fault they showed with a concrete case is listed below with the fix made to the
architecture and the test or run that covers it. A second reading of the architecture
found six more cases (R2-1 to R2-6), which were settled in the specification. Tests are named
as in the simulation test lists, model runs as in the Verification document (section Protocol
models), assertions by their label in the bound checkers, and the synthesis and layout runs by
their make target.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A partial stash miss opens an MSHR and a core ReadShared merges into it. The core
       gets memory's old bytes while the merged line is installed, so it keeps a stale copy.
       The same merge into a ReadUnique MSHR answers with S or gives two writers.
     - data corruption
     - Only an MSHR opened by a core ReadShared takes secondaries, and only ReadShared ones
       before its first beat. Everything else waits and replays as a hit. A partial stash
       miss is acknowledged at install.
     - ``top_err_dr1``, ``top_stash_vs_miss``, ``tb_isl_slice`` (DR1 case), ``msg_stash`` model
       run
   * - DR2
     - A full-line stash miss evicts the oldest pinned line, which is dirty, and writes the
       new line over it in one pass, so the old packet never reaches memory.
     - data corruption
     - A stash miss with a dirty or owned victim takes a writeback entry and reads the
       victim out before writing.
     - ``top_pinned_overwrite``, ``tb_isl_slice`` (DR2 case)
   * - DR3
     - A snoop entry completes at the last acknowledgment, before the snoop data beats, so
       old data is served and the late beats land in a freed entry.
     - data corruption
     - An entry completes only when every acknowledgment and every announced data beat are
       in. The beats may also come first (model counterexample 1).
     - ``top_snoop_data_late``, ``top_snoop_data_early``, ``tb_isl_slice`` (DR3 case),
       ``a_complete_data`` in the snoop entry checker, ``msg_core`` model run
   * - DR4
     - Two slices' critical beats for one core arrive in one cycle. One misses the 3-cycle
       bound and, with no backpressure on the fill path, is dropped.
     - missed target, lost beat
     - RDAT is arbitrated per core with critical beats first. A two-beat fill skid per slice
       lowers RREADY. The bound is stated for at most two colliding beats.
     - ``top_crit_collide``
   * - DR5
     - A CleanUnique whose copy was lost is answered with E and two data beats, which the L2
       never reserved room for.
     - protocol violation
     - L2 rule: a CleanUnique reserves a full line and accepts E with data.
     - ``top_two_upgrades``, ``msg_core`` model run
   * - DR6
     - A ReadUnique miss in a window's range is in flight when the window starts opening.
       The range recall finds no copy, the fill then grants E, and after OPEN the core
       writes while others read stale RO data.
     - data corruption
     - OPENING waits for every MSHR, snoop entry and tracked grant in the range opened before
       it to close with CompAck before the range recall.
     - ``top_window_drain``, ``top_win_open_busy``, ``top_window``, ``msg_window`` model run,
       and ``msg_no_drain``, which shows the failure without the wait
   * - DR7
     - A range CLEAN of a set with more dirty lines than writeback entries is replayed
       forever.
     - deadlock
     - One scan op per set, then one action op per line, each needing at most one writeback
       and one snoop entry, with entries kept for maintenance.
     - ``top_mnt_dirty_set`` (range INVALIDATE of a set with every way dirty under load),
       ``top_final_clean``
   * - DR8
     - A corrected read queues a scrub of the old line. A newer write reaches the array
       first and the scrub then writes the old data over it.
     - data corruption
     - A pending scrub keeps its line busy until written, and a scrub that finds a newer
       write to its set and way is dropped.
     - ``top_err_dr8``, ``tb_isl_slice`` (DR8 case)
   * - DR9
     - DECERR on the second fill beat after the critical beat was sent with a grant. The line
       is not installed, so the grant is untracked and a second writer can appear.
     - protocol violation
     - DECERR after the first beat is handled like SLVERR (poison, install, log).
     - ``top_fill_errors``
   * - DR10
     - Writeback entries held until B cap the stash port near 31 GB/s when every stash evicts
       a dirty pinned line, and push B past 20 cycles.
     - missed target
     - Entry data is freed at its last W beat. The address waits in a 40-entry write-address
       table until B, and reads of it wait for B.
     - ``top_stash_rate``, ``top_perf_stash``
   * - DR11
     - 32 MSHRs held until install carry only 30 bytes per cycle.
     - missed target
     - The MSHR is freed at the last R beat into a four-entry install buffer.
     - ``top_fill_bw`` (a known failure, see the Known issues document)
   * - DR12
     - The critical beat path counted as R register, steer, slice to crossbar and output
       register is 4 cycles.
     - missed target
     - Steer by RID and cross the crossbar in one cycle after the R register.
     - ``top_crit_collide``
   * - DR13
     - After the range recall every first ReadShared of a line still recalls eight cores one
       line at a time, which caps window reads near 42% of steady throughput.
     - missed target
     - After the range recall is acknowledged, a ReadShared in the range clears presence and
       gets RO with no snoop.
     - ``top_win_stale``, ``top_perf_window``, ``msg_window`` model run
   * - DR14
     - Stage P3 held the victim choice, the resource grant and the new state, about 2.8 ns
       against 1739 ps.
     - timing
     - P3 was split into victim choice (P3) and allocation with new state (P4).
     - ``make synth`` (full size) and ``make pnr`` (one slice, both corners)
   * - R2-1
     - Slice 1 accepts a CleanUnique before it enters OPENING while slice 0 already
       broadcasts SnpRangeRecall. The L2 drops the range, then slice 1 grants E in it.
     - data corruption
     - No slice broadcasts SnpRangeRecall until every slice is in OPENING and has finished
       its wait, with the maintenance engine as the barrier.
     - ``top_window_two_slices``, ``range_base`` model run, and ``range_no_barrier``, which
       shows the failure without the barrier
   * - R2-2
     - A ReadShared merged into a fill in an open window leaves S copies, or an RO request
       merges into a tracked fill.
     - protocol violation
     - Each MSHR keeps its grant class. In OPENING and OPEN every target of a new fill gets
       RO, and a ReadShared that would get another class waits instead of merging.
     - ``top_win_close_merge``, ``msg_window`` model run
   * - R2-3
     - A miss is served from a writeback entry that never received data.
     - data corruption
     - Each writeback entry has a data-valid flag and forwards only when it is set. A
       back-invalidation that ends without data frees the entry and the miss issues its AR.
     - ``top_r2_victim_nodata``, ``top_bi_race``, ``msg_core`` and ``pipe_base`` model runs
   * - R2-4
     - A parity error leaves a request with no candidate way, so it waits forever, or a
       replacement parity error blocks the set.
     - deadlock
     - A replacement parity error reinitializes the set's replacement state and keeps the
       lines. When only ways with failed tags remain, the request gets an error response.
     - ``top_err_parity`` (tag, state and replacement parity, the only candidate way failed),
       ``top_mnt_parity``, ``tb_isl_tag_pipe`` (tag and replacement parity cases, including
       every candidate way failed)
   * - R2-5
     - A request parks after the release that would wake it has already passed.
     - deadlock
     - Every release of the op's line between its lookup and its park sets the wake flag, and
       the op replays at once. A miss parked on a busy way (``PK_WAY``) also gets the flag for
       a grant entry freed while it is in P2 to P5, because its grant lookup is registered in
       P1.
     - ``top_wake_race``, ``pipe_base`` model run, and ``pipe_no_wake``, which shows the
       failure without the flag. For a snoop entry that frees without a pipeline slot:
       ``tb_isl_tag_pipe`` (release in each of P2 to P5) and ``a_line_park_release_wake``.
       For ``PK_WAY``: ``tb_isl_tag_pipe`` (one-way partition
       CompAck race), ``top_reconf_one_way``, ``top_reconf_stress`` and
       ``a_way_park_grant_wake``
   * - R2-6
     - A waiting non-critical beat blocks another core's critical beat.
     - missed target
     - Each slice has separate critical and fill lanes. The 3-cycle bound holds when at most
       two critical beats for one core arrive in any two consecutive cycles.
     - ``top_r2_crit_block`` (the failing case, 2 cycles measured), ``top_crit_collide``

MSHR life
---------

Freeing an MSHR at its last beat, issuing the read from P5 and holding reads at P0 until an
MSHR is expected changed how fills use the slice, so the change was reviewed before its RTL
was written. The review worked the merge, stash, snoop, error and reuse cases through the
proposal cycle by cycle. The unit testbench found M6 later, and it was fixed the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The first beat of a fill returns with SLVERR and its last beat follows at once. The
       last beat copies the first-beat poison from the table in the cycle the first beat is
       taken, before the table has it, so the line is installed unpoisoned.
     - data corruption
     - The copy takes the poison of a first beat taken in the same cycle, as it does for
       DECERR.
     - ``tb_isl_mshr`` (first-beat errors with back-to-back beats, counted), ``top_fill_errors``
   * - M2
     - A core miss holds one of the four entries that keep stash bytes. Its last beat waits
       for the install buffer while a partial stash miss takes the freed entry. The take
       then reads the new stash bytes and kind from the table and merges them over the old
       line, and clears the new entry's merge flag.
     - data corruption
     - Everything the last beat needs after the free comes from its copy, and the take of a
       freed entry's last beat writes nothing in the table.
     - ``tb_isl_mshr`` (entries allocated again behind a held last beat, counted),
       ``a_tail_copy`` and ``a_early_free`` in the MSHR checker
   * - M3
     - 32 misses to different lines fill every MSHR. A read hit then waits at P0 until an
       MSHR is due, about 25 cycles, and every later request from its core waits behind it.
     - missed target
     - A read is held at P0 for at most eight cycles, then issues and parks for an MSHR if
       it misses.
     - ``tb_isl_slice_fe`` (hold of exactly eight cycles), ``top_perf_load``
   * - M4
     - A miss that parked for an MSHR wakes when an entry becomes due, replays a cycle
       later than a queued read would issue, and reaches P4 a cycle after the free.
     - missed target
     - Parked misses wake a cycle before the gate counts the entry as due.
     - ``tb_isl_slice_fe`` (wake model)
   * - M5
     - The 64-cycle turnover has no slack, and two pipeline slots per line leave none for
       anything else. The fill bandwidth test also let cores read each other's lines, so
       about 2% of its reads hit and took slots.
     - missed target
     - Every core reads its own lines in ``top_fill_bw``. The figure is reported with the
       slot budget in Known issues.
     - ``top_fill_bw``
   * - M6
     - An MSHR is allocated again while the last beat of its old fill waits in the R
       register, and a ReadShared merges into the new fill. The merge is also applied to
       the waiting beat, which then goes to the new requester and installs the old line
       with its target.
     - data corruption
     - A merge is applied only to a first beat in the R register.
     - ``tb_isl_mshr``

Later findings
--------------

Two faults were found by tests and reviews after the design was built. Both change the
behaviour at the ports, so each is listed here with its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A one-way partition has two misses to one set. The second parks for a busy way, and
       the CompAck that frees the way's grant entry arrives while its replay is in P2. The
       grant lookup was registered in P1, so the free was seen by nothing and the miss was
       never answered.
     - deadlock
     - A grant entry freed while a miss is in P2 also sets its wake flag (see R2-5).
     - ``tb_isl_tag_pipe``, ``top_reconf_one_way``, ``top_reconf_stress``,
       ``a_way_park_grant_wake``
   * - L2
     - A unit of a slice reports a second error event while its first waits behind another
       unit's event. The second was dropped, so ``ERR_CORR_COUNT`` under-counted and OVERFLOW
       could stay clear.
     - lost error report
     - The slice holds one event per unit and kind and counts later ones, and passes the
       count to the configuration block with the held event (``sl_err_more``).
     - ``tb_isl_slice_err``, ``tb_isl_cfg``, ``a_no_loss`` and ``a_out_total``

A review of the stash path under its intended load, a packet ring that each core reads once
and keeps as S copies, found two budget faults. Both were fixed before the release. With the
L2 stash the same rings are stashed with every transaction naming a core, so the L2s pull
each line and hold it on the next lap, and both findings are measured again on those rings.
The hinted ring that fits the pinned ways misses its B bound of 30 cycles (Known issues).

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LS1
     - A ring that fits the pinned ways is stashed again while the cores still hold every
       line. Each full-line stash parks for the recall, waits for the completion op and
       replays, so it spends three pipeline slots and its B comes late. The port then takes
       0.80 beats per cycle against one, with B 85 cycles after the last W beat at worst.
     - missed target
     - A full-line stash over held lines writes the line in its own pass with the presence
       bits cleared and is acknowledged by its snoop entry at the last answer. Returned data
       is dropped. While that acknowledgment waits for the port, the front end issues no
       stash.
     - ``top_stash_ring_fits``, ``top_stash_recall``, ``tb_isl_tag_pipe``, ``tb_isl_snoop``,
       ``tb_isl_slice``, ``tb_isl_slice_fe``, ``a_sa_wait_bounded``, model runs ``msg_stash``,
       ``pipe_stash`` and ``msg_stash_early_ack``, and with the L2 stash
       ``top_l2s_ring_fits`` (B bound missed, Known issues)
   * - LS2
     - The slot budget of a ring larger than the pinned ways counted only the stash and the
       read. Each held victim is back-invalidated, and an entry that needed a completion op
       for nothing would take a fourth slot per line.
     - missed target
     - A snoop entry with no state or array work left (a back-invalidation or a stash recall
       answered without data) frees without a pipeline slot and releases its line directly.
       An op that saw the line busy is woken by the release.
     - ``top_stash_ring_large``, ``tb_isl_tag_pipe``, ``a_line_park_release_wake``, model runs
       ``pipe_stash`` and ``pipe_no_direct_wake``, and with the L2 stash
       ``top_l2s_ring_large``

Bandwidth limits were reviewed before their design by an engineer who had no part in the
plan, working limited partitions against stashes, pulls, mixed partitions in one core,
window transitions, commits and the budgets. The five faults found were fixed in the
architecture before any RTL was written. The kept SNP credit of the L2 stash was part of the
reading, and no fault was found in it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BW1
     - The packet engine stashes into a limited partition (RATE 256) at the full rate, every
       stash evicting a dirty pinned line. Stashes are never held, so the level falls by 256
       beats per 1,024 cycles while the feed runs, every core read of the partition is held
       for the whole session, and a level sized to the debt bound wraps.
     - deadlock
     - Only beats caused by core ReadShared and ReadUnique debit the level. Stash, pull and
       CleanUnique beats go to the monitors alone.
     - ``top_bw_stash``, ``tb_isl_slice`` (stash and pull charges), ``tb_isl_bw_reg``,
       unit proof ``isl_bw_reg_unit``
   * - BW2
     - A core's held read of partition B sits at the head of its queue to a slice. Its
       WriteBacks, Evicts and reads of unlimited partition A wait behind it, and during a
       window opening its SnpRangeRecall WriteBacks wait too, so the opening overruns while
       a COMMIT to lift the limit is refused. Held reads can also take all 16 of a core's
       REQ credits.
     - missed target, long stall
     - The crossbar's queue per core and slice is split into reads (held) and CleanUnique,
       WriteBack and Evict (never held). An L2 keeps its last REQ credit for WriteBack and
       Evict.
     - ``top_bw_window_held``, ``top_bw_queue_order``, ``tb_isl_xbar``, unit proof
       ``isl_xbar_hold_unit``, the port checker's kept-credit assertion in every top-level
       test
   * - BW3
     - A clean victim with an exclusive owner takes a writeback entry and is charged two
       write beats at P5, but the owner answers without data and no AW is issued, so the
       monitors exceed the port beats and the partition gets as little as half its RATE.
     - missed target
     - Beats are charged where AR and AW handshakes happen, to the partition that the MSHR
       or writeback entry carries.
     - ``top_bw_clean_victim``, the monitor check at the end of every top-level test, the
       memory master's charge assertions, and the accuracy tests with clean victims
   * - BW4
     - Four cores with 16 IDs each keep 16 reads outstanding per slice for about 73 cycles,
       about 450 read beats per 1,024 cycles, so the accuracy target at RATE 512 and 1,024
       could not be met by the load it named.
     - missed target
     - Accuracy is measured at RATE 128, 256 and 384, with the unlimited figure of the same
       load beside it, which must exceed RATE by a quarter.
     - the accuracy tests (Verification, Bandwidth limits)
   * - BW5
     - Six cores missing on every read keep about 0.65 read beats per cycle per slice, not a
       full port, and at RATE 512 partition B still costs about 0.75 pipeline slots per
       cycle, so partition A's 99th percentile could not stay within 15%.
     - missed target
     - The isolation target is measured with B limited to RATE 128 and the load the six
       cores produce.
     - the isolation test (Verification, Bandwidth limits)

The stream prefetcher was reviewed before its design. The review worked prefetches against
the MSHR merge and park rules, the allocator, presence tracking, windows, pinned stashes, L2
stash pulls, bandwidth regulation, commits and the seven properties, and recomputed the
prefetch budgets, and found the targets reachable. The five faults found were fixed in the
architecture. The block proofs of properties 1 to 6 leave each slice's prefetch input free
under the queue handshake (any legal line, valid only while the queue has room).

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PF1
     - A core ReadShared merges into a prefetch MSHR, gets S and sends CompAck, and the fill
       installs the line with no holder. A full-line stash then writes the line in one pass
       without ``SNP_INV``, and the core keeps the old data. A ReadUnique from another core
       would likewise get E beside the S copy.
     - data corruption
     - The install sets the presence bit of every merged target. A line is installed with no
       holder only when nothing merged.
     - ``top_pf_merge_stash``, ``pipe_pf`` model run, and ``pipe_pf_no_holder``, which shows
       the failure when the install sets no presence bit
   * - PF2
     - The reader of a ring larger than the pinned ways keeps just behind the packet engine,
       so its streams prefetch lines that are not yet written and whose old lap is in memory.
       Each stash of such a line finds a fill pending and waits 60 to 100 cycles for it, so
       B misses its 20 cycles and 32 waiting one-line transactions stop AW.
     - missed target
     - A full-line stash that finds a prefetch fill with no target takes the line in its own
       pass and is acknowledged in P5. The fill's beats are dropped and its install is
       cancelled.
     - ``top_pf_stash_over`` (a stash meeting a prefetch in its MSHR and in the install
       buffer), ``top_pf_ring_stash`` (a ring twice the pinned ways with each reader just
       behind the packet engine), ``pipe_pf`` model run, and ``pipe_pf_install_kept``, which
       shows the stale data when the fill is not cancelled
   * - PF3
     - A prefetch MSHR has no target and sends no beat. Beat 0 arrives and is kept for the
       install, then a ReadShared merges because no beat was sent, and it receives only
       beat 1.
     - data corruption
     - A prefetch MSHR takes merges only until the cycle after its first R beat enters the R
       register, and that beat waits there long enough for a merge allowed at P4 to reach
       it. Later requests wait and replay as hits. A pull never merges into a prefetch fill.
     - ``top_pf_first_beat`` (a read placed in each cycle around the first R beat of a
       prefetch fill), ``pipe_pf`` model run, and ``pipe_pf_merge_late``, which shows the
       failure when merges stay open until the last beat
   * - PF4
     - The prefetches of a limited partition evict dirty lines. The fill is debited but the
       victim's write is not, because no core read caused it, so the partition moves up to
       twice its RATE.
     - missed target
     - Every charge a prefetch causes, its fill and its victim's write, is debited as a core
       read's. The debt bound grows by the prefetch queue and prefetch MSHRs of a slice.
     - ``top_pf_rate_256_dirty`` (accuracy at RATE 256 with rings read under the prefetcher
       and dirty victims)
   * - PF5
     - Demand misses hold every MSHR and no prefetch MSHR is open, so a prefetch passes the
       cap, takes an idle slot, misses and reaches P4 with no MSHR. Parking it would take a
       wait-buffer slot that it never reserved, which a later core request then lacks.
     - deadlock
     - A prefetch that cannot get an MSHR is dropped. A prefetch issues only while the MSHR
       gate is open and counts as a claim on it, so the core reads that the gate admits
       still meet an MSHR at P4. The cap of ``P_PF_MSHRS`` (at most ``P_MSHRS``) limits the
       prefetches' share of the MSHRs and reserves none.
     - ``top_pf_mshr_full`` (every MSHR held by demand misses while prefetches are queued)

A reading of the release 1.3 design against its own known issues found one more case, PF6,
which changed how the slices learn of maintenance.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PF6
     - A range INVALIDATE runs over lines inside an enabled prefetch region while cores read
       them. One slice's walker waits on late B responses, so more than seven cycles pass
       between two of its ops, and the other slices finish their scans early. Queued
       prefetches pass the seven-cycle hold after the last op, refill lines that were already
       scanned, and the lines are present when software reads DONE.
     - stale line after a maintenance operation
     - The maintenance engine keeps a busy bit per slice, set from the START write, or while
       the slice's walker or a window sweep has work, to DONE. Each slice registers it and
       drops every queued prefetch while it is set.
     - ``top_pf_mnt_slow``, ``tb_isl_slice_fe`` and ``tb_isl_slice`` (prefetches in gaps of
       more than seven cycles), ``tb_isl_maint`` (busy bit against the operation), assertion
       ``a_pf_mnt_busy``
