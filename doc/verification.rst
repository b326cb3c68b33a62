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
     - ``tb_isl_fifo``, ``tb_isl_secded``, ``tb_isl_ram``, ``tb_isl_misc``
     - FIFO order and flags, every single-bit error corrected and double-bit error detected,
       RAM and macro tiling, arbiter, priority encoder and slice hash against simple models
   * - units
     - ``tb_isl_alloc``, ``tb_isl_tag_pipe``, ``tb_isl_mshr``, ``tb_isl_snoop``,
       ``tb_isl_wb``, ``tb_isl_data_ctl``, ``tb_isl_stash``, ``tb_isl_xbar``, ``tb_isl_cfg``
     - each unit against its own model, at full and proof size
   * - slice
     - ``tb_isl_slice_fe``, ``tb_isl_slice``
     - front end rules, and the slice against its external ports with directed DR1, DR2,
       DR3 and DR8 cases and random traffic
   * - top level
     - ``isl_llc_tb``
     - eight L2 models, a packet engine, four memory models and an APB driver, checked by the
       reference model

The top-level L2 models follow the L2 rules of the Interface specification and check the
block against them. The memory models have variable latency (and a fixed 60-cycle mode for
the targets), reorder across IDs, apply random backpressure and inject SLVERR, DECERR and
poison on a chosen beat. The packet engine issues INCR, WRAP and FIXED bursts of every size
with sparse strobes, random IDs, gaps and random BREADY. Every channel has a bound checker
and every test a cycle watchdog.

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
     - no transfer accepted in reset, credits returned again, traffic resumes
   * - ``top_random``, ``top_random_small``
     - random traffic from eight cores and the packet engine, backpressure everywhere
     - reference model on every beat, grant, B and memory write
   * - ``top_perf_hit``, ``top_perf_load``, ``top_perf_stash``, ``top_stash_rate``,
       ``top_fill_bw``
     - the conditions of the Performance table
     - the targets of the Performance table
   * - ``top_commit_mid_fill``
     - a commit that removes ways while fills are in flight
     - each fill installs in the way it was given
   * - ``top_window``
     - a window opened and closed under traffic
     - RO grants, refused writes, SnpRangeRecall and SnpRangeInv, states
   * - ``top_registers``
     - every register
     - reset values, access rules, refused commits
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
     - stash data merged over the core's data, nothing lost
   * - ``top_final_clean``
     - random traffic, then RECALL and CLEAN over all memory
     - memory equals the reference model (needs the maintenance engine)
   * - ``top_window_two_slices``
     - a CleanUnique to a window line of one slice while another slice opens the window first
     - no dataless grant reaches a core whose copy the range recall dropped (R2-1). Not
       written yet.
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
- Stash bursts of each type and size, several IDs in flight, and SLVERR on B.
- SLVERR, DECERR and RUSER poison on each beat of a fill.
- Corrected and uncorrectable data errors, and a scrub dropped for a newer write.
- Each park reason, and a replay caused by the wake flag.
- A full wait buffer, MSHR table, snoop table, grant table and response buffer, and the
  writeback entries down to those kept for maintenance.
- Two critical beats for one core in one cycle.
- A commit under traffic and each reason a commit is refused.
- A reset in mid-traffic and an access in the first cycle after reset.
- Each request in each window state, once windows are built.

Formal proofs
-------------

At the proof size the formal target proves the customer's seven properties, each also
written as a concurrent assertion and run in simulation: a single writer per line, inclusion
of every tracked private copy, no untracked copy outside a window, no two MSHRs for one line,
allocation only into ways the committed generation allows, pinned lines evicted only by a
stash, and a reply to every request within a stated depth. A bounded proof states its depth.

``make formal`` runs one SymbiYosys job per property on the whole block (``isl_llc``) at the
proof size. The harness (``dv/formal/isl_llc_formal.sv``) models the L2s, memory, stash port
and APB around the block, and properties of internal state are bound into the tag pipeline
and the MSHR unit. Every run is a bounded check with the smtbmc engine and yices, starting
from the state the design reaches after the reset walk, so the depth counts cycles after the
walk. The concurrent twins are in ``dv/sva/isl_llc_formal_sva.sv``.

.. list-table::
   :header-rows: 1

   * - Property
     - Run
     - Environment
     - Depth
     - Result
   * - 1 single writer (no exclusive line with a second presence bit, no E grant beside
       another grant for the line)
     - ``isl_llc_p1``
     - 2 cores, stash
     - 23
     - pass (16 min on a loaded machine)
   * - 2 inclusion of one freely chosen line, followed at the ports
     - ``isl_llc_p2``
     - 2 cores, stash
     - 19
     - pass
   * - 3 no RO grant (no window can open)
     - ``isl_llc_p3``
     - 2 cores
     - 24
     - pass
   * - 4 no two MSHRs for one line
     - ``isl_llc_p4``
     - 2 cores, stash
     - 22
     - pass
   * - 5 every victim within the mask of the generation the op read
     - ``isl_llc_p5``
     - 2 cores, stash, commits
     - 23
     - pass
   * - 6 pinned lines replaced only by a stash
     - ``isl_llc_p6``
     - 2 cores, stash, commits
     - 21
     - pass
   * - 7 every request answered within 24 cycles
     - ``isl_llc_p7``
     - 1 core, one request at a time
     - 30
     - pass

The first run of property 1 found a fault that simulation had missed: a ReadShared whose
lookup hit an MSHR merged into it after the MSHR was freed at its last beat and given to
another line, so two grants for one line were outstanding, one of them E. The tag pipeline now
refuses a merge into an MSHR that was free at any point after the lookup, and
``tb_isl_tag_pipe`` checks that case.

The environment limits what these results say. Each core has at most two requests open over
32 lines, stash writes are single beats, memory answers within 6 cycles and data is zero, so
ECC is not exercised. The depths reach the first fills and data responses but no snoop, so
snoop races and back-invalidations are left to simulation. Traffic during the reset walk,
reset in mid-operation and maintenance operations are outside the harness. Property 7 follows
one unloaded request at a time and is no bound under contention. No run reached an induction
proof.

Planted faults
--------------

``make mutants`` checks that the tests catch real faults. ``dv/mutants/mutants.tsv`` lists 30
deliberate one-line test bugs, never part of the product, each with its old text, new text
and catching tests. The lines were drawn by ``scripts/mutants.py`` with ``shuf`` across the
units, each unit's share in proportion to its lines of logic and about half in control logic,
and each fault was taken from a fixed list of operators. Each row is applied to a copy of the
RTL and run against its tests, and a row whose tests still pass is a survivor. A survivor
either gets a new test, is proved to change no behaviour (``dv/mutants/equivalent.txt``, whose
proofs run in place of the tests), or is one of at most two waived rows with a written
reason (``dv/mutants/waived.txt``).

Of the 30 rows, 25 are caught by their tests. M21 and M22 (reset values of a payload
register and of an age-matrix row) are proved to change no behaviour by unbounded SymbiYosys
proofs on a miter of the original and the mutated module. M30 (the reset value of a lookup
register that reloads every cycle) is shown equal by a bounded check of 6 cycles from reset
only. M05 and M12 are waived, each with its reason.

Protocol models
---------------

Three Murphi models were written while the first RTL was designed, and the designers
followed the decisions recorded from them. They are checked with Rumur by ``make model``
(outside CI). Each run must end within five minutes, so the runs switch parts of a model off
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

It checks these properties:

- A core in E or M is the only holder of its line (single writer).
- Every copy a core keeps is the newest. Each write marks every other copy of the line
  stale, in caches, array, memory, entries and messages (data values).
- Every S, E or M copy is in the presence vector, in a fill's targets, or owes an answer to
  a back-invalidation (inclusion of tracked copies).
- No core keeps an RO copy of a line outside an open, opening or closing window.
- An exclusive owner is the only present core.
- A fill reads memory only when no write of its line is outstanding, and a second write of a
  line waits for the first one's B. Both are rule guards, so a violation shows as a data
  error (order).
- Every state that is not quiescent has a successor, so every run ends quiescent once its
  request budget is spent (deadlock freedom).

The model leaves out more than one home (the window model checks the barrier between
slices),
pinned ways and partitions, the grant-table size and every other resource limit (entries
are per line and never run out), maintenance operations, poison values, RDAT beat order, and
the timing of the pipeline.

Pipeline model
~~~~~~~~~~~~~~

``dv/model/isl_pipe.m`` models one slice cycle by cycle for two cores and two lines in one
set with one way. It has the P1 to P5 pipeline with the set rule, the wait buffer with its
park reasons, wake flag and order per line, one MSHR with its mergeable flag and the
critical-beat steer, the install buffer, one snoop entry, one writeback entry with its
data-valid flag, the write-address table and the grant table. Releases are registered and
seen in the cycle after the table change, as in the design. Requests are ReadShared and
Evict. Memory beats, snoop answers, CompAcks, the memory's acceptance of a victim write and
its B arrive at any time.

It checks that a merge never lands after the first beat was steered, that an op never
finishes before an older parked op on its line, inclusion of tracked copies, one owner, that
a pending way always has its fill, and deadlock freedom (a state that can only repeat itself
before the run is quiescent is a deadlock).

The model leaves out more than one set and bank, stash, WriteBack and ReadUnique ops, data
values (the message model covers them), the response buffer, and resource shortage of more
than one entry.

Window model
~~~~~~~~~~~~

``dv/model/isl_range.m`` models the opening and closing of one window across two slices,
each homing one line of the window, for two L2s. The line is always present in its slice,
so it has no fills, victims or memory. Each slice adopts the committed enable at its own
time and walks CLOSED, OPENING (waiting for its fills, snoops and grants), OPEN and CLOSING.
A range snoop from either slice acts on the lines of both slices in the L2, as the L2 rules
require. Requests, snoops, CompAck, WriteBack and Evict follow the message model, and it
checks the same single writer, data values, inclusion and window properties, and also that
no core keeps an S, E or M copy of a line whose slice is OPEN.

The model leaves out fills, victims, stash writes, the maintenance sweep (presence bits are
cleared when the recall is acknowledged) and more than one line per slice.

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
     - 74 s
     - no error
   * - ``msg_stash``
     - message model, core requests, full and partial stashes, fill DECERR, commits,
       4 requests
     - 3,172,064
     - 68 s
     - no error
   * - ``msg_window``
     - message model, core requests, a window opened, closed and opened again, 4 requests
     - 3,540,584
     - 55 s
     - no error
   * - ``pipe_base``
     - pipeline model, 4 requests
     - 3,493,206
     - 15 s
     - no error
   * - ``range_base``
     - window model, 4 requests, the window opened and closed once
     - 1,970,163
     - 30 s
     - no error
   * - ``msg_no_drain``
     - ``msg_window`` with one opening and closing, without the opening wait of DR6
     - 9,624
     - under 1 s
     - finds a tracked copy left by the range recall, as expected
   * - ``pipe_no_wake``
     - ``pipe_base`` without the wake flag of R2-5
     - 102,019
     - under 1 s
     - finds a deadlock, as expected
   * - ``range_no_barrier``
     - ``range_base`` without the barrier of R2-1
     - 1,299,307
     - 23 s
     - finds a dataless grant to a core without a copy, as expected

The times are from one run of ``make model`` on an 8-core machine that was also running
other jobs. Where a run stops at an error, its state count varies from run to run, because
the checker's threads share the search. Every cover property of a run is hit, for example a
merge in the steer cycle, a replay set by the wake flag, a back-invalidation returning dirty
data, a WriteBack waiting on a back-invalidation, a dataless upgrade and a use-once RO grant.

The last three runs drop one rule of the specification each and pass only when the model
finds the failure that rule prevents, which shows that the models can see those faults.
Without the opening wait, a ReadShared granted E before OPENING still holds its copy when
the range recall is acknowledged. Without the wake flag, a ReadShared finds its line held by
a victim's writeback entry, the entry settles while the request is in P3, and the request
parks with no release left to wake it. Without the barrier, slice 1 answers a CleanUnique
with a dataless grant after the range recall of slice 0 has made the L2 drop its copy.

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

The first three rows are counterexamples from model runs, and the last came up while the
message model was written. The message model also had to fix the outcome of every race
listed in the Interface specification, section Where requests meet. Those outcomes are its
rules.
