Verification
============

The block is verified against the Interface specification. One transaction-level reference
model of line contents and ownership checks every top-level test, and it and the tests are
written from the specification without reading the RTL. Expected values come from the
reference model or from an independent computation in the testbench, never from the design.
Where a test and the design disagree, the specification decides which one is fixed.

Every test prints its progress and ends with ``N passed, N failed`` or a ``TEST PASSED`` line.
A test that cannot run counts as failed. Concurrent assertions bound to the design
(``dv/sva``) are on in every run.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Level
     - Testbench
     - Checks
   * - shared pieces
     - ``tb_isl_fifo``, ``tb_isl_secded``, ``tb_isl_ram``, ``tb_isl_misc``, ``tb_isl_inject``
     - FIFO order and flags, every single-bit error corrected and double-bit error detected,
       RAM and macro tiling, arbiter, priority encoder and slice hash against simple models,
       and the RAM probes of the error tests against the RAM ports
   * - units
     - ``tb_isl_alloc``, ``tb_isl_tag_pipe``, ``tb_isl_mshr``, ``tb_isl_snoop``,
       ``tb_isl_win_ctl``, ``tb_isl_wb``, ``tb_isl_data_ctl``, ``tb_isl_stash``, ``tb_isl_xbar``,
       ``tb_isl_cfg``, ``tb_isl_slice_err``, ``tb_isl_offer``, ``tb_isl_pf``
     - each unit against its own model, at full and proof size. ``tb_isl_cfg`` also
       checks event timing, a clear meeting an event or the end of a maintenance operation,
       and count saturation. ``tb_isl_stash`` also sends sizes above 64 bytes and the
       reserved burst type, with the master-legality checker switched off for that phase.
       ``tb_isl_slice_err`` checks that the slice's error merge loses no event, against a
       queue per unit and kind, with every unit reporting in every cycle and in random bursts.
       ``tb_isl_offer`` drives the offer table with hinted acknowledgments, snoops of the
       engine, cores short of SNP credits, answers in any order, stray answers, a stalled
       request queue and a reset in flight, and predicts every pulse, offer, pull and log
   * - slice
     - ``tb_isl_slice_fe``, ``tb_isl_slice``
     - front end rules, and the slice against its external ports with directed DR1, DR2,
       DR3 and DR8 cases, set-way CLEAN, RECALL and INVALIDATE checked against memory,
       stashes over held lines (a full line over S holders and over an M holder whose data
       is dropped in one pass each, a partial line in two, and a full line against the
       owner's WriteBack), a back-invalidation without data that wakes a parked read with
       no completion op, L2 stash offers answered by the core models (a pull, a re-stash over
       the pulled copy, a decline and a full table), SRSP messages that no unit owes, and
       random traffic with hinted stashes. Pass counts are read from the pipeline's P1
       register, so the gate-level run checks the outcomes only
   * - top level
     - ``isl_llc_tb``
     - eight L2 models, a packet engine, four memory models and an APB driver, checked by the
       reference model

The top-level L2 models follow the L2 rules of the Interface specification and check the
block against them. A SnpRangeRecall drops every clean copy in its range at once and writes
back the dirty ones before it is acknowledged, and a SnpRangeInv drops the RO copies and marks
the reads in flight. Both return their SNP credit when they are taken, so line snoops are
answered as usual during a recall. While the core's own traffic runs, the recall's WriteBacks
use at most every other request slot, half the REQ credits and half the transaction IDs, so
that the core's reads keep going as they would behind a real L2. Every data beat
is checked against the reference model. A beat of a tracked grant must hold the current line.
A beat of an RO grant may hold any value the line had since its request was issued, because a
window can close and the line be written while the grant is on its way. Each grant is checked
against the copies of the other cores, so neither a writer beside another copy nor an RO copy
beside a writer can pass. Every core that holds a tracked copy of a line when a full-line
stash to it is offered must have dropped that copy by the stash's B. After a window reports
CLOSED on every slice no RO copy of its range may remain, and after it reports OPEN no
tracked copy may.

For directed cases a test can hold back one L2's snoop answers by a fixed number of cycles
and fix the bytes that its stores write. Each L2 logs its line snoops with the cycles in
which it answered them and sent their last data beat.

The self-test runs the same tests against a behavioural home in place of the block
(``dv/tb/selftest``). It serves one request per line at a time, writes every change through
to memory, keeps the window states and range snoops of the specification and stands in for
maintenance, so the models and the window tests can be checked before the RTL exists. The memory models have variable latency (and a fixed 60-cycle mode for
the targets), reorder across IDs, apply random backpressure and inject SLVERR, DECERR and
poison on a chosen beat. The packet engine issues INCR, WRAP and FIXED bursts of every size
with sparse strobes, random IDs, gaps and random BREADY. Every channel has a bound checker
and every test a cycle watchdog.

The memory models also have a shared mode (``isl_tb_mem_pkg::mem_shared``), in which the
four ports draw on one service rate, as they would behind a DRAM controller, and latency
grows with load. Every read takes its two beats of service when its AR is accepted, and
every write when its second W beat arrives, in one queue for all four ports. A read's first
beat is due a fixed time after its service ends, and a write's B likewise. Backpressure,
reordering across IDs and injection work as in the usual mode.

.. list-table::
   :header-rows: 1

   * - Setting of the shared mode
     - Value
   * - service rate, four ports together
     - 2,048 beats per 1,024 cycles (2 beats per cycle, 36.8 GB/s)
   * - end of service to the first R beat
     - 40 cycles
   * - end of service to B
     - 10 cycles

The rate is about half the 76.8 GB/s peak of two DDR5-4800 channels. It was chosen below
what six cores that miss on every read ask for with no limit, so that their queue delays
every other partition's misses. In ``top_bw_isolation_shared`` partition B unlimited keeps
the service 99% busy and nearly doubles A's first-beat latency, while B limited to RATE 128
keeps it about a third busy.

Every test starts the design under test from random two-state values, seeded by the test's
own seed, so a flop that reset does not clear shows up as a failure. The test runner takes
the design under test from the testbench name (``tb_isl_alloc`` tests ``isl_alloc``,
``isl_llc_tb`` tests ``isl_llc``), from a short table for the shared pieces, or from a
``DUT=`` word on the test list line. You can turn the random start off by running with an
empty ``SIM_RAND_START``.

The error tests write data, tag and replacement errors straight into the arrays of the RAM
wrappers' simulation models, through probes bound into every RAM wrapper
(``dv/tb/isl_tb_inject.sv``). A test finds a line's data word by its contents, so it does
not depend on how the data array controller maps ways to addresses. Each probe reads from a
copy of its array that follows the RAM's write port, and its bound module writes every
change into the RAM before the next clock edge. Verilator binds a hierarchical name in a
class method to one instance for all, so the probes never reach the array from a class.
``tb_isl_inject`` checks that every probe reads and writes its own RAM, in both simulators.

The occupancy test gives each partition its own ways. A way is then filled only by its own
partition, so a set holds ``min(n, w)`` lines of a partition that has touched ``n`` lines in
the set and owns ``w`` ways there, and ``OCC[p]`` is exact without a model of replacement.

Under random traffic and changing masks the lines that a partition holds depend on
replacement, so ``top_reconf_stress`` counts them at quiet points instead. No mask or pinned
set of that test contains way 15, which therefore stays invalid in every set. At a quiet point
the testbench drains all traffic, reads every ``OCC[p]``, commits way 15 as the only way of
every partition and reads every line that the traffic can have touched, while the memory
models answer each of these reads with DECERR on its first beat. A hit returns data. A miss
takes the invalid way 15, gets ``RSP_ERROR`` and installs nothing, so the reads leave the
cache as they found it. ``OCC[p]`` must then equal the number of hits on lines of partition
``p``, before and after the reads, and memory must see a read of exactly the lines that
missed. Every request and stash of a line in that test carries the same partition, because
the Interface specification does not say whether a hit from another partition moves a line.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_req_types``
     - every request type, hit and miss
     - grant class, snoops and responses of the Request outcomes tables
   * - ``top_two_upgrades``
     - two cores send CleanUnique for one S line
     - one dataless ``GNT_E``, then ``GNT_E`` with data for the other (DR5)
   * - ``top_stash_vs_miss``
     - a stash to a line with a core miss pending
     - the core sees memory data, a read after the B sees the stash data
   * - ``top_fill_errors``
     - SLVERR and DECERR on each beat of a fill, poison on RUSER
     - poison, ``RSP_ERROR``, install, log and interrupt (DR9)
   * - ``top_crit_collide``
     - critical beats for one core from two slices in one cycle
     - both delivered within 3 cycles, none dropped (DR4, DR12, R2-6)
   * - ``top_bi_race``
     - a back-invalidation racing the owner's WriteBack
     - owner's data in memory once, ``RSP_WRITE_STALE``
   * - ``top_snoop_data_late``
     - snoop data delayed behind other WDAT traffic
     - the snoop completes only with its data (DR3)
   * - ``top_pinned_overwrite``
     - every pinned way of a set overwritten twice
     - evicted packets read back from memory (DR2)
   * - ``top_write_error``
     - SLVERR on a memory B
     - ``ERR_MEM_WRITE`` log and interrupt
   * - ``top_reset``
     - reset in mid-traffic, an access in the first cycle after reset
     - no transfer accepted in reset, every port opening exactly one cycle after the
       internal reset ends, credits returned again, traffic resumes
   * - ``top_random``, ``top_random_small``
     - random traffic from eight cores and the packet engine, backpressure everywhere
     - reference model on every beat, grant, B and memory write, then RECALL and CLEAN of
       all memory and a compare of the whole memory with the model
   * - ``top_perf_hit``, ``top_perf_load``, ``top_perf_stash``, ``top_stash_rate``,
       ``top_fill_bw``
     - the conditions of the Performance table
     - the targets of the Performance table
   * - ``top_perf_load_evict``
     - the loaded-hit condition with L2s of 64 copies: each core reads random lines of a
       2,400-line table of its own, placed by stash, at 0.185 ReadShared per free cycle, and
       sends an Evict in every cycle in which it holds more than 64 copies, with snoop
       answers and CompAcks sent in order 0 to 2 cycles after they fall due, measured over 11,000
       cycles after 1,000 of warm-up
     - at least 0.6 ``RSP_DATA`` beats per cycle per slice, every read a hit, and the first
       beat at the 99th percentile within 32 cycles (a FIGURE line)
   * - ``top_commit_mid_fill``
     - a commit that removes ways while fills are in flight
     - each fill installs in the way it was given
   * - ``top_window``
     - a window opened and closed under traffic
     - RO grants, refused writes, SnpRangeRecall and SnpRangeInv, states
   * - ``top_registers``
     - every register, and every offset up to 0x4FC
     - reset values, access rules, refused commits, ``pslverr`` where no register is and
       on a write to ``ERR_SCRUB_COUNT`` or ``ERR_SCRUB_ADDR``, which keep reading 0. For
       the prefetch registers also field masks, byte strobes and read-only copies, six
       refused COMMITs and five accepted at the limits, and the counters counting a
       DISTANCE 4 stream and clearing on any write. ``ID`` reads 0x49534C04
   * - ``top_stash_same_line``
     - two stash transactions to one line in each order of AW, full and partial
     - the line holds the bytes of the later AW
   * - ``top_snoop_data_early``
     - snoop data sent before its ``SRSP_ACK_DATA``
     - the requester gets the snooped data (model counterexample 1).
   * - ``top_dirty_shared_victim``
     - an LLC-dirty line held S by two cores evicted by misses to its set
     - line written to memory once, both copies snooped away.
   * - ``top_window_drain``
     - a window opened while a ReadUnique fill to its range is delayed
     - the E grant's CompAck is in before SnpRangeRecall (DR6).
   * - ``top_random_hot``
     - random traffic to few lines at high rates, heavy backpressure on every channel
     - reference model, as ``top_random``
   * - ``top_stash_recall``
     - full and partial stashes over lines that a core holds modified, some racing its
       WriteBack
     - stash data merged over the core's data, nothing lost, the core's copy gone at B and
       the next read a hit
   * - ``top_recall_late_answer``
     - a full-line stash over a line that core 0 holds in E, whose ``SNP_INV`` answer is
       held back by 3 to 40 cycles (replays ``msg_stash_early_ack``)
     - one ``SNP_INV``, B after the answer, core 0's copy gone, and core 0's next ReadShared
       a hit granted E with the stash data
   * - ``top_recall_partial_dirty``
     - a partial stash of bytes 32 to 63 over a line that core 0 has written in bytes 0 to
       31, answered 0 to 24 cycles late (replays ``msg_partial_one_pass``)
     - an answer with data, B after the answer and both data beats, and a read that returns
       core 0's bytes 0 to 31 with the stash's bytes 32 to 63
   * - ``top_recall_release_flight``
     - a full-line stash over a line that core 0 holds in E, and core 1's ReadShared of it
       sent 0 to 2 cycles after the ``SNP_INV`` reaches core 0, which answers without data
       0 to 8 cycles after the snoop. In ``make test`` the answers fall from 3 cycles
       before the read is issued to 7 cycles after it (replays
       ``pipe_no_direct_flight_wake``)
     - B after the answer, core 1 granted E with the stash data only after the answer, no
       hang
   * - ``top_recall_release_parked``
     - as ``top_recall_release_flight``, with the read sent 2 to 6 cycles after the
       ``SNP_INV`` and the answer 16 to 24 cycles after it, so that the read waits for the
       line (replays ``pipe_no_direct_wake``)
     - as ``top_recall_release_flight``, and the read issued at least 5 cycles before the
       answer
   * - ``top_recall_writeback``
     - a full-line stash over a line that core 0 holds in M, with core 0's WriteBack sent
       as the stash's AW is taken and one cycle later in each further case, until the
       ``SNP_INV`` reaches core 0 first (replays the WriteBack crossing of ``msg_stash``).
       In ``make test`` 10 WriteBacks cross the recall
     - for each WriteBack sent before the ``SNP_INV``, an answer with data, B after it and
       its data, ``RSP_WRITE_STALE`` after the answer, no memory write of the line other
       than one of the stash data, memory not holding the dropped data, and the next read a
       hit with the stash data. At least one WriteBack must cross the recall
   * - ``top_recall_second_stash``
     - two full-line stashes with different data, back to back with equal or different
       IDs, to a line that core 0 holds in E and answers 6 to 24 cycles late (replays the
       second stash of ``msg_stash`` and ``pipe_stash``)
     - one ``SNP_INV``, the second AW taken while the recall is open, the first B after the
       answer and the second after the first, and a read that returns the second stash's
       data
   * - ``top_stash_ring_fits``, ``top_stash_ring_large``
     - four laps of a packet ring stashed in full lines at one W beat per cycle, in
       transactions of one to four lines, with two pinned ways and 256 sets per slice. Each
       line is read once after its B by the core whose share it is, and the core keeps its S
       copy. The ring either fits the pinned ways, so every later stash rewrites a line that
       a core holds, or is twice as large, so every stash evicts a dirty pinned line that a
       core holds
     - one W beat per cycle over laps 2 to 4, B latency (see Stash measurements), every read
       a hit granted S, one SnpInv and, for the larger ring, one memory write per stash, the
       cores holding exactly the pinned lines, the whole memory after RECALL and CLEAN, and
       the ring read back with only the evicted lines read from memory
   * - ``top_final_clean``
     - random traffic, then RECALL and CLEAN over all memory
     - no private copy is left and the whole memory equals the reference model
   * - ``top_window_two_slices``
     - a CleanUnique and a ReadUnique miss held in slice 0 (late snoop answer, paused
       memory) while slice 1 could recall at once
     - no slice reports OPEN and no core sees SnpRangeRecall before both are done, and the
       CleanUnique gets its dataless grant (R2-1)
   * - ``top_win_open_busy``
     - a window opens with two misses, three snoops and their CompAcks in flight to it
     - the first SnpRangeRecall follows the last CompAck, no tracked copy in OPEN (DR6)
   * - ``top_win_stale``
     - ReadShared to lines whose presence bits went stale at the range recall, before OPEN
     - ``GNT_RO`` and no line snoop (DR13)
   * - ``top_win_close_merge``
     - ReadShared misses merged in an OPEN window, then the close and a ReadUnique
     - every target gets ``GNT_RO``, no RO copy survives CLOSED, then ``GNT_E`` (R2-2)
   * - ``top_win_close_read``
     - a window closes with an RO miss in flight, a ReadShared and a ReadUnique sent in
       CLOSING
     - ``GNT_RO`` used once, ``GNT_S`` in CLOSING, ``GNT_E`` after CLOSED
   * - ``top_win_close_late_ro``
     - an RO miss whose fill memory holds back until its window is CLOSED
     - ``GNT_RO`` after CLOSED, used once and not kept, then ``GNT_E``
   * - ``top_mnt_ops``
     - range and set-way CLEAN, RECALL and INVALIDATE on clean, LLC-dirty, owned, shared and
       pinned lines, with one-way partition masks placing each line in a known way
     - private copies, memory, and whether the next read misses, per the Maintenance table
   * - ``top_mnt_dirty_set``
     - range INVALIDATE of a set with every way dirty while core traffic and slow memory
       writes hold the writeback entries
     - it finishes, every line reaches memory and misses afterwards (DR7)
   * - ``top_mnt_parity``
     - a dirty line whose tag fails parity in the only way of a partition, then set-way CLEAN
       and INVALIDATE of that way
     - misses get ``RSP_ERROR`` until the INVALIDATE, then allocate there
   * - ``top_win_random``
     - random traffic while software commits masks and pinned ways, opens and closes both
       windows and runs range and set-way operations
     - reference model, window checks, and the final compare of the whole memory
   * - ``top_reconf_stress``
     - random traffic from eight cores and the packet engine while software commits masks and
       pinned ways at least 200 times in 20,000 cycles: partitions shrunk to one way, pinned
       ways unpinned, the mask of outstanding fills replaced by disjoint ways, a pinned stash
       line unpinned and then evicted by a core miss, and commits refused for a partition
       without an unpinned way, for a move of the enabled window and during maintenance,
       one of them written in the cycle after a maintenance START
     - reference model on every beat, GEN, PENDING and SLICE_GEN after every commit, the
       committed and shadow registers, fills across a commit hit afterwards, ``GNT_S`` on
       the pinned line and ``GNT_E`` once unpinned, ``OCC[p]`` against a census after each
       quarter, the whole memory after RECALL and CLEAN, and ``OCC[p]`` zero after
       INVALIDATE of all memory
   * - ``top_reconf_one_way``
     - three ReadShared misses of a partition whose mask is one way to one set, the second
       and third sent 0 to 3 cycles apart, in 12 fresh sets
     - every miss is answered, each evicting the line before it
   * - ``top_win_reset``
     - reset in mid-opening, between the range recall and OPEN, and during a range CLEAN,
       each followed by a request, a stash and an APB read in the first cycle
     - windows CLOSED and maintenance idle after reset, traffic and windows work again
   * - ``top_perf_window``
     - a window over four lines of every set of every slice, every line held by a core and
       one in four modified, opened under 60% read load
     - cycles from COMMIT until every slice reports OPEN, and read throughput during the
       opening against the steady figure
   * - ``top_wake_race``
     - a request whose line is released 1 to 4 cycles after its lookup
     - the request completes (R2-5).
   * - ``top_r2_victim_nodata``
     - a clean victim owned in E whose owner answers the back-invalidation without data,
       read by a third core while the snoop is in flight, at several snoop delays
     - the reader gets the memory contents and the victim is not written (R2-3).
   * - ``top_r2_crit_block``
     - critical beats for core 1 from two slices and a second beat for core 1 in one cycle,
       then a critical beat for idle core 0 in the next
     - core 0's critical beat reaches its port within 3 cycles of its R handshake (R2-6).
   * - ``top_err_ecc_corr``
     - single-bit errors written into resident lines of every slice, then reads
     - corrected data, the array word rewritten by the scrub, ``ERR_STATUS``, count, first
       address, overflow, clear and re-arm, ``ERR_ENABLE``, ``irq``, the lowest slice logged
       when two slices correct in one cycle, and a dirty victim written to memory corrected
   * - ``top_err_ecc_uncorr``
     - double-bit errors in one word of clean and dirty lines, then reads, an eviction and
       a fill back from memory with the bad beat last
     - poison on the bad beat only, on every later read, in ``m_wuser`` and from ``m_ruser``,
       the UNCORR log with its KIND and word mask, overflow, no log for ``m_ruser``
   * - ``top_err_ecc_random``
     - single-bit errors written into lines of the random traffic while it runs
     - reference model on every beat, no UNCORR, errors counted
   * - ``top_err_dr8``
     - a corrected read of a line and, at several offsets, a full or partial stash, snoop
       data or a WriteBack of the same line
     - the newer data is in the array and is read back, and in at least one case the newer
       data was sent while the scrub was pending (DR8)
   * - ``top_err_dr1``
     - ReadShared, ReadUnique or both to a line whose partial stash miss is open
     - no merge, no second memory read, the cores see the stash bytes (DR1)
   * - ``top_err_stash_decerr``
     - DECERR on the first fill beat of a partial stash miss, with and without a core read
       waiting, then SLVERR on the B of an eviction
     - SLVERR on B, the line not installed, the MEM log with KIND 2 and then 3 and the
       RRESP, RID, BRESP and BID in its INFO, ``irq``
   * - ``top_err_parity``
     - a tag or state parity error in the only way of a partition, and a replacement parity
       error
     - ``RSP_ERROR`` and SLVERR for that partition, other partitions served, the PARITY log,
       the way usable after a set-way INVALIDATE, lines kept after a replacement error, and
       the tag bit, way and replacement bit in the log's INFO
   * - ``top_err_occupancy``
     - core and stash traffic with disjoint masks and pinned ways, a mask shrunk, commits
     - every ``OCC[p]`` against the lines each partition can hold
   * - ``top_err_proto``, ``top_err_proto_s1``
     - CompAcks and snoop answers that are not owed, and messages to a slice that does not
       exist (one slice)
     - message dropped, PROTO, ``ERR_PROTO_INFO``, ``irq``, traffic served afterwards
   * - ``top_err_no_credit``
     - a core that has used every REQ credit sends one more request while slice 0 is held
       full
     - the request is dropped and never served, PROTO and ``irq``, the held requests
       complete
   * - ``top_err_proto_timing``, ``top_err_proto_timing_s1``
     - requests sent without a REQ credit and, in the one-slice build, WDAT and SRSP
       messages to the missing slice, alone and several in one cycle, with
       ``ERR_ENABLE.PROTO`` set and clear
     - ``irq`` rises exactly five cycles after the message is at the port and never while
       the enable is clear, ``ERR_STATUS`` reads PROTO from cycle 4 and not in cycle 3, and
       ``ERR_PROTO_INFO`` holds the request, else the lowest core's SRSP, else the lowest
       core's WDAT beat, with OVERFLOW
   * - ``top_err_uncorr_random``
     - double-bit errors in one or two words of core and stash lines while eight cores and
       the packet engine run random traffic. A line takes an error while cores hold it or
       not, and may later be stored to, stashed over or evicted. The first error goes into a
       line that no core holds and that is never evicted.
     - reference model on every beat (poison exactly on the predicted beats, cleared by a
       store, a full stash or a refill after a clean eviction), ``m_wuser`` on every memory
       write against the model, UNCORR alone in ``ERR_STATUS``, the first line read
       poisoned in the UNCORR log with OVERFLOW, and memory after a full RECALL and CLEAN
   * - ``top_err_stash_beat_poison``
     - double-bit errors in one or both beats of clean and dirty lines, read poisoned, then a
       partial stash that writes all 32 bytes of one poisoned beat, or all but one byte
     - the beat written in full reads clean with the stash bytes, a beat written in part
       stays poisoned, and the other beat keeps its own poison
   * - ``top_err_proto_two_lanes``
     - SRSP messages that no unit owes (CompAcks, snoop answers and range acknowledgments)
       from two or three cores to one slice in one cycle, and from two cores a few cycles
       apart with the higher core first
     - one PROTO log with KIND 5, the slice, and the INFO of the lowest core of the cycle (of
       the first message when they come in turn), with OVERFLOW set
   * - ``top_err_proto_wdat_home``
     - single WDAT beats with a ``HOME_GRANT`` or a ``HOME_RANGE`` home tag to every slice
       while nothing is owed, then one of each kind without a clear in between
     - PROTO with KIND 5, the slice of the home tag, INFO with the core, WDAT set, opcode 0
       and the rest of the home tag, OVERFLOW after the second beat, and a clean and a dirty
       line of every slice reading as before
   * - ``top_err_scrub_drop``
     - single-bit errors in 16 lines of one slice, read two per core at the head of every
       core's queue while all eight cores load the slice with four rounds of eight misses
       each, which they store to and write back, so that installs and WriteBack data hold
       the scrubs back. Then each line read alone, then full and partial stashes racing a
       corrected read of their line
     - ``ERR_SCRUB_COUNT`` equal to the lines whose lone read is corrected again (at least
       one), VALID, OVERFLOW when more than one, SLICE, LINE_HI and ``ERR_SCRUB_ADDR`` naming
       one of those lines, the count, VALID and OVERFLOW cleared with CORR, and no count for
       a scrub made stale by a newer write (at least one stash sent while its scrub was
       pending)

L2 stash tests
--------------

The L2 models answer ``SNP_STASH`` by the L2 rules in the cycle it arrives. A model accepts
only when it holds no copy of the line, has no request and no CompAck outstanding on it, has
a free transaction ID and is not in the middle of a range recall over the line. It declines
every offer while it flushes. An accept reserves the ID and turns the line into an
outstanding ReadShared with ``req_beat`` 0, so its beats go through the same checks as any
read, against the reference model and the copies of the other cores. The model also checks
that every offer comes from the line's home slice with kind ``HOME_SNOOP``, an entry below
``P_OFFERS`` and ``snp_limit`` 0, and that it follows a hinted stash of that line to that
core (the packet engine counts one hinted line write per line at AW, and only for a core
number below ``P_CORES``). A range recall does not wait for a pull, because an accepted offer
holds no copy.

You can steer the answers with these knobs of the testbench package:

.. list-table::
   :header-rows: 1

   * - Knob
     - Effect
   * - ``l2s_policy[core]``
     - ``L2S_ACCEPT`` (accept when the rules allow, the default), ``L2S_DECLINE`` or
       ``L2S_RANDOM`` (accept ``l2s_accept_pct`` percent of the allowed offers)
   * - ``l2s_decline_pct``
     - percentage of allowed offers declined under ``L2S_ACCEPT``
   * - ``l2s_answer_delay``
     - the answer leaves 1 to ``l2s_answer_delay + 1`` cycles after the offer
   * - ``l2s_answer_wait[core]``
     - further cycles added to every answer of that core
   * - ``l2s_answer_hold[core]``
     - answers of that core wait until it is cleared
   * - ``l2_snp_credit_hold[core]``
     - the core keeps the SNP credits it would return, so the block runs out of them

A directed test can also set ``snp_credit_gap`` in one L2 model, which then returns its SNP
credits at least that many cycles apart.

Each L2 logs its offers (``l2s_log``) with the decision, the reason for a decline, the ID and
the cycles of the answer and of the pull's last beat, and the directed tests check the log.
The port checker follows every offer by core and home tag. It fails an answer that no offer
waits for, a home tag reused before its offer was answered, and an offer left unanswered for
more than 20,000 cycles. An accept opens a request of that core with the ID it carries, so the existing
rules (one request per line and ID, RDAT only into reserved room, credit counts and a single
writer) keep holding with pulls. The checker also counts the SNP credits that the block holds
for each core (pulses on ``snp_credit`` in earlier cycles less the snoops sent, 0 after reset)
and fails a ``SNP_STASH`` sent while it holds fewer than two.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_l2s_accept``
     - per slice, a hinted full-line stash miss, a partial stash miss and a full-line stash
       over a line another core holds modified, then a four-line transaction and a pinned
       stash
     - every offer is accepted and its pull returns the stash data with ``GNT_E`` (``GNT_S``
       in a pinned way) and no memory read, the old holder has lost its copy, and the three
       counters
   * - ``top_l2s_decline``
     - offers to a core that declines by policy, holds a copy, owes the CompAck, has a read
       of the line outstanding (another core answers its snoop late) and has all 16 IDs open
       (memory holds the fills). The core holds its SNP credits back after three declined
       offers, so the block keeps the last one and the offer waits until they return
     - each decline and its reason, no pull after a decline, the next offer accepted, and
       ``L2S_OFFERED`` less ``L2S_ACCEPTED`` equal to the declines
   * - ``top_l2s_table_full``, ``top_l2s_table_full_p2``
     - ``P_OFFERS`` + 3 hinted stashes to one slice while the named core holds its answers,
       at 8 and at 2 offer entries
     - every B within 20 cycles of its last W beat, ``L2S_SKIPPED`` 3 and ``L2S_OFFERED``
       ``P_OFFERS`` four cycles after the last B, exactly ``P_OFFERS`` offers seen, then every
       pull and a later offer served
   * - ``top_l2s_second_stash``
     - a second stash of the line while the accept is held back, a hinted second stash, and a
       second stash after the pull
     - the pull returns the second stash's data, the second offer is declined as outstanding,
       and a pulled copy is recalled by a later stash
   * - ``top_l2s_other_core``
     - another core takes the line with ReadUnique and stores to it while the accept is held
       back
     - the pull snoops the writer and returns its data with ``GNT_S``
   * - ``top_l2s_evicted``
     - a stash in partition 5, which owns way 0 alone, is evicted by another core's read
       before its pull
     - the pull misses, reads memory once and evicts the other line from way 0, and no
       ``OCC[p]`` changes
   * - ``top_l2s_window``
     - two offers held back while window 0 opens over their page, one answered in OPENING
       and one in OPEN, then hinted stashes into the open window
     - both pulls get ``GNT_RO``, the first while the slice still shows OPENING, the refused
       stashes make no offer, and no RO copy is left after CLOSED
   * - ``top_l2s_snp_credits``
     - three declined offers spend all but the last SNP credit of a core that holds its
       credits back, then one more offer
     - no further offer reaches the core for 300 cycles while the block holds one credit,
       then it is delivered and pulled when the credits return
   * - ``top_l2s_snp_credit``
     - core 2 returns one SNP credit per 200 cycles while 14 hinted stashes queue offers to
       it, then a full-line stash over a line that cores 2 and 5 hold shared
     - no ``SNP_STASH`` to core 2 while the block holds fewer than two of its SNP credits,
       the ``SNP_INV`` sent with the kept credit while an offer still waits and B within 100
       cycles of the last W beat, both copies gone, every hinted line offered or counted in
       ``L2S_SKIPPED``, every pull and later read returning the stash data
   * - ``top_l2s_proto``
     - accepts and declines naming no offer in each slice, SRSP opcodes 6 and 7, an accept
       of another core's offer, and an accept with an ID the core has open
     - each is dropped and logged as KIND 5 with the INFO of the specification and the block
       keeps working, the right core's answer is still served, and the doubly used ID gets
       both responses with no error logged and the pulled copy snooped later
   * - ``top_l2s_hint_cores``
     - hints naming cores 4 to 7 at ``P_CORES=4``, then core 3
     - no offer and no count for a missing core, one offer for core 3
   * - ``top_l2s_poison``
     - a double-bit error written into the array data of a stashed line before its pull
     - the pull carries poison on that beat alone
   * - ``top_l2s_reset``
     - reset with offers held by one core and a pull of another open, then a hinted stash
       and a read in the first cycle after reset
     - the first stash is offered and pulled, and the counters show only it
   * - ``top_l2s_counters``
     - offers accepted and declined, a skip, then writes of any value to each counter
     - reset values, ``L2S_OFFERED`` and ``L2S_SKIPPED`` four cycles after B, each write
       clears only its own counter

A hint that names a core at or above ``P_CORES`` cannot be sent at full size, because
``s_awuser`` bits 7:5 name eight cores, so ``top_l2s_hint_cores`` runs at four cores. A
counter that saturates or an event in the cycle of a clear is not reached at the top level.
The L2 stash model of the protocol found no counterexample (see L2 stash model), so there
is no replay test for it. The self-test runs the directed tests against the behavioural home,
which makes an offer after each hinted line write. The home reads memory for every stash and
has no pinned ways, so the self-test leaves out the checks that depend on those.

Stash measurements
------------------

A stash throughput check opens its window at the first W handshake of the measured stream
and closes it at the last one. Every cycle in between must carry a beat. A cycle in which W
is valid and not ready counts as a stall, and a cycle without W counts as a gap, which the
packet engine leaves only when the port has not taken the next AW or has 32 transactions
open. One stall or gap fails the check.

The ring tests measure laps 2 to 4, after the first lap has filled the pinned ways, while the
L2 models answer each snoop within 4 cycles. The requirements give a B target only for a
full-line stash of a line with no private copies. In the larger ring the stashed line has no
private copy (only its victim has), so that test checks B against 20 cycles. The Interface
specification states no B bound for a stash that rewrites a line held by a core, so the
ring that fits reports its B figures without a check.

These figures were measured with ``make test`` on the release 1.1 RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - Throughput
     - B after the last W beat
   * - ``top_perf_stash``
     - 32 transactions of 16 lines, no private copies
     - 512 beats in 512 cycles (36.8 GB/s)
     - 9 cycles at most, single-line stashes
   * - ``top_stash_rate``
     - 2,048 single-line stashes, each evicting a dirty pinned line
     - 2,048 beats in 2,048 cycles (36.8 GB/s)
     - 11 cycles at most
   * - ``top_stash_ring_large``
     - ring of 4,096 lines over 2,048 pinned lines, every victim held S by a core
     - 12,288 beats in 12,288 cycles (36.8 GB/s)
     - 14 cycles at most, 9.5 on average
   * - ``top_stash_ring_fits``
     - ring of 2,048 lines in 2,048 pinned lines, every line held S by a core
     - 6,144 beats in 6,144 cycles (36.8 GB/s)
     - 27 cycles at most, 20.5 on average

Fill bandwidth measurement
--------------------------

``top_fill_bw`` measures the fill bandwidth of one slice at full size (four slices of 2,048
sets). Each of the eight cores keeps all 16 of its transaction IDs busy with ReadShared misses
to slice 0. A core's stream walks upward through the lines and reads, of each aligned group
of four, the one line that the slice hash gives to slice 0. The L2 models issue a request in
every cycle they can and keep every line, and nothing else runs, so every read misses in the
LLC, no snoop is sent and every MSHR of the slice stays busy. The memory model accepts every
AR at once, makes a read ready 60 cycles after its AR handshake, returns the two beats of a
burst back to back and serves ready reads oldest first. Reads that become ready together
still wait for each other on R, so the first R handshake of a read comes a little later than
60 cycles on average.

The test runs two cases, one after the other, each with fresh lines. Stream ``c`` starts
``c`` times 2^18 lines above the base of its case, plus ``c`` times 256 lines in the
staggered case, so that there the streams walk sets 256 apart and in the other case the same
sets together. Each case runs 1,000 cycles before a window of ``CYCLES`` (20,000) cycles, over
which it counts the R handshakes at slice 0's memory port. The figure is R beats per cycle,
printed to three decimals and rounded down, against the target of one beat (32 bytes) per
cycle. It is checked at the target. The test also checks every grant (``RSP_DATA`` with
``GNT_E``), every data beat against the reference model, and that the memory saw exactly one
read for each line that the streams read.

These figures were measured with ``make test`` on the current RTL.

.. list-table::
   :header-rows: 1

   * - Case (figure)
     - R beats per cycle
     - Beats in the window
     - AR to first R, mean and most
     - Reads open at the memory, mean
   * - staggered sets (``fill_bw_staggered``)
     - 0.948
     - 18,975 in 20,000 cycles
     - 60.81 and 67 cycles (9,488 reads)
     - 29.7
   * - neighbouring sets (``fill_bw_neighbouring``)
     - 0.917
     - 18,346 in 20,000 cycles
     - 60.89 and 68 cycles (9,173 reads)
     - 28.7

Every core had 16.0 requests open on average in both windows. The test takes about 21 s in
the simulator, and it runs in ``make test-uncovered`` because it sets its own size.

L2 stash measurements
---------------------

The two L2 stash rows of the Performance table are measured by three top-level tests. An offer
monitor in the testbench (``dv/tb/isl_llc_tests_l2s_perf.svh``) follows every offer at the
core ports, from its ``SNP_STASH`` through the answer to the last message of the pull, and
times each step in the same cycles as the stash port. It reads only the ports, so it does not
depend on the L2 models or their log.

``top_l2s_delivery`` sends 16 one-line hinted stashes of fresh lines, one at a time, naming
cores 0 to 7 in turn, with no pinned way. Each L2 answers its offer in the next cycle. The
figure is the number of cycles from the last W handshake to the last ``RSP_DATA`` beat of the
pull at the named core. The test also checks that each pull returns the stash data with
``GNT_E`` and that the counters read 16 offered, 16 accepted and none skipped.

``top_l2s_ring_fits`` and ``top_l2s_ring_large`` stream the rings of ``top_stash_ring_fits``
and ``top_stash_ring_large`` (four laps, two pinned ways, 256 sets per slice, transactions of
one to four full lines) with every transaction naming the next core. No core reads a line,
because the pull is the read. The L2 models run with ``l2_prompt_snoops`` set, which is the
condition of the Performance table of the Interface specification. Each line snoop and offer
is answered 1 to 4 cycles after it arrives, one answer a cycle, ahead of CompAcks, and its
SNP credit is returned in the cycle of its answer. A range snoop still returns its credit 1
to 7 cycles after it is taken. The L2 model fails an answer that would leave later. Every
other test keeps the default timing, in which line snoop answers are queued behind CompAcks
(``l2_srsp_delay`` 4) and every SNP credit comes back 1 to 7 cycles after its snoop
(``l2_credit_delay`` 6), whatever the answer. Each pull is matched to the latest stash
of its line before the offer, and it must come from the core that stash named, once, as a
hit granted ``GNT_S``. The tests check one beat per cycle over laps 2 to 4, every B within 30
cycles (ring that fits) or 20 cycles (larger ring), ``L2S_SKIPPED`` 0, ``L2S_OFFERED`` and
``L2S_ACCEPTED`` equal to the hinted lines, one ``SNP_INV`` per stash over a held line, no
memory read, and the cores holding exactly the pinned lines. A skipped offer leaves its line
unheld, so the ``SNP_INV`` count and the check of the holders also fail when offers are
skipped.

The hinted and unhinted ring tests share their testbench code for laying out and cutting the
ring, the B figures, and the checks of ``SNP_INV``, memory traffic, holders and memory at the
end, so they differ only in who reads each line and in the offer checks. Medians and
percentiles are taken by nearest rank, as the sample at rank ``ceil(p * n / 100)`` of the
sorted samples.

These figures were measured with ``make test`` on the RTL that keeps the last SNP credit of a
core for line and range snoops.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - Result
     - Target
   * - ``top_l2s_delivery``
     - last W to the last beat of the pull, unloaded
     - 28 cycles (16 samples)
     - 40 cycles
   * - ``top_l2s_ring_fits``
     - throughput, laps 2 to 4
     - 6,144 beats in 6,144 cycles (36.8 GB/s)
     - one beat per cycle
   * - ``top_l2s_ring_fits``
     - B after the last W beat
     - 27 cycles at most, 20.7 on average
     - 30 cycles
   * - ``top_l2s_ring_fits``
     - offers skipped
     - none of 8,192
     - none
   * - ``top_l2s_ring_large``
     - throughput, laps 2 to 4
     - 12,288 beats in 12,288 cycles (36.8 GB/s)
     - one beat per cycle
   * - ``top_l2s_ring_large``
     - B after the last W beat
     - 15 cycles at most, 9.5 on average
     - 20 cycles
   * - ``top_l2s_ring_large``
     - offers skipped
     - none of 16,384
     - none

The monitor also prints where an offer spends its time, over laps 2 to 4. The figures below
are from the same runs.

.. list-table::
   :header-rows: 1

   * - Step
     - Ring that fits
     - Larger ring
   * - last W of the transaction to ``SNP_STASH``
     - 16 to 38 cycles, median 22
     - 8 to 33 cycles, median 11
   * - ``SNP_STASH`` to the answer
     - 4 cycles at most
     - 4 cycles at most
   * - line snoop to its answer
     - 4 cycles at most
     - 4 cycles at most
   * - answer to the first beat of the pull
     - 27 cycles at most
     - 28 cycles at most
   * - last W of the transaction to the last beat of the pull
     - 64 cycles at most, 43.4 on average
     - 56 cycles at most, 32.7 on average

With the default L2 timing (SNP credits back 1 to 7 cycles after the snoop, line snoop
answers queued behind CompAcks) the ring that fits gave B of 34 cycles at most and 22.4 on
average, and the larger ring skipped 3 of 16,384 offers with B of 14 cycles at most. In a
first run, before offers and line snoops took turns on the slice's snoop output, the rings
skipped 153 and 366 offers.

A quarter of the stashes of ``top_random``, ``top_random_small``, ``top_random_hot``,
``top_win_random`` and ``top_reconf_stress``, and of ``top_random_c4`` (four cores, 10,000
cycles), carry the L2 hint. The core is drawn from all eight numbers, so the four-core build
also names cores that do not exist. The L2 models check every pull against the reference
model like any read. Once the traffic has drained, each of these tests checks that
``L2S_OFFERED`` plus ``L2S_SKIPPED`` equals the hinted lines that a stash naming an existing
core wrote without an error (in ``top_win_random`` the lines of a transaction answered SLVERR
may count or not), that ``L2S_OFFERED`` equals the offers seen at the ports and
``L2S_ACCEPTED`` the accepts, and that no answer went astray and no offer or pull is left
open.

The offers are also checked line by line. Every ``SNP_STASH`` that the offer monitor saw
must be matched to a hinted line write of its own line, naming the core it reached, whose
last W beat came before the offer, and no write may stand for two offers. The match cannot
require B before the offer, because the slice offers a line once that line write is
acknowledged, which can be before the B of its transaction, and two stashes of one line can
have offers in flight together, in any order. The offers are taken in the order they were
seen, and each is given the first free write that qualifies in the order the stashes were
queued, a write answered OKAY before one answered SLVERR. A write that qualifies for an offer
also qualifies for every later one, so this finds a match whenever one exists. Once the
traffic has drained, the writes answered OKAY that are left without an offer must number at
most ``L2S_SKIPPED``, and together with the SLVERR writes left over at least
``L2S_SKIPPED``. Where no stash is refused, the offers seen plus ``L2S_SKIPPED`` must
therefore equal the hinted line writes exactly.

Bandwidth limit tests
---------------------

Every L2 model keeps its last REQ credit for WriteBack and Evict, and the port checker asserts
at every core port that no ReadShared, ReadUnique or CleanUnique is sent with fewer than two
credits (``a_read_keeps_credit``). A hold changes only timing, so the reference model and the
scoreboard are the same with limits as without them.

The testbench counts two beats for every AR and every AW handshake at each slice's memory
port. At the end of every top-level test it holds the address channels, reads the nine
monitors and checks that ``BW_BEATS[0]`` to ``BW_BEATS[7]`` and ``BW_BEATS_NONE`` add up to
the beats it counted, unless a monitor has saturated. A test that clears the monitors restarts
the count with the same hold.

The directed tests in ``dv/tb/isl_llc_tests_bw.svh`` follow the level of each limited
partition with a model written from the Bandwidth limits section of the Interface
specification, one step per cycle, fed by the handshakes at the memory ports, and compare
``BW_HELD`` with it where the test states so.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``top_bw_commit_held``
     - reads held at a low RATE, then COMMITs that raise BURST, raise RATE to 2,048, disable
       and enable the limit
     - a raised BURST keeps the level and the hold, RATE 2,048 and disabling release the reads,
       an enabled limit starts full
   * - ``top_bw_burst_clip``
     - misses of one core until the first hold, at several BURST values and after COMMITs that
       clip BURST 20 to 6 and raise it again
     - the number of misses before the first hold, as the level arithmetic gives it, and the
       independent level of a second slice
   * - ``top_bw_debt``
     - 16 misses at once at RATE 64, BURST 4
     - the level goes to about -17 beats, ``BW_HELD`` follows the model through the repayment,
       and the hold ends within the longest hold of the specification
   * - ``top_bw_commit_refused``
     - COMMITs with EN set and RATE 0, 2,049 and 4,095, BURST 0 and 3, and one good with one
       bad limit, then the same fields with EN clear
     - ``pslverr`` and no change for each refusal, acceptance with EN clear and no hold,
       register access, byte strobes and the monitor clear
   * - ``top_bw_hits_held``
     - hits and misses of a held partition, hits of another partition in the same slice and of
       the held partition in another slice
     - hits of the held partition wait with its misses and are charged nothing, the others go
   * - ``top_bw_queue_order``
     - a held read of one core, then CleanUnique, WriteBack and Evict of that core to the same
       slice, a later read of an unheld partition and a read to another slice
     - CleanUnique, WriteBack and Evict pass the held read, the later read waits behind it,
       the other slice's read goes, and WriteBack and Evict go on the last credit
   * - ``top_bw_window_held``
     - a window opened while a partition is held, with dirty lines in the range at the held
       cores (256 sets per slice)
     - the window reaches OPEN while the hold lasts, the range recall's WriteBacks go through
   * - ``top_bw_stash``
     - stashes and pulls into a partition limited to RATE 16 while its cores read
     - 94 port beats against a budget of 27, every one counted in ``BW_BEATS[6]``, the partition
       never held, its reads answered
   * - ``top_bw_clean_victim``
     - a clean victim held E by a core, a dirty victim, and a line of partition 3 evicted by a
       read of partition 2
     - no AW and no charge for the clean victim, the dirty victim's AW debits the level, the
       victim's write is charged to partition 2
   * - ``top_bw_mnt_clean``
     - range and set-way CLEAN with every partition limited
     - every writeback counted in ``BW_BEATS_NONE``, no partition held
   * - ``top_bw_rate_limits``
     - 48 misses at RATE 2,048, and reads at RATE 1
     - no hold at RATE 2,048, and at RATE 1 ``BW_HELD`` follows the model and the held read's
       AR comes after the model's release
   * - ``top_bw_reset``
     - reset with four reads held, then a read of the held partition and an APB read in the
       first cycle after reset
     - ``BW_HELD`` reads 0, the read is served, the registers read their reset values, and
       limits work again

The random top-level tests and the live reconfiguration stress test enable, change and
disable limits under traffic, with random legal settings that include RATE 1 and 2,048 and
BURST 4 and 255, and now and then a COMMIT with an illegal limit, which must be refused.
The limits are lifted before the tests drain.

Bandwidth limit measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The accuracy tests run at 256 sets per slice, so that eight cores with no limit fill every
slice to 1.25 times its capacity in about 17,000 cycles. Four cores of partition 5 then read
lines never touched before, with the limit at BURST 32, and the test counts the partition's
beats at each memory port over 100,000 cycles after the first 10,000. With clean victims each
line is held E by a core and comes back without data, so every miss back-invalidates its
owner and no AW is issued. With dirty victims the lines were written into the cache by
ReadUnique and WriteBack, so every miss writes its victim. The tests check from the ports that
every read missed and that the AW count matches the victim kind. The memory answers each read
in 20 to 40 cycles, because with the usual 20 to 80 cycles the unlimited load with clean
victims moved only 452 beats per 1,024 cycles, below 1.25 times RATE 384. The same load with no
limit is measured once for each victim kind and checked against 1.25 times each RATE.

``top_bw_isolation`` runs at full size, 20,000 cycles for each of three runs: partition A alone
(two cores reading a table that misses on one read in four), then with six cores of
partition B missing on every read and limited to RATE 128, then with B unlimited.
``top_bw_isolation_shared`` repeats the three runs with the memory models in their shared
mode, where B's traffic also reaches A through the memory queue.

These figures were measured with ``make test`` on the release 1.2 RTL, in beats per 1,024
cycles, over the four slices.

.. list-table::
   :header-rows: 1

   * - Test
     - Victims, RATE
     - Measured
     - Target
   * - ``top_bw_rate_128_clean``
     - clean, 128
     - 128.00 in every slice
     - 125.44 to 130.56
   * - ``top_bw_rate_256_clean``
     - clean, 256
     - 256.00 to 256.10
     - 250.88 to 261.12
   * - ``top_bw_rate_384_clean``
     - clean, 384
     - 384.00 to 384.08
     - 376.32 to 391.68
   * - ``top_bw_rate_128_dirty``
     - dirty, 128
     - 127.79 to 128.20
     - 125.44 to 130.56
   * - ``top_bw_rate_256_dirty``
     - dirty, 256
     - 255.95 to 256.08
     - 250.88 to 261.12
   * - ``top_bw_rate_384_dirty``
     - dirty, 384
     - 383.77 to 384.08
     - 376.32 to 391.68
   * - ``top_bw_no_limit_clean``
     - clean, none
     - 559.98 to 560.06
     - at least 480 (1.25 times 384)
   * - ``top_bw_no_limit_dirty``
     - dirty, none
     - 868.70 to 868.86
     - at least 480

.. list-table::
   :header-rows: 1

   * - Run of ``top_bw_isolation``
     - A's first beat, 99th percentile
     - A's hits, 99th percentile
     - B's read beats per slice
   * - A alone
     - 90 cycles
     - 16 cycles
     - none
   * - B limited to RATE 128
     - 91 cycles (target 103)
     - 20 cycles (target 32)
     - 127.79 to 128.30
   * - B unlimited
     - 98 cycles
     - 33 cycles
     - about 631

.. list-table::
   :header-rows: 1

   * - Run of ``top_bw_isolation_shared``
     - A's first beat, 99th percentile
     - A's hits, 99th percentile
     - B's read beats per slice
   * - A alone
     - 55 cycles
     - 17 cycles
     - none
   * - B limited to RATE 128
     - 62 cycles (target 63)
     - 21 cycles (target 32)
     - 127.48 to 128.40
   * - B unlimited
     - 99 cycles
     - 24 cycles
     - 469.09 to 469.40

Prefetcher tests
----------------

Two checks on the prefetcher are added to every top-level test, in the testbench's handshake
block and at the end of each test. Every AR at a memory port must be for an open demand read or
for a line inside an enabled prefetch region. A core's ReadShared, ReadUnique or CleanUnique is
open from its request to its last response, a pull from its accept to its last response, and a
stash line from its AW to its B. The regions of earlier COMMITs stay allowed until the counters
show nothing in flight. A read with no demand behind it must start at beat 0. Once the block is
idle, ``PF_ISSUED`` must equal ``PF_DROPPED`` plus ``PF_READS`` and stay so for 20 cycles, and
``PF_READS`` must be at least the number of reads seen with no demand behind them. A test
clears the counters only where no prefetch can be in flight, before it enables a region or once
the counters balance. A clear under traffic misses the issue of a prefetch that is dropped or
read after the clear, so the balance would then fail although every counter is right. Both
checks were seen to fail on a scratch copy of the behavioural home with a planted fault, one
that prefetches outside its region and one that leaves a drop uncounted.

The directed tests are in ``dv/tb/isl_llc_tests_pf.svh``. They run at full size and pass in
the simulator. ``top_pf_drops`` takes every set it uses from ``P_SETS``, so it runs the same
cases at 256 sets in the coverage build, where no two of its cases share a set.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_pf_merge_stash``
     - one or two core reads sent 0, 20, 60, 120 or 150 cycles after a prefetch's AR, which
       merge into its fill, then a full-line stash of the line and another core's
       ReadUnique
     - ``GNT_S`` for every merged read, the stash finds every merged reader present and
       invalidates it, the ReadUnique gets E with the stash data, the merged readers no
       longer hold the line, and ``PF_LATE`` rises by the number of merged reads (9)
   * - ``top_pf_stash_over``
     - a full-line stash over an untargeted prefetch fill at 0, 40, 95 to 112, 116 and 130
       cycles after the fill's AR, which places it in the MSHR, between the beats, in the
       install buffer and after the install, and partial stashes over the fill
     - every stash lands at most 2 cycles later than planned, the stash data wins, B comes
       promptly, and a partial stash waits for the install
   * - ``top_pf_first_beat``
     - a read placed in each cycle around the first R beat of a prefetch fill
     - the grant against the cycle of that beat (S when merged before it, else a hit after
       the install), and every beat of the line
   * - ``top_pf_mshr_full``
     - every MSHR held by demand misses while prefetches are queued
     - no hang, and the prefetches dropped and counted
   * - ``top_pf_drops``
     - one prefetch for each drop reason: a hit, a busy line, parked requests, a window not
       CLOSED, a partition held before the stream trains and while the prefetch waits in
       the queue, no MSHR, no victim, no writeback entry for an LLC-dirty victim, and a
       maintenance operation or window transition in the slice. For the held partition,
       fills held at the memory keep every prefetch MSHR of slice 0 open, so the queue
       holds the prefetch until two misses start the hold. For the writeback entries, AW
       is held while 16 misses evict LLC-dirty lines
     - each drop in ``PF_DROPPED``, ``PF_READS`` and the memory reads, and a record of each
       case's condition seen at the ports and registers (for example the maintenance
       operation or window transition still running at the drop, 14 of the 16 misses
       answered with AW held, ``BW_HELD`` set before and after the drop). The test fails
       when a case was not reached
   * - ``top_pf_fill_errors``
     - DECERR and SLVERR on a prefetch fill, alone and with a read merged 21 cycles after
       the AR
     - the error responses and logs of the Interface specification, and the poisoned line
   * - ``top_pf_window``
     - a window opened and closed over a streamed region
     - the checks of every top-level test
   * - ``top_pf_commit``
     - a COMMIT that changes masks under prefetch fills
     - allocation only into the allowed ways
   * - ``top_pf_reset``
     - reset in mid-stream, with an access in the first cycle after it
     - the checks of every top-level test
   * - ``top_pf_mnt_slow``
     - four cores stream through their own pages while a range INVALIDATE and then a range
       RECALL run over those pages and the work pages after them. One slice is held up by its
       work lines, which are LLC dirty with every B answered 4,000 cycles late (INVALIDATE) or
       held by cores that answer each snoop 400 cycles late (RECALL), so the other slices
       finish their scans long before DONE. No prefetch is in flight at START
     - no prefetch read at any memory port from START to DONE (cycle D is taken from
       ``irq`` with only ``ERR_ENABLE.MNT_DONE`` set), ``PF_DROPPED`` grown by exactly the
       ``PF_ISSUED`` of the operation and ``PF_READS`` unchanged, and after the INVALIDATE
       every line of the readers' pages that no core read since START misses. The test fails
       unless at least one prefetch was issued per two reads, DONE came at least 100 cycles
       after the readers stopped and the held slice's memory writes or snoops had a gap of
       100 cycles or more

``top_pf_mnt_slow`` was also run against the earlier RTL, which dropped queued prefetches
only while a slice had a maintenance op of its own offered or queued and for 7 cycles after.
It failed there at full size and at 256 sets. Once the three unslowed slices had scanned
their sets, from about 2,720 cycles after START at full size and 360 at 256 sets, they fetched
47 to 50 lines each (88 to 90 at 256 sets) before DONE, and 24 lines of the readers' pages were
present after the INVALIDATE. The held slice fetched nothing, although its memory writes and
snoops were up to 3,855 and 383 cycles apart, so the test does not show a prefetch passing in a
gap between the ops of a running walker. ``tb_isl_slice_fe`` and ``tb_isl_maint`` cover that
case.

In the writeback-entry case, partition 1 has way 0 alone, and 16 sets of slice 0 and the
prefetch's set each hold an LLC-dirty line there. With AW held, exactly 14 of 16 misses on
those sets are answered, one per writeback entry not kept for maintenance, and the other two
wait. The prefetch is then dropped with no memory read, and its set's dirty line is not
written. Its line is absent and not busy, no window or limit is enabled, MSHRs are free and
the victim has no holder, so no other row of the drop table applies. The cover
``c_top_pf_drop_wb`` (``dv/sva/isl_tag_pipe_top_sva.sv``) is compiled into the top-level
testbench alone, so the coverage report shows this drop reached at the top level.

In ``top_random``, ``top_random_small``, ``top_random_hot``, ``top_win_random`` and
``top_reconf_stress`` the cores spend part of their actions walking a ring of whole pages,
and COMMITs change the regions (over the ring, the stash pages and the core pages) and
DISTANCE. Now and then a COMMIT tries an illegal setting, which must be refused.
``top_reconf_stress`` turns prefetching off before its census. ``top_random`` and
``top_reconf_stress`` passed on seeds 1 to 3. The self-tests ``selftest_pf_first_beat``,
``selftest_pf_window`` and ``selftest_pf_reset`` run three of the directed tests against the
behavioural home, which has the prefetch registers, the COMMIT refusals and a simple
prefetcher.

The unit and slice testbenches check the prefetcher's parts as follows.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Prefetch checks
   * - ``tb_isl_pf``
     - The prefetcher against a model written from the stream rules, which keeps timestamps
       for LRU and has its own slice hash. At full size about 650,000 checks over 200,000
       random cycles and six directed cases, with 45 COMMITs, 1,763 wraps and 50,955 live
       streams replaced. At the proof size about 508,000 checks. Five faults planted in a
       scratch copy were caught.
   * - ``tb_isl_slice``
     - Issue from beat 0, debited to the stream's partition. Drops for a hit, an open fill, a
       maintenance op, a prefetch 12 cycles after the last op of an operation that is still
       busy (then prefetched once it ends), a parked request, a held partition, every MSHR
       held and a holder in the only way, each with its tag-pipeline reason. A merge before the first beat (S, and
       a later ReadUnique invalidates the merged reader) and a park after it. Full and
       partial stashes over a held fill, and a sweep of stash timings around the last beat,
       4 of whose 10 cancels fall in the install buffer.
   * - ``tb_isl_slice_fe``
     - A model of the queue, the cap and the drop causes, with directed cases for the cap,
       the window, parked requests and maintenance. The model drops the head in every cycle
       after one with the engine's busy bit or a window in OPENING or CLOSING, and the
       testbench raises the busy bit over random spans whose gaps between ops often pass 7
       cycles. The directed cases drop a prefetch offered more than 7 cycles after the last
       op of a busy engine, drop a prefetch waiting at the cap from the cycle after the bit
       rises, and issue one once it falls.
   * - ``tb_isl_maint`` (full size, proof size and three slices)
     - Each slice's busy bit, against the slices that the START fields name, in every cycle
       from the one after START to the one before DONE, whenever an op is offered or
       unanswered, and clear once nothing concerns the slice. Slow answers and a forced
       retry leave cycles with no op offered inside an operation, the longest 123 cycles at
       full size, 29 at the proof size and 206 with three slices.
   * - ``tb_isl_tag_pipe``
     - Every tag-pipeline drop reason, the cancel in the MSHR and in the install buffer, and
       the late counts.
   * - ``tb_isl_mshr`` (full and proof size), ``tb_isl_wb``, ``tb_isl_bw_reg``
     - The prefetch kind, merges before and in the cycle of the first beat, cancels in the
       MSHR, on a held last beat and in the install buffer, installs with and without
       merged targets, and first-beat DECERR with and without a target. The charge fields
       and the read pulse. A debt of 578.75 beats at full size and 141.7 at the proof size,
       repaid on the model's cycle count.
   * - ``tb_isl_cfg``
     - The prefetch registers and every refusal: each region inverted, DISTANCE 0, 1, 2, 16,
       31, 32, 33 and 63, and bad values accepted with nothing enabled. The counters summed
       over the slices with two drops per slice, clears racing events at offsets -3 to 1,
       and saturation.
   * - ``tb_isl_xbar``
     - Every training tap, in order, against the requests sent.

The prefetcher's parts also carry concurrent assertions, which run in their unit testbenches
and in every top-level test. Their covers are listed under Cover points.

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
   * - prefetcher (``dv/sva/isl_pf_sva.sv``)
     - pointers inside their region, a count never above DISTANCE, at most one valid per
       cycle, no valid to a slice whose queue has no room or that holds the stream's
       partition, and an issue pulse equal to the handshake
   * - slice (``dv/sva/isl_slice_fe_sva.sv``, ``dv/sva/isl_tag_pipe_sva.sv``)
     - a prefetch never parks, answers, snoops or takes a grant or a wait-buffer slot, ends
       in exactly one of a drop or an allocation, never takes a pinned way or a way with a
       holder and never issues at the cap. The open prefetch MSHRs never exceed the cap, and
       the queue keeps FIFO order and its room. No prefetch is issued in a cycle after one in
       which the maintenance engine's busy bit for the slice was set (``a_pf_mnt_busy``), and
       no maintenance op is offered or queued without that bit (``a_mt_op_busy``)
   * - maintenance engine (``dv/sva/isl_maint_sva.sv``)
     - each slice's busy bit set from the cycle after START until DONE in every slice the
       operation concerns, while the slice's walker has work and whenever an op is offered
       to it, set without either only in the cycle after START, and clear when DONE is set
   * - MSHR unit (``dv/sva/isl_mshr_sva.sv``)
     - open prefetch MSHRs never above ``P_PF_MSHRS``, a cancelled fill never writes the
       data array or the tags, and no merge after the first R beat
   * - crossbar (``dv/sva/isl_xbar_sva.sv``)
     - the training taps equal the port register
   * - configuration block (``dv/sva/isl_cfg_sva.sv``)
     - the prefetch registers

Prefetcher measurements
~~~~~~~~~~~~~~~~~~~~~~~

``top_pf_ring`` runs at full size with the usual memory. Core 0 reads a ring region of 4,096
lines that no earlier request has touched, one line every 16 cycles, with DISTANCE 16. It
starts at the middle of the region and reads 4,096 lines, so half of its reads come after the
wrap, and it drops each line by Evict once read. A read counts as a hit when its first beat
arrives within 14 cycles. ``top_pf_ring_off`` makes the same reads with no region enabled
and only reports its figures. In it no read after the first eight returned within 14
cycles, and the 99th percentile of the first beat was 91 cycles.

``top_pf_load`` runs cores 2 to 7 as ``top_perf_load`` runs its cores, on lines placed by
stash, while cores 0 and 1 each read a ring region of 4,096 lines, one line every 8 cycles,
with DISTANCE 32. After every 256 lines a reader skips 1,024 lines ahead, so that a new
stream starts and asks for more prefetches than a slice may have open. The latencies of the
two readers are taken out of the read latencies, and the 99th percentile of the rest is held
to 32 cycles.

The prefetch MSHRs of a slice are counted at its memory port. An AR of a line inside an
enabled region, while no ring reader has a read of that line open, is taken as a prefetch
read, and it stays open until both of its R beats are accepted. An MSHR opens before its AR
and closes after its last R beat, so the count at the port never exceeds the prefetch MSHRs
open in the slice. ``top_pf_load`` fails when the count exceeds 8 in any slice, and also when
no prefetch read is seen.

The target of ``top_pf_load`` is stated at full size, so its list line sets ``P_SETS=2048``
and CI runs it in the simulator with ``make test-uncovered``. At 256 sets per slice its
tables and rings do not fit the cache together, and the six cores then miss.
``top_pf_load_small`` makes the same measurement with a working set that fits the build it
runs in, which in CI is the coverage build at 256 sets. The tables of cores 2 to 7 are packed
into consecutive lines, as many per core as ``top_pf_load`` gives each core. Each ring gets
half of the ways that the tables leave, less one way for other lines such as the warm-up
reads, where a way is ``P_SETS`` times ``P_SLICES`` lines and a ring has at most 4,096 lines.
The run before each skip and the skip itself are a sixteenth and a quarter of the ring, as in
``top_pf_load``. At 256 sets the tables take 9,904 lines and each ring 2,048, so that no set
holds more than 14 of them. Before placing the tables, the test counts the lines of each set
by the home slice and set index of every line, and it fails when a set would hold more than
``P_WAYS`` less one. It holds the same two targets as ``top_pf_load`` and runs the same data
and ownership checks. Because an invalid way is taken first, no line of a working set that fits
is ever evicted, so the test also fails when the memory ports see a read outside the rings
while it measures.

``top_pf_rate_256_dirty`` is ``top_bw_rate_256_dirty`` with a prefetch region over the
streams of the four measured cores, enabled after the fill, at DISTANCE 16. Each core reads
consecutive lines, so each trains a stream. The check that every line read came from memory
once allows 16 lines per stream fetched ahead at either end of the window. The test clears the
prefetch counters before it enables the region, and reports their changes over the window from
readings at its start and end. It fails when ``PF_READS`` does not move in the window.

``top_pf_ring_stash`` repeats ``top_stash_ring_large`` with a prefetch region over the ring
at DISTANCE 16. Each transaction is read after its B by the next core in turn, which keeps its
copy, so the readers follow just behind the packet engine and their streams fetch lines that
the engine has not yet written. The stash is held to one beat per cycle and every B of laps
2 to 4 to 20 cycles, and the test fails when ``PF_ISSUED`` stays 0. The checks of
``top_stash_ring_large`` on snoops, memory writes and holders are left out, because a stash
over a prefetch fill writes the line into the way chosen for the prefetch.

These figures were measured with ``make test`` on the RTL with the prefetcher, in cycles
unless stated otherwise. The rows of ``top_pf_load_small`` come from the simulator with its list
line and ``P_SETS=256`` added, the size at which the coverage build runs it.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - Measured
     - Target
   * - ``top_pf_ring``
     - reads after the first eight whose first beat came within 14 cycles
     - 4,022 of 4,088 (98.3%)
     - 95%
   * - ``top_pf_ring``
     - first beat
     - 13 at the median, 13 at the 90th percentile, 15 at the 99th, 58 at most
     - 20 at the 99th percentile
   * - ``top_pf_ring``
     - memory reads
     - 4,096
     -
   * - ``top_pf_load``
     - read hits of the six cores (8,968 samples)
     - 14 at the median, 18 at the 90th percentile, 23 at the 99th, 40 at most
     - 32 at the 99th percentile
   * - ``top_pf_load``
     - reads of the two ring readers
     - 14 at the median, 59 and 62 at the 99th percentile
     -
   * - ``top_pf_load``
     - prefetch reads open in a slice at the memory ports (2,837 prefetch reads)
     - 8 at most
     - 8 at most
   * - ``top_pf_load_small`` (256 sets per slice)
     - read hits of the six cores (8,982 samples)
     - 14 at the median, 18 at the 90th percentile, 24 at the 99th, 35 at most
     - 32 at the 99th percentile
   * - ``top_pf_load_small`` (256 sets per slice)
     - reads of the two ring readers
     - 14 at the median, 65 and 69 at the 99th percentile
     -
   * - ``top_pf_load_small`` (256 sets per slice)
     - prefetch reads open in a slice at the memory ports (2,804 prefetch reads)
     - 8 at most
     - 8 at most
   * - ``top_pf_load_small`` (256 sets per slice)
     - memory reads outside the rings while measuring
     - 0
     - 0
   * - ``top_pf_rate_256_dirty``
     - beats per 1,024 cycles in slices 0 to 3
     - 256.02, 255.91, 256.08, 255.87
     - 250.88 to 261.12
   * - ``top_pf_ring_stash``
     - stash W beats
     - 12,288 in 12,288 cycles (one per cycle, 36.8 GB/s)
     - one per cycle
   * - ``top_pf_ring_stash``
     - B (5,030 samples)
     - 9.7 on average, 14 at most
     - 20 at most
   * - ``top_pf_ring_stash``
     - core read to first beat
     - 15.1 on average, 26 at most
     -

Cover points
------------

The random and directed top-level tests together must hit each of these. Each is a
covergroup bin or a cover property in the top-level testbench.

- Every request type on a hit and on a miss, with each grant class it can get.
- ``SNP_SHARED`` and ``SNP_INV`` answered with and without data, and snoop data arriving
  before and after its answer.
- A back-invalidation of an owned dirty victim, of an owned clean victim that returns no data,
  and of a dirty victim held only by sharers.
- A miss served from a writeback entry, and a miss whose AR waits for a B.
- ``RSP_WRITE_GO`` and ``RSP_WRITE_STALE``, and a WriteBack waiting on a back-invalidation.
- A secondary merge, a merge in the cycle the first beat is steered, and a merge refused for
  its class and for its critical beat.
- Full and partial stash lines on hit and miss, with and without holders, with the pin hint
  with and without pinned ways, a dirty pinned victim, and a refused line.
- A full-line stash recall answered with and without data, and its acknowledgment held back
  by a P5 acknowledgment.
- Stash bursts of each type and size, several IDs in flight, and SLVERR on B.
- SLVERR, DECERR and RUSER poison on each beat of a fill.
- Corrected and uncorrectable data errors, and a scrub dropped for a newer write.
- SRSP messages of two cores to one slice in one cycle, and WDAT beats with a ``HOME_GRANT``
  and with a ``HOME_RANGE`` home tag.
- Each park reason, and a replay caused by the wake flag.
- A full wait buffer, MSHR table, snoop table, grant table and response buffer, and the
  writeback entries down to those kept for maintenance.
- Two critical beats for one core in one cycle.
- A commit under traffic and each reason a commit is refused.
- A reset in mid-traffic and an access in the first cycle after reset.
- Each request in each window state.
- Each offer outcome: a pull delivered, an offer declined, a skip read from ``L2S_SKIPPED``, an
  answer that names no waiting offer, an offer or pull met by a line snoop and by a second
  stash of its line, and a pull granted ``GNT_RO``.
- A line snoop sent with the last SNP credit that the block holds for its core.
- A WriteBack or Evict sent on a core's last REQ credit.
- A partition held and released, a level in debt, a level clipped by a COMMIT, and each kind
  of charge (AR and AW, each debiting, counting only, and to no partition).
- A held read passed over while another request of its core goes to that slice, and a held
  read taken once its hold ends.
- A COMMIT while a partition is held, and a COMMIT refused for each out-of-range field.
- A stream that wraps around its region, a live stream replaced as least recently used,
  streams in both regions, and a prefetch waiting on a full queue and on a held partition.
- Each reason a prefetch is dropped, and the want of a writeback entry for a dirty victim
  also at the top level.
- A merge into a prefetch fill before its first beat, and a late read that parks on one.
- A prefetch fill cancelled by a stash in the MSHR, on its held last beat and in the install
  buffer.
- DECERR on a prefetch fill with and without a merged target.

Target figures and known failures
---------------------------------

``make test`` runs ``scripts/run_tests.py`` on the test lists, ``JOBS`` simulations at a
time, and prints one verdict for each run as it ends, then ``N passed, N failed``. A test
checks most of its target figures like any other outcome. A figure that may be listed as a
known failure is instead printed on a line of its own for the runner to judge, for example:

.. code-block:: text

   FIGURE fill_bw_staggered 0.948 >= 1.000 MISSED  R beats per cycle at the memory port of slice 0, streams in staggered sets

The words are the figure's name, the measured value, ``>=`` or ``<=``, the target and ``MET``
or ``MISSED``, followed by a description. A missed figure is not a failed check, so a test
whose other checks all pass still ends with ``N passed, 0 failed``, and the testbench prints
the number of missed figures after it. These figures are printed this way:

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Target
   * - ``fill_bw_staggered``, ``fill_bw_neighbouring``
     - ``top_fill_bw``
     - one R beat per cycle at the slice's memory port (see Fill bandwidth measurement)
   * - ``isolation_first_beat_p99``
     - ``top_bw_isolation``, ``top_bw_isolation_shared``
     - partition A's first beat at the 99th percentile with B limited at most 115% of its
       figure with A alone

``dv/known_failures.txt`` lists each excused figure as ``RUN:FIGURE`` followed by its reason,
one a line, and every entry also stands in the Known issues document. A run is named as in
its test list, or ``NAME@sSEED`` in ``make regress``. A line that names no figure stops the
runner with exit code 2, because it would excuse every failure of its run. The runner judges
each run as follows, taking the first row that applies:

.. list-table::
   :header-rows: 1

   * - Run
     - Verdict
   * - not ended within ``TEST_TIMEOUT`` (900 s)
     - ``FAIL``, and the runner exits with code 2
   * - a ``FIGURE`` line that does not parse, a figure printed twice, or ``MET`` or
       ``MISSED`` that does not follow from the value and the target
     - ``FAIL``
   * - a non-zero exit (a failed check, an assertion, ``$error`` or ``$fatal``), ``FAIL`` or
       a failed count above 0 in the log, or no ``N passed, 0 failed`` or ``TEST PASSED`` line
     - ``FAIL``
   * - a figure listed for the run that its log does not print
     - ``FAIL``
   * - a missed figure that is not listed for the run
     - ``FAIL``
   * - missed figures, all of them listed for the run
     - ``KNOWN``, counted in neither total
   * - otherwise
     - ``PASS``, with a note for each listed figure that is now met

A timed-out run decides nothing, so ``make mutants`` takes the exit code 2 as a broken run
and never as a kill. It takes any other failing exit as a kill, so a planted fault that
makes a listed test fail a check, or makes any other test miss a figure, is caught. The
surviving planted faults are listed in the same file as ``mutant:ID``, which only
``make mutants`` reads (see Planted faults).

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator, because the
simulator counts no coverage. ``scripts/coverage.py`` builds each testbench once with line
and user coverage, runs the unit and top-level tests of ``dv/tests.txt`` and
``dv/tb/isl_llc_tests.txt`` on those builds, merges the data of the counted runs with
``verilator_coverage`` and counts only the files under ``rtl/``. Testbench code is not
instrumented (``dv/coverage/isl_cov.vlt``). A line is covered when a statement block that
contains it has run. Each arm of an ``if``, each case item and each side of a ``?:`` is a
branch, covered when it has been taken. Both are summed over instances and builds.

The top-level testbench is built once at 256 sets per slice (``P_SETS=256``) instead of
2,048, and each test picks its test, seed and cycle count by plusargs (``+test=``,
``+seed=``, ``+cycles=``). Every other testbench is built once, at the parameters of its
first line in the test list. A test that needs other parameters (the proof-size and
one-slice variants, ``top_err_proto_s1``, and ``top_fill_bw`` and ``top_pf_load``, which
set ``P_SETS=2048`` because their targets are stated at full size) is not run by the coverage
build, which names it in its output. The self-tests are not run either, because they run a
behavioural home in place of the block. ``make test-uncovered`` runs exactly these tests in
the simulator, 19 tests and 28 self-tests, and ``scripts/run_tests.py --uncovered`` takes
their list from the coverage script.

Each run in the coverage build is judged as ``make test`` judges it, so CI runs every test
once, in one of the two builds. The build checks what the simulator run checks:

- concurrent assertions and the bound checkers are on (``--assert``);
- ``$error``, ``$fatal`` and a failed assertion end the run with exit code 1, which fails
  the test;
- the state starts random (``--x-initial unique``, run with ``+verilator+rand+reset+2``),
  seeded by the test's seed;
- each test prints its measurements into its log, ``$(BUILD)/coverage/<build>/<test>.log``.

The verdicts follow the rules of the test runner (see Target figures and known failures), and
the data of the runs judged ``PASS`` or ``KNOWN`` is counted. A ``KNOWN`` run has passed every
check and missed only its listed figures. A run judged ``FAIL`` is not counted, and a run
that wrote no data fails. The builds link ``dv/coverage/isl_cov_fatal.cpp``,
which writes the data of a run that ends in ``$fatal`` before it exits with code 1, and that
data is not counted either.

Verilator has two states only, so an assertion on unknown values (``$isunknown``) and the
check that control outputs are known after reset cannot fail in the coverage build. An
undriven or uninitialised signal shows there as a random value and is caught only if it
changes an outcome. Verilator also starts every variable at random, the testbench's
included, where the simulator starts only the design under test at random and keeps four
states in the testbench. These checks run in ``make test`` and ``make gls``.

The builds are started first, the top level with every job, and each build's tests start as
soon as it is built. ``scripts/coverage.py --build-top`` builds the top level alone. A later
run calls the same build again, which Verilator and make skip while its sources and options
are unchanged, the job count included. ``.ci/run`` builds it first in a lane of its own, which
then runs ``make coverage``, beside the lane of the other steps (see Continuous integration). The
top-level tests listed in ``dv/coverage/long_first.txt`` start first, longest first, then
the other top-level tests by their cycle count, then the unit tests, so that both cores
stay busy to the end. The run prints the time of each build and of its longest runs.

Verilator inlines every task into its caller, and a task that touches the module's variables
cannot be kept out of line. When one ``initial`` block dispatched every test, the whole test
program, with each helper inlined at every call site, became one function, and the time of
Verilator's gate optimization grew far faster than the program. On the release 1.3 tree
Verilator took 1,821 s before any C++ compile, 1,693 s of it in the ``gate`` stage (from
``--stats``, on a machine with other work). The same model with only ``top_req_types`` in its
dispatch took 60 s. Each test now runs in an ``initial`` block of its own, which waits for the
start of the test and checks its name (the ``ISL_TEST`` macro of ``isl_llc_tests.sv``), so
every function holds one test. Verilator then took 198 s of processor time on the same tests,
63 s of it in the ``life`` stage, and the whole top-level build took 1,183 s on two jobs with
2,119 s of processor time, all but 210 s of it in the C++ compile. A new test joins with a line
`` `ISL_TEST("name", test_name()) `` beside the others of its file.

The model of the top-level testbench is compiled at ``-O1`` (``COV_OPT_FAST`` sets another
level for a trial), except its test program, and the unit testbenches at ``-O0``. The test
program is several MB of C++ per test, which takes far longer to compile with optimization
than its runs take without. The top level is therefore built
with ``--output-groups 0``, one object per generated file, and ``dv/coverage/isl_cov.mk``
compiles the files of ``isl_llc_tests`` at ``-O0`` with the header itself in place of the
precompiled one. The following was measured on one generated model, each compile or run
alone on a core of the two:

.. list-table::
   :header-rows: 1

   * - Step
     - ``-O0`` throughout
     - ``-O1``, test program at ``-O0``
   * - Verilator
     - 413 s
     - 413 s
   * - C++ of the fast files, processor time
     - 466 s
     - 1,331 s for the design and 164 s for the test program
   * - ``top_win_random`` (40,000 cycles)
     - 112 s
     - 24 s
   * - ``top_req_types``
     - 5.2 s
     - 1.3 s

Both runs of each test made the same checks and passed. The optimized model takes about
1,000 s more of processor time to build and runs the top-level tests four to five times
faster. In the CI run given under Continuous integration, the 84 top-level runs of the
coverage build took 345 s together and the longest 26 s (``top_l2s_ring_large``). At the
ratio above they would take about 1,600 s at ``-O0``, so on the current tests the two levels
cost about the same processor time in all. ``-O1`` gains as the top-level tests grow.
Earlier, on two shared cores, the top-level build with all of its files at ``-O2`` had not
finished after 38 minutes, and ``tb_isl_slice`` alone took 1,231 s to build at ``-O2``.

Verilator applies ``$assertoff`` to every assertion and cover, whatever scope it names. A
test that turns a port check off therefore counts no cover until it turns it on again.
``top_l2s_proto`` sends its stray offer answers in such a span, so the flag behind
``c_l2s_stray_answer`` stays set once a stray answer has been seen, and the test runs two
cycles with the checks on before it turns off the checks of core 3 to the end. The seven error tests
that write through the RAM probes are part of the run now that the probes read from a copy
of each array.

The run checks three figures and ends with ``N passed, N failed``:

.. list-table::
   :header-rows: 1

   * - Check
     - Target
   * - ``coverage_lines``
     - 90% of the lines of the RTL
   * - ``coverage_branches``
     - 90% of the branches of the RTL
   * - ``coverage_cover_points``
     - every cover property of the testbenches and bound checkers hit

A figure below its target fails the run unless it is listed in ``dv/known_failures.txt`` as
``coverage:lines``, ``coverage:branches`` or ``coverage:cover_points``, in which case it is
printed as ``KNOWN`` with its reason. The passed and failed tests count in the closing line
beside the three checks. You will find the merged data in ``$(BUILD)/coverage/merged.dat``
and sources annotated with their counts in ``$(BUILD)/coverage/annotated``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, with a file pattern,
the source text that marks the excluded lines (``*`` for the whole file, or the start of a
function header for that whole function) and the reason. The run reports a rule that no
longer matches anything. Elaboration-only code is excluded this way: the constant functions
that build the SECDED columns and pick the RAM macros. The simulation models of the PDK's
macros are excluded as a whole.

Verilator counts lines in procedural code only, so continuous assignments are not part of
the line figure, and a line of a generate branch counts only in a build that elaborates it.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Figure
   * - lines of the RTL
     - 3,821 of 3,832
     - 99.7%
   * - branches of the RTL
     - 1,590 of 1,596
     - 99.6%
   * - cover points
     - 122 of 122
     - 100%

These figures come from the run of ``make coverage`` inside ``.ci/run`` on the release 1.2
RTL, with 130 passing runs of the 130 tests that the coverage build runs, the five long
stream tests and the bandwidth limit tests included. The other 19 need other parameters
(proof-size, one-slice, three-slice and four-core variants, ``tb_isl_alloc_4way``, two-entry
and four-core L2 stash tests, ``top_fill_bw``, ``top_err_proto_s1`` and
``top_err_proto_timing_s1``) and run in ``make test-uncovered`` with the 28 self-tests. The
regulator, the crossbar request path and the configuration block have every line and branch
covered. No test failed under Verilator. The lowest file is
``isl_ram_sp`` at 90.0% of branches, and every other file has at least 96% of its lines and branches.

Continuous integration
----------------------

``.ci/run`` installs what the checks use and runs the test command of the README, one make
target at a time. Each target ends with ``N passed, N failed`` or, for lint and elaboration,
counts as one check by its exit code, and the run ends with the sum of all of them.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make lint``
     - Verilator and slang on the full, layout and proof builds
   * - ``make elab``
     - the three builds read by synthesis
   * - ``make test-uncovered``
     - in the simulator, the tests that the coverage build does not run (other parameters and
       the self-tests)
   * - ``make mutants``
     - every planted fault against its test or proof
   * - ``make coverage``
     - every other unit and top-level test, judged as in ``make test``, and the three coverage
       figures
   * - ``make formal-unit``
     - the unbounded unit proofs
   * - ``make formal-ci``
     - the five block-level jobs, two at a time, each counted as passed or failed

A CI run must end within 100 minutes on two cores. ``.ci/run`` runs two lanes side by side.
The first builds the top-level testbench of the coverage step and then runs ``make coverage``.
The second runs the other targets one after the other: ``make lint``, ``make elab``,
``make test-uncovered``, ``make mutants``, ``make formal-unit`` and ``make formal-ci``. Each
target writes its counts to a file that the run adds up at the end, and the first lane's
output is printed when it ends. Each step prints its time. Until release 1.3 the second lane
ran after the other steps had finished, so one core idled while the top-level build ran
alone. That build took most of an hour of Verilator's own time on the release 1.3 tree (see
Coverage), and a run on two cores took 7,240 s.

The run below was made on an earlier tree, whose ``make formal-ci`` ran only ``isl_llc_p124``
and ``isl_llc_p7``, a bounded job of property 7 that is no longer part of ``make formal``. It
ran on a clean clone with an empty HOME under ``taskset -c 2,3``, with other work on the
machine's other cores, took 3,591 s (60 minutes) and ended with 362 passed and none failed:

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - ``make lint``
     - 42 s
   * - ``make elab``
     - 1 s
   * - ``make test-uncovered``
     - 86 s (51 runs: 20 tests and 31 self-tests)
   * - ``make mutants``
     - 1,146 s (158 planted faults)
   * - ``make formal-unit``
     - 410 s (ten proofs)
   * - ``make formal-ci``
     - 1,014 s (``isl_llc_p124`` and ``isl_llc_p7``)
   * - top-level coverage build, in the first lane beside the steps above
     - 2,251 s
   * - ``make coverage``, after the build
     - 1,338 s (147 runs and three figures)

A second run at the same time under ``taskset -c 0,1``, on the tree before the last change
to ``top_pf_drops``, took 3,686 s and ended with 361 passed and none failed. The four window jobs (``isl_llc_p356``,
``isl_llc_p356_close``, ``isl_llc_p356_recall`` and ``isl_llc_p356_sweep``) took 1,339 s of
processor time together, 351 s of wall time on four cores, and all passed with every cover
reached. With those four added to ``make formal-ci``, a run on the same tree under
``taskset -c 4,5`` took 4,696 s (78 minutes) and ended with 366 passed and none failed,
``make formal-ci`` taking 2,518 s of it for six jobs. The known issues give the time of a run
with the five jobs that ``make formal-ci`` runs now. Every further test, planted fault or
proof in CI eats into the margin. ``make test`` is not part of a CI run, because every test
it runs is run once by ``make coverage`` or ``make test-uncovered``. Run ``make test`` for the full suite in the
simulator, with the four-state checks that Verilator cannot make (see Coverage).

Seeds
-----

``make regress`` runs every random top-level test on 20 seeds, outside CI: ``top_random``,
``top_random_small``, ``top_random_hot``, ``top_win_random``, ``top_err_ecc_random``,
``top_err_uncorr_random`` and ``top_reconf_stress``. Each run is named after its test and
seed (``top_random@s17``), takes that seed for the testbench and for the random start of
the design, and keeps its log in ``$(BUILD)/test/NAME@sSEED/run.log``. The runs go in seed
order, every test of a seed together, on ``JOBS`` parallel simulations. You can run part of
the seeds with a range, for example ``make regress REGRESS_SEEDS=8-20``. A test that is not
in the test list fails the run before anything is simulated. A seed can be listed in
``dv/known_failures.txt`` only for a figure that it reports, under its run name
(``top_random@s17:FIGURE``) with its reason, and any other failure of it fails the run.

The table gives the run of ``make regress`` made on the release 1.1 RTL, all 140 runs in one
call with ``JOBS=4`` on four cores beside other work, in about 47 minutes. The random tests
send hinted stashes on this RTL. Every run passed. The 20 seeds of ``top_reconf_stress``
accepted 261 to 455 commits under traffic, against the test's own floor of 200, and had 7 to
42 commits refused for BUSY. On the release 1.0 RTL seed 17 of that test accepted only 132
under traffic and was listed as a known failure, and it accepts 455 now.

On the release 1.3 RTL, whose random tests also enable prefetch regions and limits,
``make regress`` ran all 140 runs in one call with ``JOBS=3`` beside other work, in 58
minutes, and every run passed. The 20 seeds of ``top_reconf_stress`` accepted 219 to 337
commits under traffic. The table below is that of the release 1.1 run.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds run
     - Passed
     - Failed
   * - ``top_random``
     - 1 to 20
     - 20
     - 0
   * - ``top_random_small``
     - 1 to 20
     - 20
     - 0
   * - ``top_random_hot``
     - 1 to 20
     - 20
     - 0
   * - ``top_win_random``
     - 1 to 20
     - 20
     - 0
   * - ``top_err_ecc_random``
     - 1 to 20
     - 20
     - 0
   * - ``top_err_uncorr_random``
     - 1 to 20
     - 20
     - 0
   * - ``top_reconf_stress``
     - 1 to 20
     - 20
     - 0

In the 20 seeds of ``top_err_uncorr_random`` run on the release before, 229 of 400 poisoned
lines reached a core poisoned, and the poison of the rest was cleared first by a full stash
(91 beats), a refill after a clean eviction (183 beats) or a core's store
(35 beats). No partial stash wrote a whole poisoned beat, and no error went into a line that
a core held modified. The reference model clears the poison of a beat that a partial stash
writes in full, as the Interface specification states, and ``top_err_stash_beat_poison``
checks that case directly.

Formal proofs
-------------

At the proof size the formal target checks six of the customer's seven properties, each also
written as a concurrent assertion and run in simulation: a single writer per line, inclusion
of every tracked private copy, no untracked copy outside a window, no two MSHRs for one line,
allocation only into ways the committed generation allows, and pinned lines evicted only by a
stash. A bounded proof states its depth. The seventh, a reply to every request within a
stated depth, is not met, because the block gives no reply bound under load (Interface
specification, section Request outcomes), and no job checks it. Its concurrent twins
(``p7_reply_bound``, ``p7_pull_bound``) run in every top-level test with a bound of 2,000
cycles, which catches a hang and nothing finer. The reply times that the block gives at the
proof size are measured by ``top_bound_cases``, ``top_bound_serial`` and ``top_bound_random``
and given in the known issues.

``make formal`` runs five SymbiYosys jobs on the whole block (``isl_llc``) at the proof size,
each for the properties that share an environment: ``isl_llc_p124`` for properties 1, 2 and
4, and four jobs for properties 3, 5 and 6. The four jobs of
properties 3, 5 and 6 differ only in where their search starts: ``isl_llc_p356`` before a
COMMIT that closes one window and opens the other, and ``isl_llc_p356_close``,
``isl_llc_p356_recall`` and ``isl_llc_p356_sweep`` at three points inside those two
transitions. One search checks every property of its job, which costs little more than a
search for one of them.
The harness (``dv/formal/isl_llc_formal.sv``) drives the ports from two L2 models, a memory, a
stash master and an APB master, and checks the properties that are seen at the ports. Properties of internal state are bound into the tag pipeline and the MSHR unit
(``dv/formal/isl_tag_pipe_formal.sv``, ``dv/formal/isl_mshr_formal.sv``). The concurrent
twins are bound in every top-level test, as described below.

In every job the crossbar's held vector is a free input. The model build cuts the driver of
``bw_hold`` after the simulated start and leaves it to the solver, so properties 1 to 6 are
proved under every pattern of bandwidth holds, whatever the regulators would do.

Every job cuts each slice's prefetch input (valid, line and partition) from the
prefetcher and leave it free, so properties 1 to 6 are proved under every pattern of
prefetches that the queue's handshake allows. The harness (``PF_FREE``) assumes a valid only
while the queue has room and a legal line, and adds three covers that must be reached: a
prefetch MSHR allocated, a prefetch dropped and a late demand read.

Each job builds its model once. The build simulates reset, the tag walk and a fixed preload
for the job's own number of cycles, and the search starts from the state they reach, so a
depth counts cycles after the preload. In its first cycle the search asserts that the
preload left the state the job is meant to start from. A check or cover is sampled on the
clock edge, so the solver reports it one step after the cycle whose state it saw. Two tasks
then run side by side on the model:

- a cover task (smtbmc with yices), in which every cover statement of the run must be
  reached within its depth, and an unreached one fails the task;
- a bounded check of the properties (``abc bmc3``), which the model is lowered to gates for.

The job passes only when both tasks pass and at least one cover was reached, and an
undecided task, a model that does not build or a harness that no longer elaborates against
the RTL fails it. You will find the logs and any counterexample under
``$(BUILD)/formal/<run>``.

Preload
~~~~~~~

The preload gives the search a cache that already holds lines, so that snoops, victims with
owners and window transitions are reached within a few cycles. Each step takes 32 cycles,
and each of the first 16 leaves the block idle again. Lines are named by page, tag and set.

.. list-table::
   :header-rows: 1

   * - Step
     - Effect
   * - COMMIT of pinned way 3 and window 0 over page 1
     - window 0 OPEN, window 1 CLOSED
   * - ReadUnique by core 0 of (0, 0, 0) and by core 1 of (2, 0, 0)
     - both exclusive owners in set 0, the second line in the range of window 1
   * - ReadShared of (0, 1, 0) by core 0, then by core 1
     - both cores hold it S after a SnpShared
   * - a full-line stash of (3, 0, 0) with the pin hint
     - pinned way 3 of set 0 holds an LLC-dirty stash line, so set 0 is full
   * - ReadShared by core 0 of (1, 0, 1) and ReadUnique by core 1 of (0, 0, 1)
     - core 0 holds an RO copy in window 0, core 1 owns a line of set 1
   * - shadow ``WIN_EN`` set to window 1 only, shadow ``MASK[0]`` set to ways 2 and 3
     - one COMMIT closes window 0, opens window 1 over page 2 and moves partition 0 off
       ways 0 and 1
   * - ReadShared by core 1 of (1, 0, 2), with memory holding R from here
     - a read of window 0 waits on memory, and its fill will grant RO
   * - the staged COMMIT
     - window 0 CLOSING, window 1 OPENING
   * - memory releases R at the next step
     - core 1 gets its RO grant after the SnpRangeInv marked the read, and window 1 drains

Sets 2 and 3 stay empty until the read of (1, 0, 2), so misses there start as from reset.
The first 16 steps end 526 cycles after the first clock, counting reset, with the last
COMMIT staged but not written. ``isl_llc_p124`` and ``isl_llc_p356`` start there. The
window-transition jobs start later in the same script, at the points below.

In ``isl_llc_p124`` the last step also writes two full lines with the L2 hint and no pin
hint, so that the run starts with the L2 stash under way. An offer from scratch takes about
14 cycles from the stash's AW to the ``SNP_STASH`` and a pull about 16 more to its last beat,
which is beyond the depth of the run.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 507
     - stash AW of (0, 0, 2) naming core 0
   * - 512
     - stash AW of (0, 0, 3) naming core 1
   * - 521, 522
     - ``SNP_STASH`` at core 0, which accepts with ID 1
   * - 526
     - ``SNP_STASH`` at core 1, where the search starts and chooses the answer
   * - 538
     - last beat of core 0's pull (``GNT_E``), step 12 of the search, unless the search
       delays it

The check of the start state of this run asks for core 0's pull to be outstanding and the
offer to core 1 to be on its snoop port. Each stashed line takes a way of set 2 or 3, so the
other ways of those sets start invalid.

Window transitions
~~~~~~~~~~~~~~~~~~

``make formal-walk`` builds the harness and the RTL as the jobs do, without their checks, and
simulates them with yosys ``sim`` for 720 cycles, with the preload script driving every input
through the COMMIT and both transitions. It prints each
step with its cycle, and the state that each job of properties 3, 5 and 6 starts from, and
fails if window 0 never reaches CLOSED or window 1 never reaches OPEN. It takes about
3 minutes of one core, and reported the following cycles on the release RTL, counted like the
start points from the first clock. The slice edge registers of SRSP and WDAT (Architecture,
section Slice edge) moved every step after the first range acknowledgment one cycle later
than in the walk that the depths were first chosen from.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
     - After COMMIT
   * - COMMIT accepted on APB
     - 561
     - 0
   * - window 0 shows CLOSING and window 1 OPENING
     - 563
     - 2
   * - SnpRangeInv at both cores
     - 567
     - 6
   * - both range acknowledgments, core 1's read marked, core 0's RO copy dropped
     - 568
     - 7
   * - window 0 CLOSED
     - 572
     - 11
   * - window 1 drained, after the held read
     - 594
     - 33
   * - core 1's RO grant, and the barrier go for window 1
     - 595
     - 34
   * - SnpRangeRecall at both cores
     - 599
     - 38
   * - core 1 drops its copy of (2, 0, 0), both range acknowledgments
     - 600, 601
     - 39, 40
   * - sweep of the four sets starts
     - 605
     - 44
   * - sweep done
     - 618
     - 57
   * - window 1 OPEN
     - 619
     - 58

Window 1 waits in its drain for core 1's read, which the script holds on memory. From the
barrier go to OPEN takes 24 cycles, 14 of them for the sweep. The depths of the jobs below
were chosen from these figures, so that the fastest path to each transition's end lies
inside the cover depth.

.. list-table::
   :header-rows: 1

   * - Job
     - Start cycle
     - Start state
     - In the walk
   * - ``isl_llc_p356``
     - 526
     - window 0 OPEN with core 0's RO copy of (1, 0, 1), window 1 CLOSED, the COMMIT staged
     - the COMMIT is left to the search, and in the walk window 0 is CLOSED 13 cycles after
       the APB write of the COMMIT starts
   * - ``isl_llc_p356_close``
     - 564
     - window 0 CLOSING before its SnpRangeInv leaves the slice, core 0's RO copy in it,
       core 1's ReadShared of (1, 0, 2) waiting on memory, window 1 settling
     - CLOSED 8 cycles later
   * - ``isl_llc_p356_recall``
     - 596
     - window 1 OPENING, drained and past the barrier, before its SnpRangeRecall, core 1
       owning (2, 0, 0) in it, window 0 CLOSED
     - OPEN 23 cycles later
   * - ``isl_llc_p356_sweep``
     - 608
     - window 1 OPENING with its recall acknowledged, four cycles into the sweep
     - OPEN 11 cycles later

After the start every input is free again. The L2 models may then keep a copy dirty through
the recall and write it back, and memory answers the held read at will, so the search can
also take orders that the script does not, for example the held read answered before the
SnpRangeInv reaches core 1. A COMMIT issued during a transition is refused, so the three later
jobs cannot change the configuration again within their depth.

The check of the start state was seen to fail: a model of ``isl_llc_p356_close`` built from
cycle 580, where window 0 is already CLOSED, fails it at step 1 of a bounded check of depth 3,
run by hand with the commands of the make rule.

Environment
~~~~~~~~~~~

Requests use 32 lines: pages 0 to 3, two tags per page and the four sets, so every set can
overflow and each window covers a quarter of the lines.

The L2 models follow the L2 rules of the Interface specification for every line. They keep
the state of each of their copies (S, E or RO) and send only the requests that state
allows, answer every snoop in the next cycle from that state (with data from an owner that
chooses to be dirty and from a line with a WriteBack outstanding), drop RO copies and mark
outstanding ReadShared requests on SnpRangeInv, and on SnpRangeRecall drop clean copies at
once, write back the copies they choose to keep dirty and acknowledge when none is left.
CompAck and WDAT beats follow within two cycles.

A ``SNP_STASH`` is answered in the next cycle like a line snoop. The L2 accepts only when it
holds no copy of the line, has no request outstanding on it (one issued in the same cycle
included) and the ID that the solver picks for the accept is free, and it may decline any
offer. It declines every line outside the 32 above, which a two-beat stash burst can reach
by crossing a line boundary. From the cycle of the accept the harness follows the pull as a
ReadShared of the line with that ID: it counts against the two requests of its core,
SnpRangeInv marks it, and its grant makes a copy like any other. The harness also asserts
that every ``SNP_STASH`` carries ``snp_limit`` 0 and a ``HOME_SNOOP`` tag whose index is an
offer entry, and that no other snoop opcode appears.

The memory accepts AR and AW with any backpressure and answers from the cycle after the
handshake on, one burst at a time in any ID order. Every R beat carries any response but
EXOKAY, so SLVERR, DECERR and RUSER poison can land on either beat. Every B carries OKAY or
SLVERR. The stash master sends bursts of one or two beats of any size and burst type, any
AWUSER hint, and strobes chosen per group of eight bytes, so partial and multi-beat lines are
written. The L2 hint can name either core or a core number that does not exist. The APB master writes any value to the shadow masks of partitions 0 to 3, the
pinned ways, both windows, COMMIT, and the maintenance registers, so commits, window changes
and maintenance operations are issued at will.

The harness still leaves out the following, each for the reason given.

- Each core keeps at most two requests open, of its 16 credits. Every further request
  widens the state that the search has to cover, and two per core are enough for two
  requests to meet on one line or one set from each core.
- Data is a free 16-bit pattern repeated over each beat. None of the properties depends on data values, and free data on every bit made
  the search several times slower.
- Run ``isl_llc_p124`` makes no APB writes, so its configuration stays
  as the preload left it (pinned way 3, window 0 OPEN). Commits, window changes and
  maintenance operations are searched by the jobs of properties 3, 5 and 6, because each APB
  write takes three cycles of a depth that is short already.
- There is no reset after the preload and no error written into the arrays. Reset in
  mid-operation and ECC and parity errors are checked in simulation.
- The search starts from the preloaded state, so it does not reach states whose history
  needs more cycles than the depth, for example a cache whose every set is full.
- An offer made inside the search is answered there, but its pull cannot reach its grant
  within the depth, so the grant of a pull is searched only for core 0's pull from the
  preload and for an accept of the offer to core 1 early in the search. Properties 1 and 2
  are checked for pulls within that reach.
- An L2 answers an offer only in the next cycle, never accepts with an ID it has
  outstanding and never sends an answer that names no waiting entry. The slower answers that
  the L2 rules allow and the protocol errors are left to simulation.
- The jobs of properties 3, 5 and 6 start from the preload without offers, so an offer or a
  pull appears in them only when the search stashes a hinted line early enough.

Results
~~~~~~~

Each job was run with its make target (``make formal-<job>``), one job at a time with its two
tasks side by side, on a machine shared with other jobs, and ``make formal`` was not run as a
whole. The CPU time is the user and system time of the make target, over the model build and
both tasks. Most of it goes to the model build and to the lowering for ``abc bmc3``. In the
four jobs of properties 3, 5 and 6 the bounded search itself took under a minute.

.. list-table::
   :header-rows: 1

   * - Property
     - Run
     - Check
     - Covers reached (step)
     - CPU time
   * - 1 single writer: no exclusive line with a second presence bit, no E grant beside
       another grant for the line, and at the ports no S, E or RO copy beside an exclusive one
     - ``isl_llc_p124``
     - bounded, depth 18, pass
     - a snoop answered with data (11), a back-invalidation of an owner that returns data
       (15), a stash recall (11), a core WriteBack meeting a snoop to its line (11), and the
       offer covers below
     - 11.9 min for the run
   * - 2 inclusion of one freely chosen line, followed at the ports
     - ``isl_llc_p124``
     - bounded, depth 18, pass
     - as property 1
     - as property 1
   * - 3 an RO grant only for a line in a window that is not CLOSED, or for a read that a
       SnpRangeInv marked, no S or E copy in an OPEN window, no RO copy outside a window
       that is not CLOSED
     - the four jobs of properties 3, 5 and 6
     - bounded, pass in every job, see the table below
     - see the table below
     - see the table below
   * - 4 no two MSHRs for one line
     - ``isl_llc_p124``
     - bounded, depth 18, pass
     - a secondary merge (14), a stash at P5 on a line with a core fill open (14)
     - as property 1
   * - 5 every victim within the mask of the generation the op read
     - the four jobs of properties 3, 5 and 6
     - bounded, pass in every job
     - in ``isl_llc_p356``: a core fill whose way left the active mask of its partition by a
       commit after its lookup (10)
     - as property 3
   * - 6 pinned lines replaced only by a stash
     - the four jobs of properties 3, 5 and 6
     - bounded, pass in every job
     - in ``isl_llc_p356``: a stash with the pin hint whose victim is a valid pinned line
       (10), a core miss in a set whose unpinned ways are all valid (8)
     - as property 3
   * - 7 a reply to every request within a stated depth
     - none
     - not met, the block gives no reply bound (see above)
     -
     -

The jobs of properties 3, 5 and 6 start from the points given in the section Window
transitions and check all three properties. Every cover of each job was reached.

On the release 1.3 RTL, with each slice's prefetch input free in the five jobs of properties 1
to 6, those five jobs and ``isl_llc_p7`` passed at the depths above with every cover reached.
``isl_llc_p124`` reached 12 covers, among them a prefetch MSHR allocated, a prefetch dropped
and a late demand read, and ``isl_llc_p356`` reached the same three prefetch covers among its
10. The three jobs that start inside a window transition cannot reach the tag pipeline with a
prefetch, because the queue drops every prefetch while a window of the slice is OPENING or
CLOSING, so each covers a queue drop instead (3 covers in ``isl_llc_p356_close``, 4 in each of
the other two). ``isl_llc_p7`` reached its 4 covers. ``make formal-ci`` took 19 minutes of wall
time and 34 minutes of CPU for ``isl_llc_p124`` and ``isl_llc_p7``, the two jobs it ran then,
against 26 minutes of CPU on the release 1.2 RTL, because the free prefetch input widens the
search of ``isl_llc_p124`` (its bounded task alone took 19.8 minutes of process time). The
three window jobs that start inside a transition took 11 minutes of wall time and 35 minutes of
CPU side by side, and ``isl_llc_p356`` about 14 minutes of process time for its two tasks. All
runs were made on the shared machine beside other work.

.. list-table::
   :header-rows: 1

   * - Job
     - Cover depth
     - Covers reached (step)
     - Bounded check
     - CPU time
     - Wall time
   * - ``isl_llc_p356``
     - 16
     - a window closing while a core holds an RO copy (5), a read in flight as a window
       closes (5), an RO grant (15), window 0 reaching CLOSED (14), and the covers of
       properties 5 and 6 above
     - depth 16, pass
     - 13.2 min (12.6 before the L2 stash)
     - 8.4 min (9.6)
   * - ``isl_llc_p356_close``
     - 10
     - an RO grant used once by a read that the SnpRangeInv marked (6), window 0 reaching
       CLOSED (9)
     - depth 16, pass
     - 8.0 min (9.5)
     - 6.4 min (9.8)
   * - ``isl_llc_p356_recall``
     - 25
     - a SnpRangeRecall waiting on the WriteBack of a dirty copy (5), an RO grant (15),
       window 1 reaching OPEN (24)
     - depth 18, pass
     - 12.8 min (13.3)
     - 8.3 min (8.3)
   * - ``isl_llc_p356_sweep``
     - 19
     - window 1 reaching OPEN (12), a ReadUnique or CleanUnique in the window refused with
       an error response (14), an RO grant (15)
     - depth 18, pass
     - 13.0 min (12.3)
     - 7.7 min (10.7)

The figures of this table are from the release 1.1 RTL, the four jobs run with their make
targets in one call, one after the other, on two cores beside other work, with the times of
the runs before the L2 stash in brackets. The
jobs start from the preload without offers, as before. Window 0 now reaches CLOSED one step
later in ``isl_llc_p356`` and ``isl_llc_p356_close`` and window 1 OPEN one step later in
``isl_llc_p356_sweep``, and every cover stays within its depth. ``make formal-walk`` was not
run again, so the cycles of the walk above are those of the release RTL, and the check of the
start state passed in all four jobs.

Property 3 is therefore checked across both transitions. ``isl_llc_p356`` and
``isl_llc_p356_close`` check window 0 from OPEN through CLOSING to CLOSED, the second with an
RO copy and a read of the window in flight. ``isl_llc_p356_recall`` checks window 1 from
just before its SnpRangeRecall through the recall into the sweep, and ``isl_llc_p356_sweep``
from inside the sweep into OPEN, up to 6 cycles past it on the fastest path. None of the
four searches reaches both ends of the opening, which takes 23 cycles from the barrier go,
and the bounded checks stop where the search time roughly triples with each further cycle.
The points in between are chosen from the preload script, so a transition is checked only
from the states that script reaches, with every input free from its start on. No run reached
an unbounded proof.

The cover depth of ``isl_llc_p356_sweep`` was 16 in its first run, which failed because the
RO grant was first reached at step 16. It is now 19.

The first run of property 1, in an earlier harness, found a fault that simulation had missed:
a ReadShared whose lookup hit an MSHR merged into it after the MSHR was freed at its last beat
and given to another line, so two grants for one line were outstanding, one of them E. The
tag pipeline now refuses a merge into an MSHR that was free at any point after the lookup,
and ``tb_isl_tag_pipe`` checks that case. The runs of this harness found no fault.

CI runs the five jobs (``isl_llc_p124``, ``isl_llc_p356``, ``isl_llc_p356_close``,
``isl_llc_p356_recall`` and ``isl_llc_p356_sweep``) with ``make formal-ci``, two at a time
under two make jobs, so that their tasks share the two cores. ``make formal`` runs the same
five jobs and the unit proofs. No job checks property 7. Run ``make formal`` before a release
and after any change to the tag pipeline, the MSHR unit, the snoop engine or the window
controller.

Earlier runs of this harness gave the following results. On the release 1.1 RTL, when
CI ran only ``isl_llc_p124`` and ``isl_llc_p7``, the two passed again with every cover
reached, in 26 minutes of CPU together (14.5 and 11.5) and 19 minutes of wall time on two
cores, one job after the other. Side by side under ``taskset`` on two cores of a shared
machine, they took 680 s of wall time, with 270 s to 470 s of process time per task. On the
release 1.1 follow-up RTL the four window jobs passed with every cover reached
(``make -k -j4`` under ``taskset -c 4-7``, 8 minutes of wall time and 28 minutes of CPU). On
the release 1.2 RTL, with the held vector free, they passed again with every cover reached
(``make -k -j4`` under ``taskset -c 2-7`` beside other work, about 15 minutes of wall time),
and ``isl_llc_p124`` and ``isl_llc_p7`` passed with every cover reached under their own make
targets.

The figures above were measured on the RTL before the slice edge registers of SRSP and WDAT. On
the release RTL the six jobs of that time, the five above and ``isl_llc_p7``, were run again
with ``make -j2 -k formal`` on four shared cores. Five passed with every cover reached.
``isl_llc_p356_recall`` failed its cover task at depth 24, because window 1 now reaches OPEN at
step 24, one step later. With its cover depth raised to 25 it was run again with
``make formal-isl_llc_p356_recall`` and passed with every cover reached (cover task 654 s,
bounded check 360 s of processor time). The other jobs kept their depths, and their tasks took
231 s (``isl_llc_p7`` cover) to 610 s (``isl_llc_p124`` bounded check) each.

Offers and pulls
~~~~~~~~~~~~~~~~

``isl_llc_p124`` starts from the preload with offers (see Preload) and carries three covers
of the L2 stash, which fail the cover task if unreached: an offer declined, a line snoop to a
core while a pull of that core is outstanding, and the last data beat of a pull. The snoop
cover takes a snoop of any line, because a snoop of the pulled line itself needs a stale
presence bit, which the run does not reach. On the release 1.1 RTL the job was run with its
make target, its two tasks side by side, at the depths it had before the L2 stash, inside a
run of ``.ci/run`` limited to two cores (``taskset -c 0,1``).

.. list-table::
   :header-rows: 1

   * - Run
     - Depths (cover, bounded)
     - Result
     - Offer covers reached (step)
     - CPU time
     - Wall time
     - CPU time on the release RTL
   * - ``isl_llc_p124``
     - 16, 18
     - pass, 9 covers reached
     - declined (2), snoop meeting a pull (11), pull granted (13)
     - 14.5 min
     - 11.6 min
     - 14.3 min

No depth had to grow. The pull from the preload ends 16 cycles after its accept, unloaded.
The bounded search itself took 50 s of the job's tasks, and the rest went to the model build
and the lowering.

The first run of ``isl_llc_p124`` with offers failed on a check of the harness itself, which
asked every ``SNP_STASH`` to name one of the 32 lines. A two-beat stash burst had crossed into
a line outside them, which the block offered as the Interface specification requires. The
check was narrowed to the limit and home tag, and the L2 models now decline such lines.

Concurrent twins
~~~~~~~~~~~~~~~~

Every property is also written as concurrent SVA and runs in every top-level test, at full
size. The twins of properties 2, 4, 5, 6 and 7 and of the half of property 1 that concerns
the line state are in ``dv/sva/isl_llc_formal_sva.sv``. Property 3 and the half of property 1
that is seen at the ports are checked by ``isl_llc_copies_sva`` in
``dv/sva/isl_llc_ports_sva.sv``, which follows every private copy from the core ports. One
instance of it inside ``isl_llc_ports_sva`` checks both. The bind of the top-level tests
connects it to the window states, generations and window registers of the block and turns
the checks of property 3 on. The self-tests and the gate-level runs, which have no such
signals, tie them off and check property 1 only (``make gls`` has not been run with it).

The twins of properties 2 and 7 and the copy checker follow pulls as well. They keep the line
of each ``SNP_STASH`` by core and home tag, and an ``SRSP_STASH_ACCEPT`` that names an offer
sent to its core opens a ReadShared of that line with the accepted ID. Its last response must
come within the same bound as a request's, counted from the accept (``p7_pull_bound``), and
its grant makes a copy like any other. An answer that names no offer opens nothing, because
the block drops it.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
     - Fails when
   * - ``u_isl_llc_ports_sva.u_copies.a_single_writer``
     - 1
     - a beat of a ``GNT_E`` grant reaches a core while another core holds a copy of the
       line, or a beat of a ``GNT_S`` or kept ``GNT_RO`` grant while another core holds it E
   * - ``u_isl_llc_ports_sva.u_copies.a_ro_grant_in_window``
     - 3
     - a ``GNT_RO`` beat is for a line with no window that its home slice shows other than
       CLOSED, and its ReadShared was not marked by a SnpRangeInv
   * - ``u_isl_llc_ports_sva.u_copies.a_no_tracked_copy_open``
     - 3
     - a core holds an S or E copy of a line in a window that its home slice shows OPEN
   * - ``u_isl_llc_ports_sva.u_copies.a_no_ro_copy_closed``
     - 3
     - a core holds an RO copy of a line that no window covers in a state other than CLOSED

The checker takes a copy at the last beat of a data grant and at a dataless grant. An RO
grant to a ReadShared that a SnpRangeInv reached while it was outstanding is used once and
not kept, which is the allowance the Interface specification makes for a read in flight when
a window closes. A request in the same cycle as the SnpRangeInv counts as outstanding. A copy
is dropped when its Evict is sent, at ``RSP_WRITE_GO`` or ``RSP_WRITE_STALE``, and at
``SNP_INV``, and ``SNP_SHARED`` turns E into S. A SnpRangeInv drops the core's RO copies in
its range at once. A SnpRangeRecall drops every copy of its range at that core's
``SRSP_RANGE_ACK``, the latest moment the L2 rules allow, so a copy counts until then. Within
a cycle, requests and range acknowledgments are taken first, then RDAT, then snoops, which is
the order of the L2 models.

A window is taken in the state that the line's home slice shows (the signal behind
``WIN_STATE``), over the base and limit that the commit of the generation the slice reports
in ``SLICE_GEN`` set. Grants are checked at every beat, and every copy is checked again
whenever a slice changes a window state or its generation. At the end of a test the checker
prints how many grant beats and RO beats it checked, how many RO beats went to marked reads,
how many window scans it made and how many copies range recalls dropped.
``top_win_close_read`` gives an RO grant to a marked read while its window is CLOSING, and
``top_win_close_late_ro`` gives one after the window is CLOSED.

Each twin was seen to fail on a copy of the checker with one fault planted in its tracking,
run outside the repository and not committed. The line-by-line match of offers in the random
tests (see L2 stash measurements) was seen to fail the same way, on a copy of the testbench's
offer monitor that logs every second ``SNP_STASH`` with the line of the one before. That
offers one line twice and another not at all and leaves every total unchanged.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Test
     - First failure
   * - ``SNP_INV`` does not drop the copy
     - ``top_two_upgrades``
     - ``a_single_writer``
   * - no window is taken as open for an RO grant
     - ``top_window``
     - ``a_ro_grant_in_window``
   * - SnpRangeInv marks no read
     - ``top_win_close_late_ro``
     - ``a_ro_grant_in_window``, then ``a_no_ro_copy_closed``
   * - ``SRSP_RANGE_ACK`` of a recall drops nothing
     - ``top_window``
     - ``a_no_tracked_copy_open``
   * - SnpRangeInv does not drop RO copies
     - ``top_window``
     - ``a_no_ro_copy_closed``
   * - every second offer logged with the line of the offer before
     - ``top_random``
     - the line-by-line match, with 390 of 1,651 offers matching no hinted line write and 390
       lines written OKAY left without an offer or a skip, while the totals check passed
       (1,651 offered, none skipped, for 1,651 hinted lines)

Unit proofs
~~~~~~~~~~~

The block runs above are bounded, so each property is also proved, where it can be, without
a bound on the unit that holds its state. Property-directed reachability on the whole block
was tried for properties 4 and 5 and never started, because the model export refuses the
unknown initial values that the reset walk leaves, and that route was not pursued further.

``make formal-unit`` runs one SymbiYosys job per unit from ``dv/formal/unit``, and
``make formal`` runs them as well. Each proof is at the proof size, starts in reset, and
leaves every input of the unit free except where a contract constrains it.

A contract is a rule that a neighbour keeps at the unit's inputs. The unit proof assumes it,
and the top-level testbench asserts it on the running block through
``dv/formal/unit/isl_unit_contracts_bind.sv``, so every top-level test checks every contract.
Each contract module takes a ``P_ASSUME`` parameter, which makes its rule an assumption when
set and a concurrent assertion otherwise. The configuration contract is also proved on the
configuration block itself. The other contracts are checked only in simulation, and at block
level they hold only as far as the top-level tests reach.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit, run
     - Result, engine
     - CPU time
     - Helper invariants
     - Contracts assumed, and what they leave out
   * - 1, first half: a valid exclusive way has one presence bit at most, in every tag write
     - ``isl_tag_pipe``, ``isl_tag_excl_unit``
     - unbounded, k-induction (depth 6, smtbmc with yices)
     - 7 s
     - none
     - An install that grants E names one core at most (install contract). Every set read
       at P2 keeps the rule. The second assumption is discharged by the assertion on every
       P5 write, because the tag array returns only what P5 wrote, so it leaves out tag upsets
       and the array's contents before the reset walk.
   * - 3, window controller part: a window shows OPEN only while it is enabled and after its
       recall, leaves CLOSED only towards OPENING, and becomes CLOSED only as the invalidate
       of its own range completes
     - ``isl_win_ctl``, ``isl_win_ctl_unit``
     - unbounded, property-directed reachability (abc pdr)
     - 1 s
     - none given, the engine finds its own (k-induction to depth 4 does not close)
     - The snoop engine completes only the range snoop it accepted and names its window
       (range snoop contract). What the L2s do with the snoop, and the tag pipeline's RO
       grants, are left out.
   * - 3, tag pipeline part: an RO grant goes only to a core read whose line lay, at P2, in
       a window that showed OPENING or OPEN, and a tag write that grants RO leaves the way
       with no presence bit
     - ``isl_tag_pipe``, ``isl_tag_ro_unit``
     - unbounded, k-induction (depth 6)
     - 7 s
     - none
     - none. The window states are free inputs, so the result holds whatever the window
       controller does, and the controller's own part is the row above.
   * - 4: no two MSHRs for one line
     - ``isl_mshr``, ``isl_mshr_unit``
     - unbounded, k-induction (depth 2)
     - 4 s
     - none
     - The tag pipeline allocates only an entry that is free or freed in that cycle, and only
       for a line that no other live entry holds (MSHR allocation contract). The lookup and
       the hazards between P2 and P5 are therefore left to the contract.
   * - 5 and 6 in the allocator: the victim lies in the partition mask less the pinned ways,
       or in the pinned ways for a pinned stash, and a pinned way is chosen only for a pinned
       stash
     - ``isl_alloc``, ``isl_alloc_unit``, at the proof size and at full size
     - unbounded, the allocator has no state
     - 2 s
     - none
     - none
   * - 5 and 6 in the tag pipeline: the active set is the one committed under its
       generation, every tag write gives a new line to one way at most, within the masks the
       op read at P2, and a pinned way takes a new line only for a pinned stash
     - ``isl_tag_pipe``, ``isl_tag_alloc_unit``
     - unbounded, k-induction (depth 6)
     - 8 s
     - the active generation trails the committed one by one at most, and the allocator's
       masks at P3 are those its op read at P2
     - A commit raises the generation by one and nothing else changes the committed masks,
       pinned ways or windows (configuration contract). The generation checked is chosen
       freely by the solver, so the result holds for every generation.
   * - 5: the configuration contract
     - ``isl_cfg``, ``isl_cfg_unit``
     - unbounded, k-induction (depth 2)
     - 1 s
     - none
     - none
   * - bandwidth level bounds: an enabled partition's level never exceeds BURST and never
       falls below ``-D`` beats, and the hold is set exactly while the level is below one
       beat
     - ``isl_bw_reg``, ``isl_bw_reg_unit``, at the proof size and at full size
     - unbounded, k-induction
     - 6 s
     - the registered settings of an enabled limit are in range
     - Committed limits are in range, as the COMMIT refusal keeps them, and the debiting beats
       charged since the level was last at one beat or more total at most ``D``, which the
       credit count of the cores bounds. ``D`` is 592 beats at full size and 148 at the proof
       size. The top-level checker asserts the same bounds in every test.
   * - crossbar hold: no read is taken for a slice from a queue while its partition is held
       by that slice
     - ``isl_xbar_req``, ``isl_xbar_hold_unit``, at full size
     - unbounded, k-induction (depth 3)
     - 8 s
     - none
     - Requests follow the credit rules. The held vector and the requests are free.
   * - prefetcher: every stream's pointers lie inside its region, its count never exceeds
       DISTANCE, at most one prefetch issues per cycle, and none goes to a slice whose queue
       has no room or that holds the stream's partition
     - ``isl_pf``, ``isl_pf_unit``, in three tasks: the proof size, 8 cores with 2 streams
       each and 4 slices at ``P_PA=16``, and covers at 2 cores, 2 streams and 2 slices
     - unbounded, k-induction at the proof size and abc pdr at 8 cores. The cover task
       reaches a wrap, a live stream replaced, both regions, a wait on room and a wait on a
       hold
     - about 1 s (proof size), about 9 min (8 cores)
     - the settings registered and in use are in range, and a registered training read lies
       in its region
     - A COMMIT changes the settings with a new generation only, and enables only regions
       whose base is at most their limit, with DISTANCE in range. The full 34-bit line
       address is not proved, because k-induction at that width did not finish in about
       25 minutes.
   * - 1, second half (no E grant beside another grant for the line), and 2
     - none
     - bounded only, by the block runs above
     -
     -
     - Inclusion needs the L2s' answers to snoops, and the second half of property 1 the
       grant table and the MSHR merges.
   * - 7
     - none
     - no proof, not met (see Formal proofs)
     -
     -
     - The block gives no reply bound to prove.

The CPU times are user time on one core, measured with ``make formal-unit-<run>``. The nine
runs other than ``isl_pf_unit`` together take under a minute. Each of those nine proofs was
seen to fail on a copy of its unit with a one-line fault: the allocator offering pinned
ways to a core, an MSHR allocation that lands in two entries, a commit that does not raise
the generation, an active set that misses a commit, a read hit that always marks the line exclusive, a window that closes
without its invalidate, and an RO hit that sets a presence bit.

``dv/sva/isl_alloc_gen_sva.sv`` is bound into the tag pipeline of every slice and runs in
every top-level test. It keeps the masks and pinned ways of every generation as the
configuration block commits them, follows the generation each op read at P2 down to P5, and
finds the ways that take a new line in each tag write by comparing the written set with the
one the op read. Every such way must lie within the masks of exactly that generation, even
where a later commit has already arrived, and a way pinned in that generation must be taken
only by a stash with the pinned hint. It also asserts that a generation's masks never change
without a commit. At the end of a test it prints how many allocations it checked and how
many of them had a later commit in between. In the 55 top-level tests of ``make test`` it
checked 81,360 allocations, 20 of them with a later commit in between.

A copy of the allocator that ignores the pinned hint (``al_use_pinned`` taken from the pinned
ways alone) makes it fail ``top_pinned_overwrite``, and a copy that gives the pinned ways to
every partition makes it fail ``top_random``.

Planted faults
--------------

``make mutants`` checks that the tests catch real faults. ``dv/mutants/mutants.tsv`` lists
deliberate one-line test bugs, never part of the product, each with its old text, new text
and catching tests. ``scripts/mutants.py`` draws the lines with ``shuf`` across the units,
each unit's share in proportion to its lines of logic and about half in control logic, and
takes each fault from a fixed list of operators. Each row is applied to a copy of the RTL.
The simulator first builds every catching test on the copy without running it, and a row
that does not build is reported as broken, never as caught. The tests then run, and a row
whose tests still pass is a survivor. A survivor either gets a new test, is proved to change
no behaviour (``dv/mutants/equivalent.txt``, whose proofs run in place of the tests), or is
one of at most two waived rows with a written reason (``dv/mutants/waived.txt``). A proof that
is only a bounded check is reported as a survivor, because it shows no difference only up to
its depth. A row follows its line when the line moved and its text is still unique in the
file.

First set
~~~~~~~~~

The first 30 rows were drawn for the units built first. The maintenance engine (M31, M32)
and the window controller (M33, M34) had their shares drawn and added when their own tests
first passed, and no earlier row was replaced. M19, M20 and M28 left the table because their
lines are gone: the split of the front end rewrote the two queue-head lines into a shared
queue module, and the registered RREADY with its R skid rewrote the R-entry notice of the
memory master. Of the 31 rows left, 26 are caught by their tests. M21, M22 and M30 (reset
values of a payload register, of an age-matrix row and of a lookup register that reloads
every cycle) are proved to change no behaviour on a miter of the original and the mutated
module. M30 needs property-directed reachability, because plain induction does not close on
its miter. M05 and M12 were waived, each with its reason. M05 stays waived, and M12 is now
proved with the tag pipeline miter of the second set.

Second set
~~~~~~~~~~

The second set takes about one row per 150 lines of logic in every unit. Lines of logic are
the non-blank lines of a file outside comments, as ``scripts/mutants.py count FILE..``
prints them, 15,188 over the 49 RTL files (the simulation models of the memory macros are
not counted). Each unit was drawn once more under the name
``UNIT.2`` with the same operators, the same shuffle and the same split into control and
data lines. A later round draws no line that an earlier row already holds. The front-end
rows were drawn from the front-end text of the draw, and a row whose line a later change
removes leaves the table. The new rows are M35 to M128,
and the table with the script change was committed before any of them ran.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Lines of logic
     - Rows
     - Control rows
   * - maintenance engine
     - ``isl_maint``, ``isl_maint_walk``
     - 501
     - 3
     - 2
   * - window controller
     - ``isl_win_ctl``
     - 238
     - 2
     - 1
   * - snoop engine
     - ``isl_snoop``
     - 662
     - 4
     - 2
   * - MSHR unit
     - ``isl_mshr``, ``isl_fill_lane``, ``isl_install_buf``
     - 1,134
     - 8
     - 4
   * - tag pipeline
     - ``isl_tag_pipe``, ``isl_tag_arrays``, ``isl_grant_tab``, ``isl_tag_decide``,
       ``isl_tag_resolve``, ``isl_tag_choose``, ``isl_tag_issue``
     - 3,314
     - 22
     - 11
   * - front end and wait buffer
     - ``isl_slice_fe``, ``isl_fe_arb``, ``isl_fe_bank_chk``, ``isl_fe_ms_gate``,
       ``isl_fe_queue``, ``isl_wait_buf``
     - 1,796
     - 12
     - 6
   * - crossbar
     - ``isl_xbar``, ``isl_xbar_req``, ``isl_xbar_snp``, ``isl_xbar_wdat``, ``isl_xbar_rdat``
     - 1,355
     - 9
     - 5
   * - stash port
     - ``isl_stash``, ``isl_stash_agen``, ``isl_stash_txn``
     - 629
     - 4
     - 2
   * - configuration block
     - ``isl_cfg``
     - 666
     - 4
     - 2
   * - writeback unit
     - ``isl_wb``, ``isl_wat``
     - 816
     - 5
     - 3
   * - memory master
     - ``isl_mem_master``
     - 445
     - 3
     - 2
   * - data array controller
     - ``isl_data_ctl``
     - 515
     - 3
     - 2
   * - response unit
     - ``isl_rsp``
     - 306
     - 2
     - 1
   * - allocator
     - ``isl_alloc``
     - 123
     - 1
     - 1
   * - slice top and error merge
     - ``isl_slice``, ``isl_slice_err``
     - 1,417
     - 9
     - 5
   * - block top
     - ``isl_llc``
     - 723
     - 0
     - 0
   * - RAM wrappers
     - ``isl_ram_sp``, ``isl_ram_2p``, ``isl_ram_macro``, ``isl_ram_rf``
     - 368
     - 2
     - 1
   * - shared pieces
     - ``isl_fifo``, ``isl_prio_enc``, ``isl_rr_arb``, ``isl_rst_sync``, ``isl_secded_enc``,
       ``isl_secded_dec``, ``isl_slice_hash``
     - 180
     - 1
     - 0

``isl_llc`` got no row because it holds only instances, port connections and declarations,
and none of its lines carries an operator of the list. M54 left the table because it does not
build at the proof size: it turns ``SET_W > BANK_W`` into ``>=`` in the generate condition of
the tag arrays, which selects a reversed range when the two are equal. That leaves 93 rows,
49 of them in control logic.

Each row runs the cheapest test of its unit. 63 rows were caught as drawn. The other 30
were handled as follows. M114 and M115 have since left the table (see Rows since release
1.1).

.. list-table::
   :header-rows: 1

   * - Rows
     - Fault
     - Resolution
   * - M36
     - the maintenance walker loads its op register only when the slice is ready
     - new case in ``tb_isl_maint``: an op must be offered while the queue is not ready
   * - M65
     - a read-only hit after the range recall sets every presence bit
     - new check in ``tb_isl_tag_pipe``: a recall scan of the window finds no presence
   * - M70
     - a unique hit does not promote its line in the replacement order
     - new case in ``tb_isl_tag_pipe``: after a CleanUnique hit the next miss evicts another
       way
   * - M79
     - the arbiter sees its head's set as held only when another set is in flight
     - new case in ``tb_isl_slice_fe``: a read held by the set rule reaches P1 as a new
       request, not as a replay
   * - M89
     - a write data beat to a missing slice is dropped without a protocol error
     - ``tb_isl_xbar_s1``, the crossbar test whose home field can name a missing slice
   * - M102
     - the byte strobes of window 1's limit are inverted
     - new case in ``tb_isl_cfg``: partial writes to every page register
   * - M105, M106
     - the writeback lookup drops the ways of WriteGo entries, or forwards only when an entry
       and the write address table both hold the line
     - new checks in ``tb_isl_wb``: the lookup way mask of a WriteGo entry, and forwarding
       from a settled entry and from a write that waits for B
   * - M111, M112
     - the second scrub slot reports the wrong ways, or a new scrub overwrites the first slot
     - new case in ``tb_isl_data_ctl``: two waiting scrubs, both named to lookups and both
       offered in order
   * - M119
     - the slice error merge sends every event with empty fields
     - new check in ``tb_isl_slice``: the corrected-error event of DR8 names its line
   * - M127
     - the RAM wrapper counts one macro column too many when it picks a macro
     - new check in ``tb_isl_ram`` with macros: the macro of each shape against the cheapest
       by bits and periphery
   * - M37, M59, M67, M73, M81, M82, M84, M85
     - reset values, and a stash done flag that P5 masks, in the maintenance walker, tag
       pipeline, wait buffer and front end
     - proved equivalent, each with its reason in ``dv/mutants/equivalent.txt``
   * - M43, M78, M91, M92, M93, M98, M107, M113
     - reset values of registers in the snoop engine, front-end queues, crossbar, stash port
       and write address table, and the stale flag left in an emptied scrub slot
     - proved equivalent on the module that holds the register, each with its reason in
       ``dv/mutants/equivalent.txt``
   * - M125
     - reset value of the fill-port lock of the slice
     - waived with its reason in ``dv/mutants/waived.txt``

Three kinds of miter are used. A miter of the mutated module compares it with the original
(``isl_maint_walk``, ``isl_wait_buf``, ``isl_slice_fe``). Where only the unit around the
module masks the fault, the script also keeps the whole mutated RTL in ``gate/`` beside the
original, and the miter reads the tag pipeline twice and compares the two flattened copies
(``isl_tag_pipe_equiv``). For M73 the same miter compares ``tp_pk_wake`` only while
``tp_pk_valid`` is asserted (``isl_tag_pipe_wake_equiv``), because the difference reaches that
flag alone, in cycles without a park. Every proof is unbounded and runs at the proof size.

The third kind holds only the module that holds the register, and compares each payload
output only under the valid that qualifies it. It covers the eight rows that stayed open
longest, each on its own module at the proof size.

.. list-table::
   :header-rows: 1

   * - Row
     - Module and miter
     - Output compared under a qualifier
     - Engine
     - Processor time
   * - M43
     - ``isl_snoop`` (``isl_snoop_equiv``)
     - ``sn_lk_wmask_p2`` from the second cycle after reset
     - abc pdr
     - 47 s
   * - M78
     - ``isl_fe_queue`` at the request and maintenance queue sizes (``isl_fe_queue_equiv``)
     - ``q_head`` while ``q_head_valid``
     - abc pdr
     - 2 s
   * - M91
     - ``isl_xbar_snp`` (``isl_xbar_snp_equiv``)
     - ``xb_sr_op`` of a lane while its ``xb_sr_valid``
     - abc pdr
     - 1 s
   * - M92
     - ``isl_xbar_req`` (``isl_xbar_req_equiv``)
     - request fields of a slice port while ``xb_rq_valid``, of a dropped request while
       ``xq_bad``
     - abc scorr, then pdr
     - 8 s
   * - M93
     - ``isl_xbar_rdat`` (``isl_xbar_rdat_equiv``)
     - ``rdat_op`` of a core while its ``rdat_valid``
     - abc pdr
     - 6 s
   * - M98
     - ``isl_stash`` (``isl_stash_equiv``)
     - ``st_sw_part`` of a slice while its ``st_sw_valid``
     - abc scorr, then pdr
     - 108 s
   * - M107
     - ``isl_wat`` (``isl_wat_equiv``)
     - ``wat_lk_hit_p2`` from the second cycle after reset
     - abc pdr
     - under 1 s
   * - M113
     - ``isl_data_ctl`` (``isl_data_ctl_equiv``)
     - none, every output is compared in every cycle
     - k-induction (smtbmc with bitwuzla), depth 1
     - 257 s

Each miter holds reset in its first cycle with the start module of the unit proofs
(``isl_unit_start``) and leaves it free after that, so a reset in mid traffic is covered. A
register that reloads at every edge and has no valid of its own (M43, M107) is compared from
the second cycle after the last reset on, because the P2 valid of the tag pipeline, the only
reader, is still clear in reset and in the first cycle after it. The writeback unit's miter
(M30) is compared from the same cycle on, because the front end issues no op while the tag
walk runs after reset. With these miters every equivalent row was proved again in 696 s of
wall time on two cores (M30 the longest, 559 s), and the M107 miter with its qualifier
removed fails at the first cycle after reset.

abc pdr alone did not finish within several minutes on the crossbar request path or the
stash port, so those miters first merge the registers that are equal in both copies by
register correspondence (abc ``scorr``). On the data array controller neither closed in 10 minutes, because
the stale flag differs between the copies while its slot is empty and every scrub write
depends on it. Its miter therefore also asserts, through hierarchical names, that every
register and array word agrees in both copies and that the stale flag agrees while its slot
is valid. That invariant is inductive in one step, and k-induction proves it. The miter
starts the arrays at zero and writes only encoded words, so no scrub slot fills in its
reachable states. The proof rests on the induction step, which covers every state in which
the two copies agree, full scrub slots and arrays that hold errors included, so it also
holds for arrays that start with any contents, as long as both copies start alike.

Each miter was also run with its qualifier removed, and a
search then found a counterexample, except on the stash port (not run to the end, because
its line writes may carry the same partition in both copies even without the qualifier).
For M113 a compare of the stale flag without its valid fails the induction step.

A proof on one module shows that its outputs agree wherever they are read under their
valids. That the units around it read them only there is taken from the RTL and is not
proved. For M78 in particular, the front end copies the fields of the request and
maintenance queue heads into the P1 payload of stash and tag-walk ops whatever the valids of
those heads. A miter of the whole front end, tried earlier and not kept, found differences
only in those fields, so the row is equivalent at the ports only if the tag pipeline ignores
those fields for those kinds, which is not proved.

M119 and M121 sit in the slice's error merge, which was rewritten to count events that meet
a held one. Their lines kept the same statement with the loop index renamed, so the two rows
now name the new text with the same fault, and both are still caught by ``tb_isl_slice``.

A survivor that is still open is listed in ``dv/known_failures.txt`` as ``mutant:ID`` with
its reason and in the known issues, so ``make mutants`` reports it as ``KNOWN`` and does not
count it. No row is listed now. A listed row that is later caught is reported as such, and a
survivor that is not listed fails the run.

Third round
~~~~~~~~~~~

The one-pass stash recall added or changed about 115 lines in the snoop engine and the tag
pipeline, most of them ports and declarations, so it has two rows, one in control logic and
one in data: M140 (``snoop.3``, the free condition of the snoop engine's second stage) and
M141 (``tagpipe.3``, the dirty bit of the one-pass write). The script draws from whole files
and cannot be limited to changed lines. Each unit was therefore drawn with a share of 400
from its changed files, the rows were taken in the script's draw order, the first one on a
line that differs from the release RTL was kept (a control row for the snoop engine, a data
row for the tag pipeline), the rest were dropped before the table was committed, and the
kept rows were renumbered. M140 is caught by ``tb_isl_snoop`` and M141 by
``tb_isl_tag_pipe``, whose CLEAN scan after the one-pass write finds the line clean. The
earlier rows in the changed files keep their text. Their line numbers were updated to where
the lines moved, because several of their texts occur more than once in their file, and no
row lost its line. The four rows proved on the tag pipeline miters (M12, M59, M67 and
M73) were proved again on the changed RTL.

W buffer rows
~~~~~~~~~~~~~

The W output buffer of the memory master changed 51 lines of logic, so it takes the minimum
of two rows (M130 and M131, unit ``mem.3``). The script cannot limit a draw to changed lines.
The whole file was therefore drawn once in a scratch copy with a count above its number of
candidate lines, which gives every candidate in the script's shuffled order, and the first
two rows on added or changed lines were kept and renumbered. The script's control pattern
matches none of the changed lines, and no line on the buffer's data path holds an operator
of its list, so both rows are labelled data. By function both are control state: the reset
value of the read pointer (M130) and of ``m_wvalid`` (M131). The two rows were committed
before they ran. Both are caught by ``tb_isl_wb`` (``JOBS=2 python3 scripts/mutants.py run
M130 M131`` through the environment of ``make``), by the testbench's beat checks and by the
buffer's assertions.

L2 stash rows
~~~~~~~~~~~~~

The L2 stash added the offer table (375 lines of logic) and changed about 400 lines in the
slice, the stash port, the crossbar and the configuration block, most of them ports and
declarations. ``scripts/mutants.py draw`` now takes ``--since REV`` and then draws only from
lines added or changed since that revision, so these rows were drawn from the release 1.0
RTL on: three in the offer table (``offer``, M143 to M145), two in the slice's SRSP steering
(``slice.3``, M146 and M147), one in the stash port's transaction table (``stash.3``, M148)
and one in the counter registers (``cfg.3``, M149), four of them in control logic. The rows
were committed before they ran, and each is caught by its unit testbench (``tb_isl_offer``,
``tb_isl_slice``, ``tb_isl_stash`` and ``tb_isl_cfg``). M123 left the table, because the
SRSP steering line it changed was rewritten. The other rows in the changed files keep their
text, and their line numbers were updated to where the lines moved.

Rows since release 1.1
~~~~~~~~~~~~~~~~~~~~~~

About 540 RTL lines changed after release 1.1 for the two-slot output buffers of the response
and fill lanes, the second SNP credit that an ``SNP_STASH`` takes in the crossbar, the
dropped-scrub log and the error merge, and the logging of every stray SRSP message and of
WDAT beats with a grant or range home. At one row per 150 changed lines that is about four
rows. Five were drawn, one for each group of changed units, each as the next round of its
unit with ``scripts/mutants.py draw UNIT.N TEST 1 --since 6cfbc56 FILES..``. A draw of one
row takes a control line where its files have one, and none of the changed lines of the
crossbar snoop path matches the control pattern, so four rows are in control logic and one in
data. The table with the five rows was committed before any of them ran.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and line
     - Fault
     - Test
     - Result
   * - M150
     - ``rsp.3``, ``isl_rsp.v`` line 330
     - the fields of a beat are loaded into the output slot that is not being written
     - ``tb_isl_data_ctl``
     - caught by the response checks of the testbench and the lane order assertion
   * - M151
     - ``mshr.3``, ``isl_fill_lane.v`` line 136
     - a fill beat enters the output slots only when it bypasses them and every target took it
     - ``tb_isl_mshr``
     - caught by the fill lane assertions, and the testbench finds reads never answered
   * - M152
     - ``xbar.3``, ``isl_xbar_snp.v`` line 116
     - the SNP credit count of a core is one too low, wrapping at zero, in every cycle without
       a returned credit
     - ``tb_isl_xbar``
     - caught by the crossbar checker (``a_held_max``)
   * - M153
     - ``slice.4``, ``isl_slice_err.v`` line 172
     - a lone protocol error from the tag pipeline, snoop engine or offer table is taken as
       several in one cycle
     - ``tb_isl_slice_err``
     - caught by the event counts of the testbench
   * - M154
     - ``snoop.4``, ``isl_grant_tab.v`` line 146
     - the grant table sees its valid entries as free
     - ``tb_isl_tag_pipe``
     - caught by the grant table shadow assertion (``a_gt_shadow``)

The snoop row was drawn from the snoop engine and the grant table together and fell in the
grant table. The error row was drawn from the error merge and the configuration block
together and fell in the error merge. Note that the count of M152 is read only by the bound
crossbar checker, so that fault changes no port of the design and is caught through the
checker alone. The text of M150 also occurs in the line above it, which loads the targets of
the slot, so the row cannot follow a move of its line and its number must be updated by hand.

``JOBS=2 make mutants MUTANTS="M150 M151 M152 M153 M154"`` caught all five in 4 s of wall
time, and the five tests pass on the unchanged RTL. M114 and M115 in the response unit left
the table before this draw, because the output buffer rewrote their lines, and the proof of
M115 and its miter went with them. The table then held 138 rows. In the run of ``.ci/run``
on that RTL, 116 rows were caught by their tests, 20 proved and 2 waived.

Rows for bandwidth limits
~~~~~~~~~~~~~~~~~~~~~~~~~

Bandwidth limits added the regulator (190 lines of logic) and changed about 530 lines of the
crossbar request path, the configuration block, the MSHRs, the writeback entries, the memory
master and the tag pipeline's allocation outputs. At one row per 150 lines that is about five
rows. Six were drawn, two from the regulator and one for each other group, with
``scripts/mutants.py draw UNIT.N TEST 1 --since 3233a3c FILES..`` (the regulator as the new
unit ``bwreg`` with two rows). Three are in control logic and three in data. The table with
the six rows was committed before any of them ran. M88 left the table before this draw,
because the split of the crossbar queues rewrote its line.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and line
     - Fault
     - Test
     - Result
   * - M155
     - ``bwreg``, ``isl_bw_reg.v``
     - the active enables reset to all ones
     - ``tb_isl_bw_reg``
     - survives the test, proved equivalent (``isl_bw_reg_equiv``): the first adoption after
       reset replaces the enables before they are read
   * - M156
     - ``bwreg``, ``isl_bw_reg.v``
     - the monitor pulses of a partition reset to seven beats
     - ``tb_isl_bw_reg``
     - caught
   * - M157
     - ``xbar.4``, ``isl_xbar_req.v``
     - a slot whose request left a tail queue is not freed
     - ``tb_isl_xbar``
     - caught
   * - M158
     - ``cfg.4``, ``isl_cfg.v``
     - every committed limit enabled after reset
     - ``tb_isl_cfg``
     - caught
   * - M159
     - ``mem.4``, ``isl_mem_master.v``
     - an AR is charged whenever valid or ready is high
     - ``tb_isl_wb``
     - caught
   * - M160
     - ``mshr.4``, ``isl_tag_issue.v``
     - the debit flag is set for every core op but ReadShared
     - ``tb_isl_slice``
     - caught

Rows for the prefetcher
~~~~~~~~~~~~~~~~~~~~~~~

The prefetcher added ``isl_pf`` and new lines in the front end, the tag pipeline, the MSHR
unit, the configuration block, the crossbar taps and the memory master. Fourteen rows, M161 to
M174, were drawn on those new lines: three from the prefetcher as the new unit ``pf`` and one
to three for each other group. Nine are in control logic and five in data. Each row runs
against its unit testbench.

The prefetcher's changes moved the lines of 79 earlier rows, and in ``isl_tag_decide.v``,
``isl_mshr.v`` and ``isl_xbar.v`` the text of some of them now stands in more than one place,
where the script cannot follow it. Their line numbers were set again from the line mapping of
the change, and each row was checked to hold its text at its line. M51 left the table,
because the allocation of an untargeted prefetch MSHR rewrote its line in ``isl_mshr.v``.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and line
     - Fault
     - Test
     - Result
   * - M161
     - ``pf``, ``isl_pf.v``
     - a stream may issue while its count equals DISTANCE
     - ``tb_isl_pf``
     - caught
   * - M162
     - ``pf``, ``isl_pf.v``
     - the registered training valid of each core resets to one
     - ``tb_isl_pf``
     - caught
   * - M163
     - ``pf``, ``isl_pf.v``
     - the active region limits reset to all ones
     - ``tb_isl_pf``
     - survives the test, proved equivalent (``isl_pf_equiv``) on the prefetcher alone with
       two cores, two streams each and two slices
   * - M165
     - ``fe.4``, ``isl_slice_fe.v``
     - the prefetch queue pops its head only when the head is dropped and issued in the same
       cycle
     - ``tb_isl_slice_fe``
     - caught
   * - M166
     - ``tagpipe.4``, ``isl_tag_decide.v``
     - a prefetch is dropped for its window only when the window is both read-only and
       closing
     - ``tb_isl_tag_pipe``
     - caught
   * - M167
     - ``tagpipe.4``, ``isl_tag_issue.v``
     - a prefetch drop is reported for every valid op in P5
     - ``tb_isl_tag_pipe``
     - caught
   * - M168
     - ``tagpipe.4``, ``isl_tag_decide.v``
     - the tag pipeline never drops a prefetch
     - ``tb_isl_tag_pipe``
     - caught
   * - M169
     - ``mshr.5``, ``isl_mshr.v``
     - a cancel is taken to name the line looked up in P1 whenever a cancel is valid
     - ``tb_isl_mshr``
     - caught
   * - M170
     - ``mshr.5``, ``isl_mshr.v``
     - no new MSHR accepts merges
     - ``tb_isl_mshr``
     - caught
   * - M171
     - ``cfg.5``, ``isl_cfg.v``
     - a COMMIT is refused when any region is enabled or has its base above its limit
     - ``tb_isl_cfg``
     - caught
   * - M172
     - ``cfg.5``, ``isl_cfg_mon.v``
     - each slice's occupancy decrement is summed with its upper bits set
     - ``tb_isl_cfg``
     - caught
   * - M173
     - ``xbar.5``, ``isl_xbar_req.v``
     - a core's training tap is valid in every cycle without a refused request
     - ``tb_isl_xbar``
     - caught
   * - M174
     - ``mem.5``, ``isl_mem_master.v``
     - the R register has room only when no beat waits for the fill buffer and the fill
       buffer is ready
     - ``tb_isl_wb``
     - caught

M16 and M101 followed their lines into the new error log module (``isl_cfg_log.v``) and are
still caught by ``tb_isl_cfg``.

Rows for the maintenance busy bit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-slice busy bit of the maintenance engine replaced the seven-cycle drop hold of the
front end. Three rows were drawn on the changed lines with ``scripts/mutants.py draw UNIT.N
TEST COUNT --since main FILE``, one from the front end and two from the engine. Two are in
control logic and one in data, and the table with them was committed before any of them ran.
M164 left the table, because its line, the countdown of the hold, is gone. The new input
moved the lines of 13 earlier rows in ``isl_slice_fe.v``, ``isl_slice.v`` and
``isl_maint.v``, and each was set to its new line.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and line
     - Fault
     - Test
     - Result
   * - M175
     - ``fe.5``, ``isl_slice_fe.v``
     - the drop flag resets to one
     - ``tb_isl_slice_fe``, ``tb_isl_slice``
     - survives the tests, proved equivalent (``isl_slice_fe_equiv``): the flag reloads in
       every cycle, and the prefetch queue is empty in the first cycle after reset
   * - M176
     - ``maint.3``, ``isl_maint.v``
     - the end of an operation marks every slice as concerned
     - ``tb_isl_maint``
     - caught
   * - M177
     - ``maint.3``, ``isl_maint.v``
     - every slice is marked as concerned by an operation after reset
     - ``tb_isl_maint``
     - caught

``JOBS=2 make mutants`` ran the three rows and the 13 moved ones. M175 and the moved rows M21,
M82 and M85 are proved on the front-end miter, which now has the busy input, M125 stays
waived, and the rest are caught.

Run time
~~~~~~~~

``make mutants`` prints the time of each row and the wall time of the whole table. On the
release 1.2 RTL the table of 143 rows took 860 s inside ``.ci/run`` on a clean clone limited
to two cores (``taskset -c 0,1``), with 120 rows caught, 21 proved and 2 waived. On the 1.1
follow-up RTL the table of 138 rows took 802 s inside ``.ci/run`` on a clean clone limited to
two cores (``taskset -c 2,3``), beside other work on the machine. On the release 1.1 RTL the
whole table of 135 rows took 1,172 s of wall time (about 20 minutes)
inside ``.ci/run`` on a clean clone limited to two cores (``taskset -c 0,1``), within the
25-minute target. 112 rows were caught by their tests, 21 proved and 2 waived. On the release
1.0 RTL the table of 129 rows took 1,037 s. In that run M43 failed its proof, because the snoop engine's miter left the new stash
acknowledgment ports of the engine unconnected, so its two copies saw different inputs. With
those ports shared, ``make mutants MUTANTS=M43`` proves it again. The proofs of single modules
take 8 s to 257 s of processor time each (M113 the longest) and the earlier proofs up to 359 s
(M30). Each row is built by the simulator, which takes
under a second, in place of the lint of the whole design, which took 37 s per row.

Layout
------

``make pnr`` synthesizes one slice at the layout size (``P_SLICES=1``, ``P_SETS=256``),
places and routes it, times it at the slow (WC) and fast (BC) corners and proves the routed
netlist equal to its RTL. It then fails unless every sign-off check below is met.
``tools/README.rst`` lists the tools behind each step. The Makefile passes the core count from
``nproc``, so ``taskset`` sets it.

The constraints in ``syn/isl_llc.sdc`` serve both the full block (``make synth``, top
``isl_llc``) and the slice layout (top ``isl_slice``). The clock has a period of 1739 ps. The
ports are timed against a virtual copy of it (``clk_ports``), which stands for the registers
beside the block. Every input but ``clk``, and every output, has a maximum delay of 521.7 ps
(30% of the cycle) and a minimum delay of 20 ps.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Before the clock tree
     - From the clock tree stage on
   * - maximum port delays (setup, recovery)
     - from ``clk_ports``, whose latency of 590 ps equals the ideal latency of ``clk``
     - the same
   * - minimum port delays (hold, removal)
     - from ``clk_ports``
     - from the clock's arrival at the R skid register of the memory port
       (``u_wb.u_master.r_skid_data[0]``), at each corner
   * - slice reset ``rst_n``
     - untimed from the floorplan to the clock tree stage
     - timed as a data input, with recovery and removal at every asynchronous clear
   * - block reset ``rst_n`` (top ``isl_llc``)
     - false path
     - not laid out

A slice's ``rst_n`` is the output of the block's reset synchronizer (``u_rst_sync``), so it is
timed as any other input. Its net reaches tens of thousands of clear pins and is not buffered
before placement, so ``syn/untimed_reset.tcl`` leaves it untimed until
``syn/tree_constraints.tcl`` times it again before clock tree synthesis, whose repair then
sees its recovery and removal. Where the top is ``isl_llc``, ``rst_n`` reaches only the
synchronizer, which takes it asynchronously, and a false path cuts it. That is the one timing
exception. Port hold counts from a register of the slice because no fixed latency fits both
corners. In the layout below the tree reaches the registers at 566 to 653 ps at WC and at 352
to 415 ps at BC, and the reference register at 616 ps and 391 ps.

The hook ``syn/final_checks.tcl`` writes each figure to ``signoff.txt`` and the worst WC
setup path from each input port to ``signoff_inputs.txt``, both in the reports folder under
``build/pnr/reports``. The bits of a bus are taken together in the second file. A check that is
not met or cannot be made adds a line that begins with ``FAIL``, and the last line is
``sign-off met`` only where none did. ``make pnr`` fails on any other last line, on any
``FAIL`` line, on a missing file, and where the equivalence checker does not exit with 0.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - setup and hold slack, WC and BC
     - any slack is negative
   * - input hold, output hold, reset recovery and reset removal, WC and BC
     - the worst slack is negative, or no path is timed
   * - recovery and removal checks
     - they are turned off in the timer
   * - signal nets
     - one is unrouted, or none is routed
   * - router DRC violations
     - one is reported, or the router's report is missing
   * - routed netlist equal to its RTL
     - the proof does not pass

The current RTL was laid out with these constraints by ``make pnr`` under
``taskset -c 2-5`` in 13 minutes on four cores, and meets every check:

.. list-table::
   :header-rows: 1

   * - Check
     - WC
     - BC
   * - setup slack
     - +90.6 ps
     - +440.9 ps
   * - hold slack
     - +27.9 ps
     - +13.3 ps
   * - input hold slack
     - +27.9 ps
     - +25.4 ps
   * - output hold slack
     - +153.8 ps
     - +81.8 ps
   * - reset recovery slack
     - +186.5 ps
     - +478.9 ps
   * - reset removal slack
     - +201.9 ps
     - +100.6 ps
   * - signal nets routed
     - 417,328 of 417,328
     -
   * - router DRC violations
     - 0
     -
   * - routed netlist equal to its RTL
     - proved
     -

The inputs with the least setup slack at WC are memory R (``m_rid``, +90.6 ps, the worst
setup path of the layout, into the MSHR's steer address), the fill-lane and SNP accepts
(``xb_rf_acc``, +190.8 ps, into the response room count, and ``xb_snp_acc``, +283.4 ps) and
``cf_gen`` (+254.8 ps). Memory B follows (``m_bid``, +315.7 ps).

On the layout made before the response queue grew to 32 beats (setup +135.9 ps at WC), the port
hold budgets of the constraints before this set (a fixed 590 ps latency for inputs, and 300 ps
for outputs to allow for a fast-corner tree of 310 ps) reported the memory R data (``m_rdata``)
with +246.6 ps of hold slack at BC, against +47.2 ps from the tree, and the outputs with +146.0
ps at BC against +53.1 ps. With the reset cut by a false path as before, the final checks found
no timed recovery or removal path and failed.

Earlier runs
~~~~~~~~~~~~

The runs below were made with the reset input untimed, port hold counted from the fixed
latencies and an exit status of ``make pnr`` that did not depend on the figures. Their port
hold figures count margin at BC that the tree did not have, and output hold at WC is given
with the plain 20 ps budget.

Two runs were made on the way to the release RTL. The first, on the RTL with the W output
buffer of the memory master (Architecture, section Writeback and memory master), took 4,784 s
on three cores of the shared machine and missed setup at WC by 120.0 ps. Its worst paths ran
from the WDAT home index into the data enables of the writeback entries (-120.0 ps) and from
the SRSP home index into the snoop engine (-24.4 ps), so the slice now registers SRSP and WDAT
at its edge before the home decode (Architecture, section Slice edge). The second run, on the
release RTL, took about 33 minutes on four cores (``taskset -c 4-7 make pnr``) and meets every
check. The run on the release 1.1 RTL, with the offer table in the slice, took about 27
minutes to the routed layout on four cores (``taskset -c 4-7 make pnr``, beside other jobs)
and also meets every check.

Two more runs were made after the RDAT lanes moved to two-slot output buffers (Architecture,
section Crossbar), each in about 17 minutes on four cores (``taskset -c 2-5 make pnr``).
The first missed setup at WC by 59.3 ps, from the MSHR copy of the beat in the R register
(``ms_st_idx``) to the critical lane's target output (``ms_rc_tgt``), and by 17.7 ps from
``cf_gen`` into the tag pipeline's active configuration, a path that the hold repair had
lengthened with a chain of buffers. The MSHR unit now takes a critical beat from its own
terms, without the fill lane's room and the overtake check, which cannot apply to a first
beat without DECERR (``a_crit_take_same`` checks that both rules agree). The second run
meets every check.

Bandwidth limits took three runs, each about 17 minutes on six cores beside other work
(``taskset -c 2-7 make pnr``). The first missed setup at WC by 53.9 ps, from ``cf_gen``
through the regulator's adoption compare and the level arithmetic, so the regulator now
registers the committed limits and generation before it adopts them. The second met every
check (WC setup +104.3 ps). Full-size synthesis then showed the path from the registered
charges through the partition decode and a three-input add to the hold, so every debit
outcome is now summed from registers and the charges only select one. The third run, on the
release 1.2 RTL, meets every check. Its figures are in the column of that release.

The stream prefetcher took one run, on the release 1.3 RTL, in about 25 minutes with eight
cores beside other work (``make pnr``). It meets every check, and its figures are in the last
column. The hold slack at BC is +0.1 ps after the hold repair, against +15.4 ps on the release
1.2 RTL.

.. list-table::
   :header-rows: 1

   * - Check
     - Release RTL
     - Release 1.1 RTL
     - 1.1 with output buffers
     - Bandwidth limits, first run
     - Release 1.2 RTL
     - Release 1.3 RTL
   * - setup slack, WC
     - +31.0 ps
     - +51.0 ps
     - +21.0 ps
     - -53.9 ps (missed)
     - +100.1 ps
     - +69.1 ps
   * - hold slack, WC
     - +42.5 ps
     - +38.3 ps
     - +39.2 ps
     - +35.5 ps
     - +39.4 ps
     - +43.3 ps
   * - setup slack, BC
     - +369.1 ps
     - +379.6 ps
     - +403.5 ps
     - +387.0 ps
     - +402.2 ps
     - +466.9 ps
   * - hold slack, BC
     - +14.7 ps
     - +13.0 ps
     - +15.1 ps
     - +17.3 ps
     - +15.4 ps
     - +0.1 ps
   * - output hold slack, WC, with the plain 20 ps budget
     - +189.0 ps
     - +180.1 ps
     - +178.8 ps
     - +223.1 ps
     - +32.9 ps
     - +179.0 ps
   * - signal nets routed
     - 376,898 of 376,898
     - 381,371 of 381,371
     - 388,830 of 388,830
     - 393,479 of 393,479
     - 374,626 of 374,626
     - 400,828 of 400,828
   * - router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - routed netlist equal to its RTL
     - proved
     - proved
     - proved
     - not run
     - proved
     - proved

The W output buffer took ``m_wready`` off the enable of the 256-bit W data register, which
missed by 45.6 ps in the layout of the release before. The worst setup path of the release
RTL runs from the crossbar's RDAT accept (``xb_ro_acc``) into the head data of a response
lane. On the release 1.2 RTL it runs from the tag pipeline's P3 hit vector to the new-line
word of P4, inside the tag pipeline, and on the release 1.3 RTL from the P5 set register of
the tag pipeline into the address pins of a tag RAM macro.

Input ports
~~~~~~~~~~~

The inputs of the slice layout are the ports of the slice. The table groups them by the
top-level port they come from and gives the worst setup slack of each group at WC on the
release 1.2 RTL, with the register it ends at. A group within 5% of the period (87 ps) must have
its port taken off every wide load enable.

.. list-table::
   :header-rows: 1

   * - Top-level source
     - Slice ports
     - Worst setup slack
     - Ends at
   * - core REQ, through the crossbar
     - ``xb_rq_valid``, ``xb_rq_core``, ``xb_rq_op``, ``xb_rq_addr``, ``xb_rq_beat``,
       ``xb_rq_txid``, ``xb_rq_part``
     - +561.1 ps (``xb_rq_valid``)
     - request queue of the front end
   * - core SRSP, through the crossbar
     - ``xb_sr_valid``, ``xb_sr_op``, ``xb_sr_home``, ``xb_sr_txid``
     - +843.5 ps (``xb_sr_valid``)
     - slice edge register
   * - core WDAT, through the crossbar
     - ``xb_wd_valid``, ``xb_wd_core``, ``xb_wd_home``, ``xb_wd_beat``, ``xb_wd_last``,
       ``xb_wd_poison``, ``xb_wd_data``
     - +832.1 ps (``xb_wd_data``)
     - slice edge register
   * - none, the crossbar's own RDAT lane accepts and SNP credits
     - ``xb_rc_acc``, ``xb_rf_acc``, ``xb_ro_acc``, ``xb_snp_acc``
     - +117.7 ps (``xb_ro_acc``), +184.9 ps (``xb_snp_acc``), +195.6 ps (``xb_rf_acc``)
     - room count of the response unit
   * - stash AW, W and BREADY, through the stash port
     - ``st_sw_valid``, ``st_sw_addr``, ``st_sw_data``, ``st_sw_mask``, ``st_sw_pin``,
       ``st_sw_part``, ``st_sw_tag``
     - +166.9 ps (``st_sw_valid``)
     - stash queue of the front end
   * - memory AWREADY
     - ``m_awready``
     - +420.6 ps
     - writeback entry state
   * - memory WREADY
     - ``m_wready``
     - +400.1 ps
     - writeback entry state
   * - memory ARREADY
     - ``m_arready``
     - +345.2 ps
     - AR register
   * - memory R
     - ``m_rvalid``, ``m_rid``, ``m_rdata``, ``m_rresp``, ``m_rlast``, ``m_ruser``
     - +123.4 ps (``m_rid``)
     - MSHR copy that steers the beat
   * - memory B
     - ``m_bvalid``, ``m_bid``, ``m_bresp``
     - +193.8 ps (``m_bid``)
     - error address of the write-address table
   * - APB, through the configuration block
     - ``cf_gen``, ``cf_masks``, ``cf_pinned``, ``cf_win_base``, ``cf_win_limit``,
       ``cf_win_en``, ``cf_bw_en``, ``cf_bw_rate``, ``cf_bw_burst``
     - +107.3 ps (``cf_gen``)
     - active configuration of the tag pipeline
   * - APB, through the configuration block and the maintenance engine
     - ``mt_op_valid``, ``mt_op``, ``mt_set``, ``mt_way``, ``mt_by_range``, ``mt_base``,
       ``mt_limit``, ``mt_open_go``, ``mt_sweep_done``
     - +642.5 ps (``mt_op_valid``)
     - maintenance queue of the front end

Two groups are still within 87 ps on the release RTL: the RDAT lane accepts and memory R.
Neither was within the margin in the first run (+102.3 ps and +40.2 ps there, so placement
moves them by tens of picoseconds), and neither was changed. On the release 1.1 RTL one group
is within 87 ps, the RDAT lane accepts, and memory R has +123.4 ps. On the 1.1 follow-up RTL the
RDAT lane accepts move only the pointers, levels and target bits of the lane output buffers and
had +144.4 ps, while memory R (+21.0 ps) and ``cf_gen`` (+82.6 ps, +389.6 ps on the release
1.1 RTL) were within 87 ps. On the release 1.2 RTL no group is within 87 ps. The closest are
``cf_gen`` (+107.3 ps), the RDAT lane accepts (+117.7 ps) and memory R (+123.4 ps). On the
release 1.3 RTL none is within 87 ps either. The closest are the critical lane accept
(``xb_rc_acc``, +157.0 ps), memory R (+164.1 ps) and memory B (+177.2 ps), and the new
prefetch queue inputs have +407.4 ps (``pf_pq_valid``).

The memory master's buffers are checked by ``tb_isl_wb`` and by its bound checker. With
``m_wready`` always high, six dirty victims allocated in consecutive cycles must leave as 12
W beats in 12 cycles (``make test``, ``tb_isl_wb``). Under random ``m_wready`` alone, at 20%
to 80% ready in four rounds, every W beat is compared with the next one the testbench expects
in AW order (data, poison, WLAST and strobes), and the testbench builds that order from its own
victim data at each AW handshake. The checker keeps a copy of the buffer in load order and
asserts that no slot is loaded while full, that the level, flags and pointers agree, that no
beat is lost or duplicated, that beats leave in load order and that first and last beats
alternate.

Gate-level simulation
---------------------

``make gls`` runs testbenches on the synthesized netlists in the simulator, with the PDK's
cell models, the memory macros' simulation models and no timing. Nothing is set at the start,
so every register begins unknown and only reset can make it known.
``scripts/gls.py`` renames the netlist's top and wraps it in a module of the RTL name that
takes the RTL parameters and refuses any other size than the netlist's. The testbench is then
built on the wrapper instead of the RTL, without the bound checkers, which look inside it.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Testbench
     - Result
   * - one slice at the layout size, synthesized by ``make pnr``
     - ``tb_isl_slice``, every case but DR8, which flips a bit inside the RTL data array
     - pass
   * - the whole block at full size, synthesized by ``make synth``
     - ``top_req_types``
     - pass

Both runs were made on the netlists of ``make pnr`` and ``make synth`` of the release 1.1
RTL. On the slice netlist the testbench's L2 stash cases ran with their checks: 11 directed
offers (10 accepted, 1 declined, 2 skipped for want of an entry) and 38 offers in the random
traffic.

Under ``ISL_GATE_LEVEL`` both testbenches check in every cycle after reset that every valid,
ready, credit, target, state and interrupt output is known, and fail the run if one is not.
Payload outputs such as ``m_wlast`` may stay unknown while their valid is low. The check was
seen to fail on ``m_wlast`` before payload outputs were taken out of it.

Protocol models
---------------

Three Murphi models were written while the first RTL was designed, and the designers
followed the decisions recorded from them. The message and pipeline models were extended for
the one-pass stash recall while its RTL was being written, and the message model was
extended again for the stash into a core's L2, which the block implements from release 1.1
on. The pipeline model gained ReadUnique and the prefetch op of the stream prefetcher
before the prefetcher's RTL was written. The prefetcher changes no message, so the message
model is unchanged for it. The models are checked with Rumur by ``make model`` (outside
CI), two checker threads per run unless ``MODEL_THREADS`` says otherwise. ``MODEL_RUNS``
takes a list of run names to check only those. Each run must end within five minutes, so the runs switch parts of a model off
with constants and bound the number of requests. The runs are listed below with their
results.

Message model
~~~~~~~~~~~~~

``dv/model/isl_msg.m`` models the messages between two L2s, the stash agent and one home
with two lines, one set of two ways, one read-only window covering one of the lines, and a
commit that moves allocation from one way to the other. Every channel holds at most one
message per core and line, and messages on different channels are unordered. A message that
its receiver does not expect in its current state is an error. The home is atomic per
message, so the pipeline and its timing are left to the pipeline model.

Stash writes follow the Interface specification, section Stash writes. A full-line stash
that hits a line with holders writes the line and its state in one step, clears every
presence bit and sends ``SNP_INV`` from a snoop entry that keeps the line busy. Its B is
sent when the last answer is in, and data returned to that entry is dropped. A partial stash
that hits a line with holders recalls them first and merges its bytes over the returned data
when the entry completes. The stash agent can send a second write of a line while the first
one waits for its B. The home takes it once the line is free and the first B has been
delivered, because the model has one B slot per line.

It checks these properties:

- A core in E or M is the only holder of its line (single writer).
- Every copy a core keeps is the newest. Each write marks every other copy of the line
  stale, in caches, array, memory, entries and messages (data values). The one exception
  is a holder that has not yet answered the recall of a full-line stash. Its copy is older
  than the stash, and a store to it is ordered before the stash.
- When a stash's B reaches the stash agent, no core holds a copy older than the stash, so a
  core read issued after B returns the stash data.
- Data dropped by a full-line stash is older than the stash, and a partial stash merges its
  bytes only over the newest data.
- Every S, E or M copy is in the presence vector, in a fill's targets, or owes an answer to
  a snoop entry (inclusion of tracked copies).
- No core keeps an RO copy of a line outside an open, opening or closing window.
- An exclusive owner is the only present core.
- A fill reads memory only when no write of its line is outstanding, and a second write of a
  line waits for the first one's B. Both are rule guards, so a violation shows as a data
  error (order).
- Every state that is not quiescent has a successor, so every run ends quiescent once its
  request budget is spent (deadlock freedom).

The model leaves out more than one home (the window model checks the barrier between
slices), pinned ways and partitions, the grant-table size and every other resource limit
(entries are per line and never run out), maintenance operations, poison values, RDAT beat
order, byte masks (a partial stash is one that needs the old data), and the timing of the
pipeline.

Pipeline model
~~~~~~~~~~~~~~

``dv/model/isl_pipe.m`` models one slice cycle by cycle for two cores, the stash port and
two lines in one set with one way. It has the P1 to P5 pipeline with the set rule, the wait
buffer with its park reasons, wake flag and order per line, one MSHR with its mergeable flag
and the critical-beat steer, the install buffer, one snoop entry, one writeback entry with
its data-valid flag, the write-address table and the grant table. Releases are registered
and seen in the cycle after the table change, as in the design. Core requests are
ReadShared and Evict. The stash port has one wait-buffer slot and sends full and partial
line writes, and a second write of a line can arrive while the first waits for its B.
Memory beats, snoop answers, CompAcks, the memory's acceptance of a victim write and its B
arrive at any time.

A full-line stash that hits a line with holders clears the presence bits in its P5 and
opens the snoop entry. When the last answer arrives, the entry frees without a pipeline
slot, the stash is acknowledged and the line is released at that clock edge. A
back-invalidation frees the same way. Such a direct release is seen one cycle later like any
other release, so it wakes the parked ops of its line and the ops waiting for a snoop entry,
and sets the wake flag of the op in flight. A partial stash over holders parks, its recall
completes with a completion op in the pipeline, and the stash then replays as a hit. A
partial stash miss takes the MSHR, which accepts no merge, and is acknowledged at the
install. A full-line stash miss installs its line in its own P5.

With ``READ_UNIQUE`` true the cores also send ReadUnique. A ReadUnique hit on a line with
other holders opens the snoop entry with ``SNP_INV`` to each of them, parks, and replays as a
hit once the completion op has cleared their presence bits. A ReadUnique miss opens an MSHR
that accepts no merge, and its target is granted E. A core sends ReadUnique only for a line
that it neither holds nor awaits, as the L2 rules require.

With ``PREFETCH`` true the slice also has a prefetch queue of one entry, which takes a
prefetch of either line at any time. The queue issues into P1 only in a cycle that no other
flow takes and only while no prefetch MSHR is open, which is the cap for one MSHR. In P5 the
prefetch is dropped when its line hits, is busy or has parked requests, when the MSHR is in
use, and when the way is not free or its line has a holder. Otherwise it takes the way and
opens the MSHR as a prefetch MSHR with no target. A ReadShared merges into it as into a
demand MSHR, up to the registration of the first R beat, and is granted S. Every later
request to the line parks and replays as a hit. The install sets the presence bit of each
merged target and no exclusive owner, and with no target it leaves the line with no holder.

A full-line stash whose lookup finds a prefetch fill with no target, and no other open
transaction on the line, takes the way in its own P5. It writes the line, clears the pending
flag, is acknowledged and releases the line. A fill still in the MSHR is marked dropped, so
it matches no later lookup and its last beat frees the MSHR without an install. A fill
already in the install buffer is removed from it in that P5, before its install op can
issue. A partial stash, or a full-line stash that finds a merged target, parks until the
install and replays as a hit.

It checks that a merge never lands after the first beat was steered, which for a prefetch
MSHR is the beat kept for the install, that an op never finishes before an older parked op
on its line, inclusion of tracked copies, one owner, that a core granted E is the only core
holding the line (single writer), that a pending way always has its fill, that a stash is
acknowledged only once no core holds the line, that a second stash of a line is not written
before the first one's acknowledgment, and deadlock freedom (a state that can only repeat
itself before the run is quiescent is a deadlock). Every stash write marks a fill of its line
that is still open as old, and the model checks that an old fill is never installed and
never sent to a core, and that a dropped fill has no target.

The model leaves out more than one set and bank, WriteBack and CleanUnique ops, data values
other than the old-fill mark (the message model covers them), the response buffer, and
resource shortage of more than one entry. Snoop answers carry data only for a
back-invalidation, because a full-line recall frees directly whether or not data came back,
and the partial recall and the ReadUnique snoop take their completion op either way.

For the prefetcher it leaves out training, streams and DISTANCE (a prefetch of either line
can arrive at any time), more than one queue entry and prefetch MSHR, pinned ways (the one
way is never pinned), and the LLC dirty bit. A prefetch victim therefore never takes a
writeback entry, and the drop for want of one is not reached. The drops for windows,
bandwidth holds and sweeps, fill errors and the counters are left out too. With one MSHR
the model cannot hold a dropped fill and a new fill of the same line at once, which the RTL
allows.

Window model
~~~~~~~~~~~~

``dv/model/isl_range.m`` models the opening and closing of one window across two slices,
each homing one line of the window, for two L2s. The line of slice 0 starts in memory and
is brought in by a fill, and the line of slice 1 starts in the slice. Each slice adopts the
committed enable at its own time and walks the steps of the window controller: CLOSED, then
OPENING as settle, drain, ready, recall and sweep, then OPEN, CLOSING and CLOSED. While it
settles, requests may still be decided under CLOSED. The snapshot is taken when the settle
ends, and the drain waits for the fill, snoop entry and grant entries it holds. A fill
records its grant class when it opens (``GNT_RO`` in OPENING and OPEN, S only in CLOSING),
takes its grant entries at once for a tracked class, and a ReadShared merges into it only
with the same class. A request that needs a snoop stays queued and is decided again when the
snoop entry frees, as the tag pipeline replays it. After the recall a ReadShared clears the
presence bits and gets RO with no snoop, and the sweep clears them in the slice. In CLOSING,
ReadUnique and CleanUnique wait until CLOSED. A range snoop from either slice acts on the
lines of both slices in the L2, as the L2 rules require, and SnpRangeInv marks each
outstanding ReadShared so that a late RO grant is used once. Requests, snoops, CompAck,
WriteBack and Evict follow the message model. It checks the same single writer, data values,
inclusion and window properties, that no core keeps a copy of a line its slice does not
hold, and that no core keeps an S, E or M copy of a line once its slice has had every
range-recall acknowledgment.

The model leaves out victims, stash writes, the cycle timing of the settle step and of the
wake of parked writes, and more than one line per slice. A window opening that meets a
stash recall is checked in the message model (``msg_stash_window``).

L2 stash model
~~~~~~~~~~~~~~

The message model also covers stashing into a named core's L2 (Interface specification,
section L2 stash) when its constant ``L2_STASH`` is true, as in the ``l2_*`` runs. This part
was written and run before the feature's RTL. Every stash then names a core, the home has
``OFFERS`` offer entries, and the named L2 answers ``SnpStash`` with StashAccept or
StashDecline. The offer is made when the stash line write is acknowledged without error, so
for a full-line stash over holders it is made when the last ``SNP_INV`` answer is in. With no
free entry the offer is skipped. Each entry has its own ``SnpStash`` and answer in flight,
unordered with the line snoops and responses, which allows every order that the channels
allow. The L2 accepts only with no copy and no request outstanding on the line, and it may
decline any offer. From the accept on, it treats the line as having a ReadShared
outstanding. The home turns an accepted entry into a pull, which it issues as that core's
ReadShared and which frees the entry. A decline frees the entry at once. With ``L2_STASH``
false no offer is ever made, and the other runs reach exactly the states they reached before
this part was added.

The ``l2_*`` runs check the properties of the message model and, in addition, that an
accepted entry always stands for exactly one outstanding ReadShared of its core with no copy
held, and that every offer is answered and every pull granted before the run ends (deadlock
freedom). Besides the covers of the message model, their covers include an offer meeting the
named core's own ReadShared, Evict, WriteBack and copy, an offer that is skipped, a second
stash behind an offer, a pull waiting on another core's ReadUnique, an offer outstanding
while its line is evicted and while its window opens, a pull answered read-only, an accepted
pull marked by a closing window, and a core that has accepted answering a line snoop.

The L2 stash part leaves out the L2's transaction IDs and its room for the line (an L2
declines at will, which covers running out), an accept with an ID that the core already has
outstanding, the offer counters and the stash's partition. The message model has one home,
so the barrier between slices is reduced to the opening wait of one slice. The window run
stashes only the line in the window (``STASH_WINDOW_LINE_ONLY``) to stay within five
minutes.

The L2 stash runs found no fault in the protocol at these sizes, so no counterexample
needed a replay test. Writing this part fixed these points, which the Interface
specification states:

- With two offer entries, two offers of one line to one core can be in flight at once. The
  L2 answers each from its state when it arrives, so after accepting one it declines the
  other (``l2_two_offers``).
- ``SnpStash`` is not held back while the core's CompAck for the line is outstanding, as a
  line snoop is. The L2 then holds the line or awaits its grant, and declines.
- A core that has accepted was snooped before its pull was served only in the window run,
  where a back-invalidation of a window line between the range recall and the sweep reaches
  its stale presence bit. It answers without data.
- A window opening does not wait for offers or for accepted pulls that have not issued,
  because they hold nothing in the slice. A pull served after OPENING began gets RO.

Runs
~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Model and settings
     - States
     - Time
     - Result
   * - ``msg_core``
     - message model, core requests, commits, 5 requests
     - 3,491,533
     - 83 s
     - no error
   * - ``msg_stash``
     - message model, core requests, full and partial stashes, 5 requests
     - 1,634,695
     - 57 s
     - no error
   * - ``msg_stash_errors``
     - message model, core requests, full and partial stashes, fill DECERR, commits,
       3 requests
     - 276,847
     - 9 s
     - no error
   * - ``msg_stash_window``
     - message model, core requests, full-line stashes, a window opened and closed,
       4 requests
     - 3,750,662
     - 136 s
     - no error
   * - ``msg_window``
     - message model, core requests, a window opened, closed and opened again, 4 requests
     - 3,540,584
     - 89 s
     - no error
   * - ``pipe_base``
     - pipeline model, core requests, 4 requests
     - 3,493,206
     - 42 s
     - no error
   * - ``pipe_stash``
     - pipeline model, core requests and full-line stashes, 4 requests
     - 8,804,752
     - 103 s
     - no error
   * - ``pipe_stash_partial``
     - pipeline model, core requests, full and partial stashes, 3 requests
     - 1,040,282
     - 11 s
     - no error
   * - ``pipe_unique``
     - pipeline model, core ReadShared, ReadUnique and Evict, 4 requests
     - 7,785,506
     - 88 s
     - no error
   * - ``pipe_pf``
     - pipeline model, core requests, full-line stashes and prefetches, 4 requests
     - 12,411,252
     - 149 s
     - no error
   * - ``pipe_pf_unique``
     - pipeline model, core requests with ReadUnique, full-line stashes and prefetches,
       3 requests
     - 1,362,090
     - 14 s
     - no error
   * - ``pipe_pf_partial``
     - pipeline model, core requests, full and partial stashes and prefetches, 3 requests
     - 1,269,500
     - 14 s
     - no error
   * - ``range_base``
     - window model, 4 requests, the window opened and closed once
     - 3,728,803
     - 105 s
     - no error
   * - ``l2_base``
     - message model with L2 stash, one offer entry, full and partial stashes, one way,
       3 requests
     - 675,789
     - 19 s
     - no error
   * - ``l2_two_offers``
     - message model with L2 stash, two offer entries, full-line stashes, one way,
       3 requests
     - 1,138,781
     - 33 s
     - no error
   * - ``l2_window``
     - message model with L2 stash, full-line stashes of the window line, one way, a window
       opened and closed, 3 requests
     - 2,102,315
     - 57 s
     - no error
   * - ``msg_no_drain``
     - ``msg_window`` with one opening and closing, without the opening wait of DR6
     - 6,525
     - under 1 s
     - finds a tracked copy left by the range recall, as expected
   * - ``msg_stash_early_ack``
     - ``msg_stash`` with 3 requests, a full-line stash over holders acknowledged at its
       pass
     - 902
     - under 1 s
     - finds a core holding data older than an acknowledged stash, as expected
   * - ``msg_partial_one_pass``
     - ``msg_stash`` with 3 requests, a partial stash over holders written in one pass
       like a full line
     - 1,088
     - under 1 s
     - finds a partial stash merged over stale data, as expected
   * - ``pipe_no_wake``
     - ``pipe_base`` without the wake flag of R2-5
     - 148,682
     - 1 s
     - finds a deadlock, as expected
   * - ``pipe_no_direct_wake``
     - ``pipe_stash`` with 3 requests, where a snoop entry that frees without a slot wakes
       nothing
     - 5,061
     - under 1 s
     - finds a deadlock, as expected
   * - ``pipe_no_direct_flight_wake``
     - ``pipe_stash`` with 3 requests, where that release wakes parked ops but does not
       set the wake flag of the op in flight
     - 36,543
     - under 1 s
     - finds a deadlock, as expected
   * - ``pipe_pf_no_holder``
     - ``pipe_pf`` with 3 requests, where a prefetch fill is installed with no holder
       whatever merged (PF1)
     - 44,099
     - under 1 s
     - finds a copy outside the presence vector, as expected
   * - ``pipe_pf_merge_late``
     - ``pipe_pf`` with 3 requests, where a prefetch MSHR takes merges until its last beat
       (PF3)
     - 26,568
     - under 1 s
     - finds a merge after the first beat was steered, as expected
   * - ``pipe_pf_install_kept``
     - ``pipe_pf`` with 3 requests, where a full-line stash takes the way of a prefetch
       fill but neither drops its beats nor cancels its install (PF2)
     - 14,169
     - under 1 s
     - finds fill data older than the stash sent to a core, as expected
   * - ``l2_no_accept_rule``
     - ``l2_base`` with full-line stashes only, where an L2 accepts whatever it holds
     - 190
     - under 1 s
     - finds an accepted offer that does not stand for a ReadShared, as expected
   * - ``range_no_barrier``
     - ``range_base`` without the barrier of R2-1, 3 requests
     - 85,815
     - 2 s
     - finds a dataless grant to a core without a copy, as expected
   * - ``range_no_settle``
     - ``range_base`` with the snapshot taken as OPENING starts, 3 requests
     - 76,333
     - 2 s
     - finds a tracked copy after the range recall, as expected

The times are from one run of ``make model`` with two checker threads per run (Rumur
2025.02.02, gcc 12.4) on an 8-core Intel Xeon machine at 2.0 GHz with 23 GiB of memory.
Other jobs kept its one-minute load average between 7 and 21, about 14 on average, so the
times overstate those on an idle machine. All 28 runs took 25 minutes, and the longest run
took 149 s (``pipe_pf``), inside the five-minute limit. ``pipe_pf_install_kept`` was checked
again on its own after its expected error was widened to both ways the old fill shows, and
its figures are from that run. ``pipe_stash`` and ``pipe_stash_partial`` reach 1,416 and 16
more states than before the prefetch was added, because the model now records which copies
were granted E for the single-writer check. With ``PREFETCH`` and ``READ_UNIQUE`` false the
model is otherwise unchanged. Where a run stops at an error, its state
count varies from run to run, because the checker's threads share the search. Every cover
property of a run must be hit, or the checker reports an error. The covers include a merge
in the steer cycle, a replay set by the wake flag, a back-invalidation returning dirty data,
a WriteBack waiting on a back-invalidation, a dataless upgrade, a use-once RO grant, and for
the stash a store ordered before a full-line stash, dirty data dropped by its recall, a
WriteBack and an Evict crossing the recall, a second stash and a core read waiting on it, a
window opening that waits for it, and an op in flight that meets its direct release.

The prefetch runs cover each drop reason that the model has, a merge into a prefetch MSHR
and one in the cycle its first beat is steered, a ReadShared parked after that beat, installs
with and without a merged target, and a full-line stash that takes a prefetch fill in its
MSHR, after its first beat, in the install buffer, served from a writeback entry, and in the
MSHR at the stash's lookup but in the install buffer at its P5. They also cover a read that
hits the stash's line while the dropped fill is open, a miss waiting for the dropped fill's
MSHR, a full-line stash and a partial stash parked on a prefetch fill, and a full-line stash
recall and another core's ReadUnique that reach a copy merged into a prefetch fill. The
cover of a fill served from a writeback entry needs four requests and is checked in
``pipe_pf`` alone.

The runs after ``l2_window`` each drop one rule of the design and pass only when the
model finds the failure that rule prevents, which shows that the models can see those
faults. Without the opening wait, a ReadShared granted E before OPENING still holds its copy
when the range recall is acknowledged. If a full-line stash over a holder is acknowledged at
its pass, the holder still has its E copy when B arrives, and a read by that core after B
returns the old data. If a partial stash over a holder in M is merged in one pass, its bytes
land on the array's old data and the holder's store outside the strobes is lost. Without the
wake flag, a ReadShared finds its line held by a victim's writeback entry, the entry settles
while the request is in P3, and the request parks with no release left to wake it. If the
direct release of a full-line stash recall wakes nothing, a ReadShared parked on the line
waits forever. If it wakes parked ops only, a ReadShared issued just behind the stash reads
the line busy in P1, the last ``SNP_INV`` answer frees the entry in that cycle, and the read
parks at P5 after the release and is never woken. If an L2 accepts an offer while it has
its own ReadShared of the line outstanding, the pull stands for a second request of one core
on one line. Without the barrier, slice 1 answers a
CleanUnique with a dataless grant after the range recall of slice 0 has made the L2 drop its
copy. Without the settle time, a ReadUnique miss decided under CLOSED just after the window
started opening is missing from the snapshot, and its E grant reaches the L2 after the range
recall was acknowledged.

The three ``pipe_pf_*`` fault runs put back the faults PF1 to PF3 of the design review,
Stream prefetcher for the packet ring. If a prefetch fill is installed with no holder, a
ReadShared that merged into it keeps an S copy whose presence bit was never set. If a
prefetch MSHR takes merges until its last beat, a ReadShared issued as the MSHR opens reads
the mergeable flag in P4 after the first beat has gone to the install alone, merges in P5,
and would receive only the second beat. If a full-line stash takes the way of a prefetch
fill but the fill is kept, a ReadShared issued as the stash leaves P5 still matches the MSHR
in P1, merges in P5 and is sent memory's old data. In another search
order, the stash's lookup finds the fill in the MSHR, the last beat moves it to the install
buffer before the stash's P5, and the install then writes the old data over the stash.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Decision
     - Test
   * - Snoop data can reach the slice before its ``SRSP_ACK_DATA``, because WDAT and SRSP are
       separate channels. The first model version rejected it.
     - The snoop entry takes data from a core whose answer is outstanding and completes when
       the answer and both beats are in.
     - ``top_snoop_data_early``
   * - A dirty victim held only by sharers had its back-invalidation linked to its writeback
       entry, which could be written to memory and freed before the snoop finished.
     - Only a victim with an exclusive owner links its snoop result to the writeback entry.
       Sharers never return data.
     - ``top_dirty_shared_victim``
   * - The merge window depends on the stage that reads the mergeable flag. The first
       pipeline model read it in P3, and a merge then landed after the first beat was
       steered, so its target was lost.
     - P4 reads the registered flag of its own cycle, and a merge at P5 is included in a
       steer in the same cycle.
     - ``tb_isl_mshr``, ``top_random``
   * - A request from a core whose own CompAck for the line is outstanding would take a
       second grant entry for one core and line.
     - Such a request waits for the CompAck.
     - ``top_random``
   * - An op decided in P3 under CLOSED takes its MSHR, snoop entry or grant entry in P5,
       after its window already shows OPENING. A snapshot taken when OPENING starts misses
       it, and the range recall can overtake its E grant.
     - The snapshot is taken once OPENING has been registered for four cycles.
     - ``tb_isl_win_ctl``, ``range_no_settle``
   * - A holder in E or M keeps its copy after a full-line stash has written the line, until
       its ``SNP_INV`` arrives, and can still read and store to it.
     - Such a store is ordered before the stash. The holder answers with its data, which the
       stash drops, and B waits for the last answer, so no core reads the older data after
       B.
     - ``msg_stash``, ``msg_stash_early_ack``, ``top_recall_late_answer``
   * - A full-line stash recall whose answer brings data has, like one without data, no
       state or array work left, because the data is dropped.
     - Its entry frees without a pipeline slot whether or not data came back. A design
       that spends a completion slot on the data case is also safe, since that is the path
       of every other completion.
     - ``pipe_stash``, ``top_recall_writeback``
   * - An entry that frees without a slot releases its line outside the pipeline, so an op
       that read the line busy can reach P5 after the release.
     - The direct release is a release like any other. It wakes the parked ops of its line
       and the ops waiting for a snoop entry, and sets the wake flag of the op in flight.
     - ``pipe_no_direct_wake``, ``pipe_no_direct_flight_wake``,
       ``top_recall_release_parked``, ``top_recall_release_flight``
   * - A WriteBack or Evict from a holder crosses the ``SNP_INV`` of a full-line stash.
     - Both wait while the recall entry keeps the line busy. The holder answers with its
       data because its WriteBack is outstanding, the data is dropped, and the WriteBack then
       gets ``RSP_WRITE_STALE`` because the pass cleared the presence bits.
     - ``msg_stash``, ``top_recall_writeback``
   * - A second stash of the line, or a core request, arrives while a full-line stash
       recall is open.
     - It waits for the line and is served after the first stash's B, so a second stash's
       B follows the first and its data stays.
     - ``msg_stash``, ``pipe_stash``, ``top_recall_second_stash``
   * - A window starts opening while a full-line stash recall is open in its range.
     - The opening waits for the recall entry, as for every snoop entry in the range.
     - ``msg_stash_window``
   * - The first beat of a prefetch fill goes to no core and is kept for the install. A
       ReadShared that merged after it would receive only the second beat (PF3).
     - A prefetch MSHR accepts a merge only from a ReadShared whose P4 is no later than the
       cycle in which the first beat is registered. That merge is included in the steer in
       its P5, and a ReadShared one cycle later parks and replays as a hit.
     - ``pipe_pf``, ``pipe_pf_merge_late``
   * - A fill installed with no holder after a ReadShared merged leaves an S copy outside
       the presence vector, so a later full-line stash or ReadUnique misses it (PF1).
     - The install sets the presence bit of every merged target. Merged targets hold S, so
       the line has no exclusive owner.
     - ``pipe_pf_unique``, ``pipe_pf_no_holder``
   * - The last beat can move an untargeted prefetch fill from its MSHR to the install
       buffer between a full-line stash's lookup and its P5. The install op is then ready
       to issue in the cycle of that P5.
     - The stash drops the fill wherever it is in its P5. An install buffer entry is cleared
       in that cycle, so the install op never issues, or it would write the old data over
       the stash.
     - ``pipe_pf``, ``pipe_pf_install_kept``
   * - A prefetch of a line that sits settled in a writeback entry is served from that entry
       with no AR, and a full-line stash can take that fill.
     - The fill's beats are dropped whether they come from R or from the entry. The model
       does not tell the two apart, so the RTL must drop the forwarded beats too.
     - ``pipe_pf``
   * - A dropped fill keeps its MSHR until its last beat, while no lookup matches it, so a
       miss can wait for that MSHR.
     - The last beat frees the MSHR and wakes the ops that wait for one, as any MSHR
       release does.
     - ``pipe_pf``

The first three rows and the fifth are counterexamples from model runs, and the fourth came
up while the message model was written. The rows on the stash came up while the one-pass
recall was added to the models, and the runs named show each outcome. The top-level tests
named replay them. The rows on the prefetcher come from the pipeline model before the
prefetcher's RTL. Their top-level tests are still to be written, and each must replay the
cycle order that the runs named show. The message model also had to fix the outcome of every race listed in
the Interface specification, section Where requests meet. Those outcomes are its rules.
