Isotherm LLC architecture
=========================

Isotherm LLC is built as ``P_SLICES`` slices behind a core crossbar. Each slice owns a set of
lines chosen by the slice hash, its own tag and data arrays, its own MSHRs, writeback
entries and snoop entries, and one AXI4 memory master. The stash port splits packet writes
into line writes for the slices. A configuration block holds the run-time settings and the
error logs, and a maintenance engine runs sweeps and sequences configuration changes. A
stream prefetcher follows the cores' reads at the crossbar and sends prefetches to the
slices.

.. code-block:: text

    core ports 0..7 --> isl_xbar <------> isl_slice 0..3 --> AXI4 256-bit masters 0..3
    AXI4 512-bit stash --> isl_stash ------^      ^    ^
    APB --> isl_cfg <------> isl_maint -----------+    |
               +---------- committed configuration ---+
    reads at isl_xbar --> isl_pf --> prefetch queues of isl_slice 0..3

Everything runs on one 575 MHz clock with one asynchronous active-low reset, released
through ``isl_rst_sync``. The ports and their behaviour are given in the Interface
specification. This document describes how the block is built.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Count
     - Job
   * - core crossbar
     - ``isl_xbar``
     - 1
     - core ports to slices by address hash, credits, separate queues per channel class
   * - stash port
     - ``isl_stash``
     - 1
     - AXI4 write slave, line split and merge, B in order per ID, hint decode
   * - slice front end
     - ``isl_slice_fe``
     - per slice
     - input queues, arbitration, bank and set checks, MSHR gate, wait buffer and replay,
       tag walk
   * - tag pipeline
     - ``isl_tag_pipe``
     - per slice
     - tag, state and replacement arrays with parity, one lookup per cycle, the coherence
       decision, grant table, window rules, maintenance scans and actions
   * - window controller
     - ``isl_win_ctl``
     - per slice
     - window states, opening barrier and sweep handshakes, range snoop requests
   * - allocator
     - ``isl_alloc``
     - per slice
     - victim choice by partition mask, SRRIP and pinned age
   * - data array controller
     - ``isl_data_ctl``
     - per slice
     - four banks, two-cycle access, SECDED, correction, poison, scrub
   * - response unit
     - ``isl_rsp``
     - per slice
     - response buffer for hit data and dataless responses
   * - MSHR and fill unit
     - ``isl_mshr``
     - per slice
     - MSHRs, secondary merge, WRAP fills, early restart, install buffer
   * - snoop engine
     - ``isl_snoop``
     - per slice
     - outstanding snoops, back-invalidation, recalls, range snoops
   * - writeback unit and memory master
     - ``isl_wb``
     - per slice
     - writeback entries, write-address table, forwarding, AXI4 ordering
   * - maintenance engine
     - ``isl_maint``
     - 1
     - sweeps, window transitions, per-slice sequencing
   * - configuration block
     - ``isl_cfg``
     - 1
     - APB registers, shadow and committed sets, logs, interrupt, occupancy
   * - stream prefetcher
     - ``isl_pf``
     - 1
     - stream table per core trained at the crossbar's port registers, one prefetch per
       cycle to the slices' prefetch queues

``isl_slice`` is a structural wrapper that connects the slice units by name. Shared pieces
live in ``rtl/common``: the RAM wrappers ``isl_ram_sp`` and ``isl_ram_2p`` (behavioural in
simulation, ASAP7 ``fakeram7`` and ``fakeregfile`` macros when ``ISL_MACROS`` is defined),
``isl_fifo``, ``isl_rr_arb``, ``isl_prio_enc``, the SECDED pair, ``isl_rst_sync`` and
``isl_slice_hash``. ``isl_cfg`` keeps its event counters (occupancy, L2 stash counters, beat
monitors and prefetch counters) in ``isl_cfg_mon``, built from one saturating counter module
``isl_cfg_count``, and its error logs in ``isl_cfg_log``.

Naming
------

Signals carry the prefix of the unit that drives them (``fe_``, ``tp_``, ``al_``, ``ms_``,
``sn_``, ``wb_``, ``dc_``, ``rs_``, ``xb_``, ``st_``, ``cf_``, ``mt_``). Inside the slice
pipeline a stage suffix gives the stage (``_p0`` to ``_p5`` and ``_d1`` to ``_d3``).
Constants come from ``rtl/include/isl_defs.vh`` and derived widths from
``rtl/include/isl_params.vh``. The regulator's level width ``BW_LEVEL_W`` and the debt
constants behind it come from ``rtl/include/isl_bw_params.vh``. A multicast handshake uses a
target vector ``*_tgt`` and an accept vector ``*_acc``. The sender offers one message to every core set in ``*_tgt``, the
receiver sets ``*_acc[c]`` for each core that took it, and the sender clears those bits next
cycle. ``*_tgt`` never depends on ``*_acc`` in the same cycle.

Crossbar
--------

Requests are routed by the slice hash. Each core's requests wait in an ingress queue sized to
its 16 credits. Requests from one core to one slice keep their order within each of two
queues, one for reads and one for CleanUnique, WriteBack and Evict (see Bandwidth
regulation). An L2 has one request outstanding per line, so this gives order per line. A credit returns when the slice takes the request.
Each slice has separate inputs for requests, snoop answers with CompAcks, and WDAT, so snoop
answers always drain. Snoops carry a target vector and go to each target core that holds an
SNP credit. The crossbar registers each ``snp_credit`` pulse at the port and can spend it in
the next cycle, one cycle before it reaches the count. WDAT beats carry their destination
and are routed without lookup. The crossbar keeps one WDAT FIFO per core of
``2 * (16 + 4)`` beats.

RDAT is arbitrated per core over the slices. Every slice offers three lanes. The critical lane
carries first fill beats, the fill lane carries other fill beats and fill errors, and the third
lane carries hit data and dataless responses. The response unit keeps one queue for even and
one for odd cores, and the odd cores' queue shares the fill lane (fill beats win it), so hit
data drains on two lanes. Each queue holds 32 beats, and the front end reserves two slots of a
room count of 32, shared by both queues, for every core op at P0. A dataless response gives one
back at P5. The room is sized so that the front end almost never waits for it at the loaded-hit
rate with an Evict for every read (``top_perf_load_evict``). Critical lanes win, then fill
lanes, then the others, with round-robin inside a class. The critical beat path is the R input
register, then the MSHR steer and the crossbar in one cycle, then the core output register.

Every lane is sent from a two-slot output buffer, as W is in the memory master, because the
crossbar's accepts (``xb_rc_acc``, ``xb_rf_acc``, ``xb_ro_acc``) arrive too late in the cycle
to enable a 256-bit register behind the slice's ports. The slot under the write pointer loads
whenever the buffer was not full at the clock, from the head of the response queue, from a
response written in that cycle, or from the fill beat. An accept moves only the read pointer,
the level and the target bits of the offered slot, and the lane is driven from the older
slot through a two-way mux. A response queue moves its head into the buffer in the cycle it
is written when the buffer has room, so a hit still reaches the crossbar in the cycle after
the data array, and with the accepts held high a lane sends one message per cycle. Only the
critical lane offers a new beat straight from the R register while its buffer is empty.

A ``SNP_STASH`` offer from a slice's offer table leaves on the same snoop output as a line
snoop and spends one SNP credit, but the crossbar takes it only while it holds two or more
credits for the core. The last credit is kept for line and range snoops, so a recall never
waits for credits that offers hold. The answers
come back on the SRSP lanes of the slice named in their home tag. Each lane register holds
the opcode, the home tag and ``srsp_txid`` of its core, so a ``SRSP_STASH_ACCEPT`` reaches
the offer table with the ID that the L2 reserved. The ID is copied on every message and is
read by the slice only with an accept.

A snoop answer or WDAT beat whose home names a slice that does not exist is dropped and
reported on ``xb_err_*`` as KIND 7. Its INFO has the core in bits 15:13, the ``srsp_op`` in
bits 12:10 (0 for WDAT), WDAT in bit 9, SRSP in bit 8 and the local home tag in bits 7:0,
the layout that the slices use for KIND 5 (``PINFO_*`` in ``isl_defs.vh``).

Stash port
----------

``isl_stash`` decodes the hint of each AW once, when the burst is accepted, and keeps it with
the burst in the AW queue. The L2 stash bit is passed on only when ``s_awuser[4]`` is set and
``s_awuser[7:5]`` is below ``P_CORES``. Otherwise the tag carries no L2 stash and a core field
of 0. Every line write of the burst carries the same tag on ``st_sw_tag``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Constant
   * - 4:0
     - transaction index in the stash port
     - ``STAG_TXN_LSB``, ``STASH_TXN_W``
   * - 5
     - L2 stash
     - ``STAG_L2``
   * - 8:6
     - core that receives the offer
     - ``STAG_CORE_LSB``, ``STASH_CORE_W``
   * - 11:9
     - partition of the stash
     - ``STAG_PART_LSB``

The line write queues keep the partition once, and ``st_sw_tag`` takes its top field from
``st_sw_part``. A slice returns the tag unchanged on ``tp_sa_tag``, and the transaction table
matches acknowledgments on bits 4:0 alone, so the hint bits never affect B. The table counts
the acknowledgments of each transaction as they arrive and registers the counts, so B is
offered two cycles after the last acknowledgment when the ID has nothing older waiting.

Slice pipeline
--------------

The front end takes one op per cycle into the tag pipeline. Completions (installs, snoop
completions, WriteBack data, scrubs) go first because they free resources and never park.
Replays from the wait buffer come next, oldest first, then stash and core requests in turn.
Maintenance takes idle slots and at least one slot in eight while it has work. Prefetches
take only slots that nothing else wants (see Stream prefetcher).

The front end is split along these jobs. ``isl_fe_queue`` holds each input queue with its
head register and registered ready, ``isl_fe_arb`` checks the bank and set rules of every
candidate and grants the slot, ``isl_fe_ms_gate`` holds reads that could miss, and
``isl_wait_buf`` keeps the parked ops. ``isl_slice_fe`` connects them and registers the op
into P1. A core request whose head is held by the bank rules moves into the wait buffer
and replays from there. The wait buffer picks its replay for the next cycle once for every
bank the op issued in this cycle may use, and the issued op selects the pick that avoids
its bank, so an offered replay is never blocked by the op issued just before it. Every
pick is registered, and the issued op is registered as a one-hot case that selects among
them in the cycle of the offer, because the op is known too late in its own cycle to steer
the replay fields.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - arbitration, bank and set checks, wait-buffer slot and response room reserved
   * - P1
     - tag, state and replacement read, hazard lookups start
   * - P2
     - tag compare over all ways, parity check, hazard answers registered, active
       configuration sampled, window compare
   * - P3
     - coherence decision, victim choice, maintenance range compare
   * - P4
     - MSHR, writeback, snoop and grant entries chosen, new state, park decision
   * - P5
     - tag, state and replacement write, data array command, park, done and release
   * - D1, D2
     - data array access
   * - D3
     - SECDED correction, critical beat first to the response path

The tag and data arrays have four banks, chosen by ``set[1:0]``. The platform has only
one-port macros, so a tag bank is read in P1 and written in P5 by the same op. The front end
issues no op into the tag bank of the op issued four cycles earlier, nor into the data bank
of the op issued one cycle earlier, nor into a set held by an op in P1 to P4. A stash op
blocks its bank for the next four issue cycles, because a merge holds the data bank for five
cycles. After P0 the pipeline never stalls. An op that cannot proceed parks in the wait
buffer at P5, and core and stash ops issue only with a wait-buffer slot reserved.

A line is busy while an MSHR, an install buffer entry, a snoop entry, a writeback entry, a
write awaiting B, a WriteBack awaiting data, a pending scrub or (for requests that would
snoop) a tracked grant awaiting CompAck holds it. An op that finds its line busy parks with a
reason and wakes on a release of its line or on a free entry of the kind it waits for. Any
release of the line between the op's lookup and its park sets the wake flag, so the op
replays at once. A miss whose candidate ways are all busy parks with ``PK_WAY``. It wakes on
any release in its set or on any freed grant entry, and a grant entry freed while the miss is
in P2 to P5 sets its wake flag. A new request to a line with parked ops parks behind them,
which keeps order per line.

Snoop entries and stash recalls
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop entry holds one line's snoop: the op, the targets, the acknowledgments still owed,
the two beats of returned data and what is done at the end. It is complete when every
acknowledgment is in and, if one of them announced data, both beats are in. Complete entries
leave one at a time through two stages, the first of which reads the beat RAMs. What the
second stage does depends on who made the entry.

.. list-table::
   :header-rows: 1

   * - Entry made by
     - End of the entry
   * - a core request, a partial stash or a read in an opening window that found holders
     - completion op (``OPK_SNP_DONE``) through the front end, which clears the presence
       bits and writes returned dirty data. The parked op replays when the line is released.
   * - a maintenance RECALL
     - completion op, as above
   * - the victim of a miss or a maintenance INVALIDATE (back-invalidation)
     - result to the victim's writeback entry (``sn_wb_*``) when the entry is linked, and
       nothing else. The entry frees without a pipeline slot.
   * - a full-line stash over holders (stash recall)
     - acknowledgment of the stash (``sn_sa_*``) with the error flag clear. Returned data is
       dropped and the entry frees without a pipeline slot.

A full-line stash that hits a line with holders, none of which owes a CompAck, is decided in
P3 like a hit without holders. It writes the data (``DC_WR``) and the tag word with the
presence bits and the exclusive flag cleared and the dirty bit set, takes a snoop entry for
``SNP_INV`` to the holders and frees its wait-buffer slot in P5. It does not acknowledge in
P5. The entry keeps the line busy until the last answer and announced beat, so no request
can see the line while a holder may still have a copy. A partial stash over holders still
parks, recalls and replays, because its bytes must be merged over the owner's data. With no
snoop entry free the full-line stash parks with ``PK_SNP``, as a recall would.

An entry that frees without a slot releases its line on ``sn_rel_valid`` in the next cycle,
outside the pipeline. An op that saw the line busy in P1 and parks after that release is
woken by the wake flag, because every stage from P1 to P5 compares ``sn_rel_addr``
(``a_line_park_release_wake``).

The slice has one stash acknowledgment port (``tp_sa_*``), which P5 and the snoop engine
share. P5 goes first, because the pipeline never stalls. A stash recall's acknowledgment
waits in the second stage, which also holds back the other complete entries, until a cycle
without a P5 acknowledgment (``sn_sa_ready``). While it waits, the front end issues no stash
op and replays no parked stash (``fe_sa_hold``, registered from ``sn_sa_wait``). Only the
stash ops already in P1 to P5 and the installs of partial stash misses can then take the port,
so the wait is bounded by the pipeline depth and the number of MSHRs
(``a_sa_wait_bounded`` allows ``2 * P_MSHRS + 8`` cycles).

Offer table
~~~~~~~~~~~

``isl_offer`` holds the ``P_OFFERS`` offer entries of a slice. It watches the stash
acknowledgment port, which also carries the line (``tp_sa_addr``): the P5 address of the write
or install, or the entry address when the snoop engine acknowledges a stash recall. An
acknowledgment with ``tp_sa_err`` clear and tag bit ``STAG_L2`` set is registered first,
because the port is a late multiplexer after P5. In the next cycle it takes the lowest free
entry, which keeps the line, the core from the tag and the stash's partition. With every
entry in use the offer is skipped. An entry freed in one cycle can be taken from the next.

.. list-table::
   :header-rows: 1

   * - Entry state
     - Leaves on
     - Next state
   * - free
     - a hinted acknowledgment without error
     - waiting to send
   * - waiting to send
     - ``SNP_STASH`` accepted by the crossbar for the entry's core
     - waiting for the answer
   * - waiting for the answer
     - ``SRSP_STASH_DECLINE`` or ``SRSP_STASH_ACCEPT`` from the entry's core
     - free, or accepted with the ID
   * - accepted
     - the pull taken by the request queue
     - free

The offer on show sits in a register that is reloaded in every cycle, in round-robin order,
from the entries waiting to send other than the one just shown, so an offer that the
crossbar refuses for want of SNP credits does not hold back the offers to other cores. The
shown entry is left out whether or not the crossbar takes it, which keeps ``xb_snp_acc``
away from the arbiter.

Offers and the snoop engine's line and range snoops take turns on the slice's snoop output.
A registered select gives the output to the offer table in the cycle after the engine had
it, if an offer waits, and back to the engine in the cycle after an offer was shown, if the
engine reported a snoop on ``sn_snp_wait``. Either side keeps the output while the other has
nothing. The turn passes whether or not the crossbar took the offer, so a line or range
snoop never waits behind an offer that lacks its second SNP credit. The engine raises
``sn_snp_wait`` for a snoop it shows and for one it will show in the next cycle (a new entry
with targets or a range snoop being taken), so a new snoop waits at most one cycle. While an
offer holds the output the engine's accept is held low and its own choice between line and
range snoops does not move (``of_snp_sel``), because two turns that both alternate in every
cycle could lock one of its snoops out.

The first form of this choice put offers behind every waiting snoop of the engine. In the
hinted packet ring larger than the pinned ways the engine then had a back-invalidation
waiting in almost every cycle, offers were shown too rarely, the table stayed full and 153
offers were skipped in one run of ``top_l2s_ring_large``. With turns, no offer of that test
is skipped, and a snoop waits at most one cycle for an offer.

The slice edge registers ``xb_sr_txid`` with the other SRSP fields. A CompAck with a grant
home goes to the grant table, and ``SRSP_ACK`` or ``SRSP_ACK_DATA`` with a snoop home, or any
opcode below ``SRSP_STASH_ACCEPT`` with a range home, goes to the snoop engine. Every other
message goes to the offer table: the offer answers, opcodes 6 and 7, and a CompAck or snoop
answer whose home is of the wrong kind, which would otherwise reach no unit and go unlogged.
An answer counts only when its home tag is ``{HOME_SNOOP, entry}``, the entry waits for an
answer and the entry's core is the lane's own, so every entry takes at most one answer in a
cycle. Any other message is dropped, and the lowest such lane of a cycle is reported as KIND
5 through the table's own holder in ``isl_slice_err``, with no address. The event carries
``of_err_more`` when further lanes were dropped in the same cycle (see Configuration and
maintenance).

An accepted entry is loaded, in round-robin order, into the pull register, which drives the
front end's request queue input in place of the crossbar: ``REQ_READ_SHARED`` for the entry's
core and line, beat 0, the accepted ID and the stash's partition. While a pull is shown,
``xb_rq_ready`` to the crossbar is low, so the crossbar's request waits and the crossbar
returns no REQ credit for the pull. The entry frees when the queue takes the pull, and from
then on the pull is an ordinary core request.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
     - Cycle
   * - ``of_cnt_offer``
     - an entry was taken
     - two cycles after the hinted ``tp_sa_valid``
   * - ``of_cnt_skip``
     - no entry was free
     - two cycles after the hinted ``tp_sa_valid``
   * - ``of_cnt_accept``
     - a pull entered the request queue
     - the cycle after the queue took it
   * - ``of_err_*``
     - an answer was dropped
     - two cycles after the answer leaves the slice edge register

Windows and maintenance in the tag pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tag pipeline is three modules, one per part of the pipeline. ``isl_tag_pipe`` holds the
arrays, the grant table, P1 and P2, ``isl_tag_choose`` holds P3 with the allocator and
``isl_tag_decide``, and ``isl_tag_issue`` holds P4 and P5 with ``isl_tag_resolve``.

The pipeline adopts the window base, limit and enable with each generation and passes them
to ``isl_win_ctl`` as ``tp_act_win_*``. In P2 it compares the page of the op's line with
both windows and combines the result with ``wc_win_state`` and ``wc_win_recalled`` of the
same cycle into three registered flags, which P3 uses:

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when the line is in a window that is
     - Effect in P3
   * - read-only
     - OPENING or OPEN
     - A ReadShared hit gets ``GNT_RO`` with data, no grant entry and home 0, and the line
       loses its presence bits and exclusive flag. A ReadShared miss opens an MSHR of class
       ``GNT_RO`` with no grant entry. ReadUnique and CleanUnique get ``RSP_ERROR``, and a
       stash line is acknowledged with an error.
   * - recalled
     - OPENING with every range-recall acknowledgment in, or OPEN
     - Without it, a read-only ReadShared hit on a line with presence bits first sends
       ``SNP_INV`` to those cores and parks until the snoop completes.
   * - closing
     - CLOSING
     - A ReadShared is tracked and never gets ``GNT_E``, and a miss opens an MSHR of class
       ``GNT_S``. ReadUnique, CleanUnique and stash lines park with ``PK_WIN``.

A line in two windows takes the read-only rules when either window is OPENING or OPEN. A
ReadShared merges into an MSHR only when the classes agree: ``GNT_RO`` with ``GNT_RO``, and
a tracked read with ``GNT_E`` or ``GNT_S``. Otherwise it parks on the MSHR and is served as a
hit after the install. A ``wc_win_wake`` pulse while an op is in P1 to P5 sets the wake flag
of a ``PK_WIN`` park, so an op that parks just after its window closed replays at once.

A maintenance op carries only its set in the line address, so the line lookups mean nothing
for it. It uses the per-way busy masks of the hazard lookups and the pending bit instead. In
P2 the pipeline selects the tag word of ``mt_way`` from the array output and registers it. A
scan compares every way's line with the page range in P3, and P4 builds ``tp_mt_ways`` from
the valid, non-pending ways without a parity error. A window sweep writes the same ways back
with their presence bits and exclusive flag cleared and needs no entry. It ignores the busy
masks, because it runs after the range recall, when every tracked grant in the range has had
its CompAck (``isl_tag_pipe_sva`` checks this). An action op puts its
way's word in the victim word, so it reuses the victim path:

.. list-table::
   :header-rows: 1

   * - Operation
     - Line
     - Entries
     - At P5
   * - CLEAN
     - valid, in range, LLC dirty
     - writeback entry, data read from the array
     - dirty bit cleared
   * - RECALL
     - valid, in range, with presence bits
     - snoop entry, ``SNP_INV`` to the holders
     - no change. The completion op clears the presence bits and writes returned data,
       which makes the line LLC dirty.
   * - INVALIDATE
     - valid, in range
     - as for a victim: snoop entry for holders, writeback entry when dirty or owned
     - tag written invalid, occupancy of its partition decremented
   * - INVALIDATE
     - tag parity failed
     - none
     - way written invalid with good parity, so it can be allocated again
   * - CLEAN, RECALL
     - tag parity failed
     - none
     - no change, ``tp_mt_err``

Any other line is left alone and the op completes. In P4 a maintenance op may take any free
writeback or snoop entry, while core and stash ops never take the last ``WB_KEPT`` writeback
entries or the last ``SNP_KEPT`` snoop entry. An action whose way is busy, or that finds no
free entry, changes nothing and completes with ``tp_mt_retry``. Maintenance ops never park.

Window controller and range snoops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``isl_win_ctl`` keeps a state and a step for each window. A window in CLOSED whose
``tp_act_win_en`` is set shows OPENING on ``wc_win_state`` in that same cycle, and a window in
OPEN whose enable is clear shows CLOSING, so the tag pipeline refuses or parks writes from the
first cycle. An enable that changes during a transition takes effect when the transition ends.
Opening then takes these steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Ends when
     - Output while in the step
   * - settle
     - OPENING has been registered for ``WIN_SETTLE`` (4) cycles. The controller then copies
       the in-use MSHRs, snoop entries and grant entries (``~ms_free``, ``~sn_free``,
       ``~tp_gt_free``) into a snapshot.
     - none
   * - drain
     - every snapshot bit is clear. A bit clears in any cycle its entry shows free.
     - none
   * - ready
     - ``mt_open_go`` arrives
     - ``wc_open_ready``
   * - send
     - ``isl_snoop`` takes the SnpRangeRecall
     - ``wc_rs_valid``
   * - wait
     - ``sn_rs_done`` for this window
     - none
   * - sweep
     - ``mt_sweep_done`` arrives. The window is then OPEN.
     - ``wc_sweep_req`` and ``wc_win_recalled``

The settle time covers an op that was decided in P3 under CLOSED just before the change and
takes its entries in P5, so the snapshot always holds it. Entries taken later were decided
under OPENING and are not waited for. Closing has only the send and wait steps with
SnpRangeInv. The completion makes the window CLOSED and pulses ``wc_win_wake`` in the first
cycle of CLOSED. Both windows may be in transition at once. The controller sends one range
snoop at a time, window 0 first when both wait, and sends the next only after
``sn_rs_done``. Reset returns every window to CLOSED with no range snoop outstanding.

``isl_snoop`` tracks the range snoop in its own registers, outside the snoop entries, so it
never takes an entry that line snoops or maintenance need. It offers one SNP to every core
with ``snp_addr`` the first line of the base page, ``snp_limit`` the last line of the limit
page and home ``{HOME_RANGE, window}``. The range offer and the line-snoop offer share the SNP
output. While both wait, they are shown in alternate cycles, and each keeps the cores that
have not yet taken it, so a core short of SNP credits for one offer never holds back the
other. Each core's ``SRSP_RANGE_ACK`` counts once, and only after that core took the snoop.
``sn_rs_done`` follows the last acknowledgment by one cycle. A range acknowledgment that is
not owed is dropped and logged as a protocol error with the first line of the last range.

Arrays
------

.. list-table::
   :header-rows: 1

   * - Array
     - Per slice at full size
     - Protection
   * - tag and state
     - 2048 sets of 16 ways (tag, valid, pending, dirty, exclusive, presence, partition)
     - parity per way
   * - replacement
     - 2048 sets of 16 two-bit RRPVs and 16 four-bit pinned ranks
     - parity per set
   * - data
     - 4 banks of 8192 lines (512 data bits, 64 check bits, 2 poison bits)
     - SECDED per 64 bits

After reset the front end walks every set and invalidates its tags and replacement state,
four sets every five cycles. The queues accept transfers during the walk, but the slice
serves nothing until it ends.

Budgets
-------

The unloaded read hit takes 13 cycles against the 14-cycle target.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - core port input register
     - 1
   * - crossbar to slice
     - 1
   * - P0 to P5
     - 6
   * - data array access
     - 2
   * - correction
     - 1
   * - slice to crossbar
     - 1
   * - core port output register
     - 1

An MSHR turns over in 64 cycles with a 60-cycle memory, which is exactly what 32 MSHRs need
to carry the port's 32 bytes per cycle (see MSHR life below). A writeback entry lives about 10 cycles (about 30 with a
back-invalidation), because the line's address moves to the 40-entry write-address table at
the last W beat. At one stash line per four cycles per slice, with every stash evicting a
dirty pinned line, about 8 of the 14 entries not kept for maintenance are in use.

P3 and P4 are separate stages because candidate masking, SRRIP and pinned-age selection, the
victim mux and the joint grant of MSHR, writeback and snoop entries take about 20 gate
levels, beyond one 1739 ps cycle.

MSHR life
---------

A miss allocates its MSHR at P5 and offers its read to the memory master in the same cycle.
The memory master checks the line against the writeback entries and the write-address table
in that cycle and loads its AR register, so AR leaves in the next cycle. The table below
follows one MSHR with a 60-cycle memory and no backpressure.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - miss at P5 allocates the MSHR, the read goes to the AR register
   * - 1
     - AR handshake
   * - 61
     - first R handshake, merges into the MSHR close
   * - 62
     - first beat in the R register, steered to the critical lane, last R handshake
   * - 63
     - last beat in the R register, the MSHR shows free, the next miss picks it at P4
   * - 64
     - the next miss allocates it at P5

A beat entering the R register takes a copy of every field of its MSHR that its steer, its
install entry and the error log need. A last beat frees its MSHR in its first cycle in the R
register, and while it waits there for its lanes or the install buffer the MSHR may already
hold the next fill. The held beat keeps its copy, is compared with every lookup as a line in
the install buffer, and changes nothing in the MSHR table when it leaves. An MSHR of a partial
stash is freed when its last beat leaves the R register instead, because the next stash in
that MSHR would overwrite the stash bytes first. Same-ID order on AXI keeps the first beat of
the next fill behind the last beat of the old one.

Each filled line takes two pipeline slots, its miss and its install op, so one beat per
cycle uses every slot. A read that parked for lack of an MSHR would need a third. The MSHR
gate in the front end therefore holds core reads at P0 until an MSHR is expected at P4. It
ages every MSHR in use from the cycle its free flag falls and counts an MSHR as available
from age 57, five cycles before it frees with the 60-cycle memory. A read may issue while the
count of free and due MSHRs exceeds the reads in P1 to P5. A read held for eight cycles
issues anyway, because a hit needs no MSHR. Misses that parked for an MSHR wake when an MSHR
frees or reaches age 56. A slower memory only makes reads park as they would without the
gate.

R beats enter through a registered ``m_rready`` and a one-beat skid beside the R register.
A beat that meets a held R register waits in the skid, and ``m_rready`` falls until the skid
is empty. ``m_rvalid`` reaches only valid flops, and the data registers and the MSHR copy
load on enables made from flops and the R register's take.

Slice edge
----------

The slice registers the snoop answers (``xb_sr_*``) and the write data beats (``xb_wd_*``)
that the crossbar delivers, before it decodes their home tags. The home index of a WDAT beat
selects the writeback entry or snoop entry whose 256-bit data register loads, and that
decode with its fan-out does not fit behind the input delay that the slice layout gives its
ports. Both channels have no backpressure, so the register is a plain pipeline stage: every
snoop answer, CompAck and WDAT beat reaches its unit one cycle later, in its order. The
``srsp_txid`` of each lane is registered with its opcode and home tag.

After the register a WDAT beat with a ``HOME_WBUF`` home goes to the writeback unit and every
other beat goes to the snoop engine. The snoop engine takes a beat with a ``HOME_SNOOP`` home
that an open entry is owed, and drops and logs every other beat as KIND 5, one with a
``HOME_GRANT`` or ``HOME_RANGE`` home included, because no unit is owed such a beat.

Writeback and memory master
---------------------------

``isl_wb`` holds the writeback entries and ``isl_wat`` the write-address table. The AXI4
master of the slice is ``isl_mem_master``. A read loads the AR register at once when no read
waits and nothing holds its line. Otherwise it waits in one of four request slots until it
is served from a settled writeback entry, or until no writeback entry or write awaiting B
holds its line. Each write candidate takes a table entry, whose index becomes its AWID, and
joins a four-entry W queue of writeback entries in AW order. W beats of an entry load only
after its AW was accepted.

W is sent from a two-slot output buffer, so that ``m_wready`` drives no wide load enable.
Its input delay leaves too little of the cycle for the decode and fan-out of a 256-bit
register. A slot loads one beat (data, poison, last and the writeback entry index) from the
head of the W queue whenever the buffer was not full at the clock. ``m_wready`` moves only
the read pointer, the level and ``m_wvalid``, and the port is driven from the older slot
through a two-way mux. With ``m_wready`` held high the buffer holds one beat, loads one and
sends one in every cycle, so W carries one beat per cycle. The writeback entry is freed when
its last beat is accepted, by the index that travels with the beat.

Bandwidth regulation
--------------------

Each slice has one regulator, ``isl_bw_reg``, beside its memory master. The memory master
reports each AR and AW handshake with the partition, a no-partition flag and a debit flag of
the MSHR or writeback entry behind it. The MSHR takes these fields from the op that opened it
and a writeback entry from the op whose allocation took it, so a victim's write is charged to
the partition of the read that evicted it. Maintenance and scrub writebacks carry no
partition. A pull enters the front end as a ReadShared with the stash pin bit of its payload
set, which only stash ops use otherwise, so the tag pipeline can tell it from a core read. Only an entry opened or taken by a core ReadShared or ReadUnique, or by a prefetch, carries
the debit flag.

The regulator registers the handshakes first, because ``m_arready`` and ``m_awready`` arrive
late in the cycle. In the next cycle it updates each enabled partition's level with one add,
one clip against BURST and one subtract, and registers the held vector and the monitor
pulses from the new levels. A charge in cycle t therefore holds the partition in the crossbar
from cycle t+2. The level is ``BW_LEVEL_W`` bits, signed, which holds the lowest level the
specification allows with room to spare. The regulator registers ``cf_gen`` and the limits,
because they arrive late in the cycle, and adopts them by the tag pipeline's rule one cycle
after the tag pipeline.

The crossbar keeps two queues per core and slice, one for ReadShared and ReadUnique and one
for CleanUnique, WriteBack and Evict, over the core's 16 shared slots. Each queue holds its
oldest request whole in a front register and the rest as slot indices, so the arbiter reads
the head's opcode and partition from flops rather than through the slot array. The slice's
arbiter is one round-robin over the heads of both queues of every core, and a read head whose
partition the slice holds is masked before it, so the hold costs one gate and no cycle. A port
request is written into a free slot in the cycle it arrives and the slot is kept only when the
request queues, which keeps the late grant off the slot array's write enable. ``isl_cfg`` sums the monitor pulses of the slices into the ``BW_BEATS`` counters one
cycle later.

Stream prefetcher
-----------------

``isl_pf`` sits at the top level beside the crossbar. It keeps ``P_PF_STREAMS`` streams per
core and hands at most one prefetch per cycle to the slice that homes its line. A slice
serves prefetches only with pipeline slots and MSHRs that demand traffic leaves unused, and
drops any prefetch that would have to wait, so a prefetch never holds up a request.

Stream table
~~~~~~~~~~~~

Each stream holds a valid and a live flag, its region, the line it expects, the line it
fetches next, its count of lines fetched ahead and its partition. Each core keeps an age per
stream for least-recently-used replacement. The table registers ``cf_gen`` and the committed
regions and DISTANCE (``cf_pf_*``) from ``isl_cfg``. Any change of the registered generation
is taken as a COMMIT. In the next cycle the table adopts the new settings and clears every
stream, so a stream never sees its region change under it. When ``cf_gen`` changes in cycle
N, the table is cleared at the end of N+1. Reads that reach the port registers in N and N+1
train nothing, and the old streams can still issue in N and N+1.

The crossbar shows each read that it takes into a core's port register on ``xb_tr_*``
(valid, opcode, line and partition per core). Only ReadShared and ReadUnique train. In the
first cycle the prefetcher compares the read's page with both enabled regions, takes the
lowest-numbered region that contains it, works out the following line in each region, and
registers the result. In the second cycle it matches the read against the core's streams
and advances, creates or leaves them, so a read in the port register in cycle N changes its
stream at the end of N+1 and can affect issue from N+2. Every core has its own training
path, so reads of all cores train in the same cycle.

A stream matches on the line alone, so a read advances a stream that expects its line in
whichever region the read was classed, and the stream then wraps within its own region. A
read that matches two streams advances one, a live stream before one still training, then
the lower entry. A read that matches nothing starts a stream in the read's region in the
core's least recently used entry. This includes a read in one region by a core whose
streams are all in the other. Empty entries are older than used ones, and after reset or a
COMMIT the ages make entry 0 the first to be replaced and entry 1 the next. The smallest
region is one page of 64 lines and DISTANCE is at most 32, so the fetch pointer never laps
the reader.

Issue
~~~~~

A stream wants to issue while it is live and its count is below DISTANCE. It can go when the
home slice of its fetch line (``isl_slice_hash``) raises ``fe_pq_ready`` and does not hold the
stream's partition on ``bw_hold``. One round-robin arbiter over every stream of every core
picks one stream per cycle and drives ``pf_pq_valid`` of its slice with the line and
partition. The streams are numbered core times ``P_PF_STREAMS`` plus entry, and the search
starts at the stream after the last winner. ``fe_pq_ready`` means that the queue has room in
the next cycle and never depends on ``pf_pq_valid``, so the slice takes every prefetch
shown. When a stream issues in the cycle in which a read advances it, the issue counts first
(the count goes up by one), and the read then takes one from the count if it is above zero or
else moves the fetch pointer to the line after the read. The fetch pointer is therefore always
exactly count lines ahead of the expected line around the region. Each prefetch pulses
``pf_cnt_issue``.

Prefetch queue
~~~~~~~~~~~~~~

The front end of each slice holds ``P_PF_QUEUE`` prefetches, each a line and a partition.
The arbiter offers the head to the tag pipeline only in a cycle in which no completion,
replay, maintenance, stash or core op wants the slot and the MSHR gate is open. It also
needs the prefetch MSHRs open in the slice plus the prefetch ops in P1 to P5 to be below the
smaller of ``P_PF_MSHRS`` and ``P_MSHRS``. An issued prefetch counts as a claim on the MSHR
gate, so the core reads that the gate lets through still meet an MSHR at P4. A prefetch op
reserves no wait-buffer slot and no response room and is subject to the bank and set rules
like any op.

The queue drops its head, one per cycle, in every cycle after one in which the maintenance
engine's busy bit for the slice (``mt_slice_busy``) is set or a window of the slice is OPENING
or CLOSING (``PFD_SWEEP``). The front end registers the busy bit and the window state into
one flag (``fe_pf_hush``), so the drop comes from a local flop and stays off the arbitration
path. A walker's first op reaches the front end a cycle after the busy bit rises, so the flag
is up before that op can be issued, and gaps between a walker's ops no longer matter. The
queue also drops its head at once, as a busy drop, when requests for its line wait in the
wait buffer. Both drops are counted.

Tag pipeline
~~~~~~~~~~~~

A prefetch rides through the pipeline as a core ReadShared op of core 0 for beat 0 with no
transaction ID, the stream's partition and the flag ``fe_op_pf`` set. It never parks, never
reports done, takes no wait-buffer slot and returns no response room. Wherever another op
would park or miss without resources, the prefetch is dropped with a reason (``PFD_*`` in
``isl_defs.vh``), which the checkers and cover points use. The drop is decided in P3 and
reported at P5. The reasons are checked in this order:

.. list-table::
   :header-rows: 1

   * - Reason
     - Dropped when
   * - ``PFD_WIN``
     - the line is in a window that is not CLOSED in the slice
   * - ``PFD_HELD``
     - the slice's own held vector holds the prefetch's partition
   * - ``PFD_BUSY``
     - the line has an MSHR, an install-buffer entry or a last beat held in the R register,
       a snoop entry, a writeback entry, a pending way, or a grant still waiting for CompAck
   * - ``PFD_HIT``
     - the line hits
   * - ``PFD_WAY``
     - no victim candidate is left
   * - ``PFD_MSHR``, ``PFD_WB``
     - at P4, no MSHR is free, or the victim is LLC dirty and no writeback entry is free
       other than those kept for maintenance

The victim comes from the active mask of the prefetch's partition without the pinned ways,
without the ways whose line has a presence bit or the exclusive flag set, and without busy
ways. At P5 the way is written with the new line pending, as for a miss, and an MSHR of kind
``MSK_PF`` is allocated with no target. A dirty victim is read into its writeback entry and a
clean victim is dropped. Because the victim has no holder, a prefetch never takes a snoop
entry. The slice reports the drops of each cycle, from its queue and its pipeline, as a count
on ``sl_pf_drop``.

Prefetch MSHR
~~~~~~~~~~~~~

A prefetch MSHR has class S, critical beat 0 and the stream's partition, and it may take any
free MSHR. It issues its read at P5 like any miss, as a WRAP burst at the line base, and its
charges are debited as a core read's. Until a target merges, the first beat goes only to the
install buffer. The install op sets the presence bit of every target, leaves the exclusive
flag and the dirty bit clear, and writes the insert value into the replacement word.

A core ReadShared merges into a prefetch MSHR only when its class fits (a read that would get
RO never merges), its critical beat is 0, and the MSHR is still mergeable. A prefetch MSHR is
mergeable from its allocation until the cycle after its first R beat enters the R register.
The first beat waits in the R register long enough for a merge allowed at P4 to reach it, so
a late target still gets both beats. Merged targets get ``GNT_S``. A pull never merges into a
prefetch fill. It parks, waits for the install and replays as a hit, as does every other
request that cannot merge.

The memory master pulses ``sl_pf_read`` one cycle after the AR handshake of a prefetch fill.
The tag pipeline pulses ``sl_pf_late`` for a core ReadShared or ReadUnique, not a pull, on its
first pass through the pipeline (not a replay) that merges into a prefetch MSHR, or that parks
while its lookup matched a prefetch fill. A request that queued in the wait buffer directly
behind parked ops never makes that first pass, so it is not counted.

Stash over a prefetch
~~~~~~~~~~~~~~~~~~~~~

A full-line stash takes over a prefetch fill when its lookup matched an untargeted,
uncancelled ``MSK_PF`` MSHR or an untargeted prefetch in the install buffer, its tag lookup
hits the pending way, and the line has no snoop or writeback entry. A stash that arrives
after requests have parked on the line queues behind them in the wait buffer, so it never
overtakes them. At P5 the stash writes the data and the tag word (valid, not pending, dirty,
no presence, RRPV 0, the stash's partition, with ``OCC`` of that partition counted up),
acknowledges the stash as a hit and cancels the fill in the same cycle. Lookups whose P1 is
that cycle no longer match the fill. No install op is taken in a cycle in which a stash
cancels a fill at P5. A partial stash, or a stash that finds a fill with a merged target,
parks as before.

A cancelled fill still issues its read if it was waiting, and its beats are taken from R and
dropped. Its install-buffer entry is still pushed and leaves without an install op, but it
still releases the line so that parked requests replay. The MSHR and the buffer entry free as
usual, and the cancelled entry keeps its way busy and counts as an open prefetch MSHR until
it frees. Memory errors on a cancelled fill are logged.

Charges and budget
~~~~~~~~~~~~~~~~~~

A prefetch MSHR and the writeback entry of its victim carry the prefetch's partition with
the debit flag set, so the memory master charges their AR and AW handshakes as it does a core
read's. The regulator's level bound grows by ``4 * (P_PF_QUEUE + P_PF_MSHRS)`` beats, to 592
beats at full size and 148 at the proof size, and ``BW_LEVEL_W`` still holds it. The level
width and the debt constants live in ``rtl/include/isl_bw_params.vh``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Estimate
   * - prefetch rate per slice
     - 8 prefetch MSHRs, each open about 63 cycles, fetch about 0.13 lines per cycle, or
       about 18 GB/s over four slices, against a reader that takes at most one beat per cycle
   * - MSHRs left to demand misses
     - at least 24 of 32 at full size
   * - pipeline slots
     - one more slot per prefetched line than a demand miss needs (the prefetch's own op),
       taken only when no other op wants it, so demand latency and the stash rate do not
       change
   * - coverage
     - a reader of one line every R cycles is covered when DISTANCE times R exceeds the
       memory latency plus the prefetch's own path, about 100 cycles with the testbench
       memory (DISTANCE 16 covers a reader of one line every 16 cycles)

A reader that keeps just behind the packet engine costs no stash a wait, because a stash over
an untargeted prefetch takes the line at once.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``xb_tr_valid``, ``xb_tr_op``, ``xb_tr_addr``, ``xb_tr_part``
     - from ``isl_xbar``, per core
     - request taken into the core's port register
   * - ``cf_gen``, ``cf_pf_en``, ``cf_pf_base``, ``cf_pf_limit``, ``cf_pf_dist``
     - from ``isl_cfg``
     - committed generation, region enables, pages and DISTANCE
   * - ``bw_hold``
     - from the regulators, per slice and partition
     - partition held by the slice
   * - ``pf_pq_valid``, ``fe_pq_ready``, ``pf_pq_addr``, ``pf_pq_part``
     - to each slice
     - prefetch queue input, valid per slice, ready when the queue has room next cycle
   * - ``pf_cnt_issue``
     - to ``isl_cfg``
     - one prefetch handed to a slice
   * - ``sl_pf_drop``, ``sl_pf_read``, ``sl_pf_late``
     - from each slice to ``isl_cfg``
     - prefetches dropped in the cycle, AR handshake of a prefetch fill, read that met a
       prefetch fill

``isl_cfg`` adds the pulses of every slice into ``PF_ISSUED``, ``PF_DROPPED``, ``PF_READS``
and ``PF_LATE`` as it does the L2 stash counters, and holds each sum at 0xFFFFFFFF. The
committed ``PF_CTRL`` resets like its shadow (DISTANCE 16, no region enabled).

Unit interfaces
---------------

Front end to tag pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

The front end registers the op at the end of P0. Every field has the suffix ``_p1``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fe_op_valid``
     - 1
     - op in P1
   * - ``fe_op_kind``
     - 3
     - ``OPK_CORE``, ``OPK_STASH``, ``OPK_INSTALL``, ``OPK_SNP_DONE``, ``OPK_WB_DATA``,
       ``OPK_SCRUB``, ``OPK_MAINT``, ``OPK_INIT``
   * - ``fe_op_slot``, ``fe_op_replay``
     - ``WAIT_W``, 1
     - wait-buffer slot of a core or stash op, op is a replay
   * - ``fe_op_addr``
     - ``LINE_W``
     - line address (the set for ``OPK_INIT``)
   * - ``fe_op_core``, ``fe_op_req``, ``fe_op_beat``, ``fe_op_txid``, ``fe_op_part``
     - various
     - core request fields, or the writing core of WriteBack data
   * - ``fe_op_pf``
     - 1
     - the core op is a prefetch (ReadShared of core 0 for beat 0, the stream's partition)
   * - ``fe_op_pin``, ``fe_op_stag``, ``fe_op_mask``
     - 1, 6, 64
     - stash hint, stash tag, byte mask
   * - ``fe_op_data``, ``fe_op_poison``
     - 512, 2
     - line data and per-beat poison of stash, install, snoop, WriteBack and scrub ops
   * - ``fe_op_tgt``, ``fe_op_grant``, ``fe_op_dirty``, ``fe_op_err``, ``fe_op_sack``,
       ``fe_op_gdrop``
     - various
     - install: targets, grant class, dirty, DECERR on the first beat, acknowledge the
       stash, grant entries to free
   * - ``fe_op_snp``, ``fe_op_hasdata``
     - 2, 1
     - snoop completion: snoop type, dirty data returned
   * - ``fe_op_mnt``, ``fe_op_way``, ``fe_op_range``, ``fe_op_base``, ``fe_op_limit``
     - various
     - maintenance op

Tag pipeline to front end
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``tp_pk_valid``, ``tp_pk_slot``, ``tp_pk_reason``, ``tp_pk_wake``
     - park at P5 with a reason (``PK_LINE``, ``PK_MSHR``, ``PK_WB``, ``PK_SNP``,
       ``PK_GRANT``, ``PK_WAY``, ``PK_RSP``), replay at once when the wake flag is set
   * - ``tp_dn_valid``, ``tp_dn_slot``
     - core or stash op finished, slot free
   * - ``tp_rel_valid``, ``tp_rel_addr``
     - an op that changed a line's state wrote P5
   * - ``tp_rs_unresv``
     - response slots reserved at P0 and not used
   * - ``tp_gt_free``
     - free vector of the grant table

Releases arrive from the other units as a pulse with a line address, at most one per source
per cycle, in the cycle after the entry stops matching the lookup: ``ms_rel`` (install op
accepted), ``sn_rel`` (snoop entry freed), ``wb_rel`` (writeback entry settled or freed,
scrub accepted), ``wat_rel`` (B received) and ``dc_rel``.

Hazard lookups and allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tag pipeline drives ``tp_lk_addr_p1`` and each unit answers at P2 from a register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lookup answer
     - Free vector
     - Allocation at P5
   * - MSHR
     - ``ms_lk_hit_p2``, ``ms_lk_idx_p2``, ``ms_lk_ib_hit_p2``, ``ms_lk_wmask_p2``, and
       ``ms_mergeable``, ``ms_class``
     - ``ms_free``
     - ``tp_ms_alloc_*`` (index, line, way, kind, core, txid, beat, grant, grant index,
       partition, stash tag, data, mask) and ``tp_ms_merge_*``
   * - snoop engine
     - ``sn_lk_hit_p2``, ``sn_lk_wmask_p2``
     - ``sn_free``
     - ``tp_sn_alloc_*`` (index, op, targets, line, way, victim, linked writeback entry,
       stash recall, stash tag)
   * - writeback unit
     - ``wb_lk_block_p2``, ``wb_lk_fwd_p2``, ``wb_lk_wmask_p2``
     - ``wb_free``
     - ``tp_wb_alloc_*`` (index, kind, line, way, core, needs data, needs snoop)

The tag pipeline picks each index in P4 with the P5 allocation masked out. Writeback entries
``P_WBS-2`` and ``P_WBS-1`` and snoop entry ``P_SNPS-1`` are kept for maintenance. Only MSHRs
0 to 3 keep partial stash data. A victim's snoop result is linked to its writeback entry
only when the victim had an exclusive owner.

Completion ops and data paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Signals
     - Handshake
   * - install op
     - ``ms_in_*`` to the front end
     - valid and ``fe_in_ready``
   * - snoop completion
     - ``sn_cp_*``
     - valid and ``fe_cp_ready``
   * - WriteBack data write
     - ``wb_wd_*``
     - valid and ``fe_wd_ready``
   * - scrub
     - ``dc_sc_*``
     - valid and ``fe_sc_ready``
   * - data array command
     - ``tp_dc_*`` (``DC_RD``, ``DC_RD_WB``, ``DC_WR``, ``DC_RD_WB_WR``, ``DC_MERGE``)
     - one per cycle at P5, never stalled
   * - dataless response
     - ``tp_rs_*`` to the response unit
     - at P5, room reserved at P0
   * - victim result
     - ``sn_wb_*`` to the writeback unit
     - pulse
   * - stash recall acknowledgment
     - ``sn_sa_*`` to the tag pipeline, which drives ``tp_sa_*``
     - valid and ``sn_sa_ready``, ready when P5 acknowledges nothing
   * - read request
     - ``ms_ar_*`` to the memory master
     - valid and ``wb_ar_ready``
   * - fill beat
     - ``wb_fb_*`` from the R input register, and ``wb_rin_*`` in the cycle a beat enters it
     - valid and ``ms_fb_ready``

A data command holds its bank for 2 cycles (``DC_RD``, ``DC_RD_WB``, ``DC_WR``), 4 cycles
(``DC_RD_WB_WR``) or 5 cycles (``DC_MERGE``).

Crossbar and slice
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Signals
     - Handshake
   * - requests
     - ``xb_rq_*`` (core, op, line, beat, txid, partition)
     - valid and ready, credit returned on acceptance
   * - snoop answers, offer answers and CompAcks
     - ``xb_sr_*`` (op, home, ``xb_sr_txid``), one lane per core
     - none
   * - write data
     - ``xb_wd_*`` (core, home, beat, last, poison, data)
     - none, one beat per cycle
   * - snoops
     - ``sn_snp_*``
     - multicast with ``xb_snp_acc``
   * - response lanes
     - ``ms_rc_*`` (critical), ``ms_rf_*`` (fill), ``rs_ro_*`` (other)
     - multicast with ``xb_rc_acc``, ``xb_rf_acc``, ``xb_ro_acc``
   * - stash line writes
     - ``st_sw_*`` (line, data, mask, pin, partition, tag)
     - valid and ready
   * - stash acknowledgments
     - ``tp_sa_valid``, ``tp_sa_tag``, ``tp_sa_err``
     - none, one per cycle per slice

Configuration and maintenance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The configuration block drives the committed set to every slice: ``cf_gen``, ``cf_masks``,
``cf_pinned``, ``cf_win_base``, ``cf_win_limit`` and ``cf_win_en``. A slice copies them into
its active set when ``cf_gen`` differs from its own ``tp_gen``, between pipeline slots, and
reports ``tp_gen`` and ``wc_win_state``. The tag pipeline samples the active mask and pinned
ways once per op, so every allocation uses exactly one generation. Slices report errors on
``sl_err_*``, one event per cycle, and occupancy on ``tp_occ_inc`` and ``tp_occ_dec``. In each
slice ``isl_slice_err`` holds one event per reporting unit and kind (tag pipeline parity and
protocol, MSHRs, snoop engine, data array controller corrected and uncorrectable, and
write-address table) and sends the held events in turn. An event that arrives while an event of
its unit and kind is held is counted, and the count leaves with the held event on
``sl_err_more``. The configuration block adds it to the corrected count and sets OVERFLOW for
it.

The grant table, the snoop engine and the offer table each report the dropped message of the
lowest core in a cycle (the snoop engine puts an SRSP message ahead of a WDAT beat of the same
core) and raise ``gt_proto_more``, ``sn_err_more`` or ``of_err_more`` when they dropped
messages of further cores in that cycle. The merge counts the flag as one more event, which
is enough because the protocol log has no count and only needs OVERFLOW. The tag pipeline
keeps the flag with a protocol event that it holds beside a parity event.

A grant table event reaches the merge three cycles after its message left the slice edge
register, one cycle after those of the snoop engine and the offer table, because it passes
the error register of the tag pipeline. The merge delays the snoop engine and offer table
events by one cycle, so the events of one slice edge cycle meet. Of the protocol events that
meet, only the one of the lowest core (an SRSP message ahead of a WDAT beat) enters its
holder, flagged with one further event, and the others are dropped. A protocol event that the
tag pipeline held beside a parity event arrives one cycle late and meets the events of the
next slice edge cycle instead.

A data error event from the data array controller has bit 15 of its INFO set when its scrub
was dropped, because two scrubs were already pending (``sc_drop``). A scrub that is
suppressed because a newer write reached its line is not an ``sc_drop`` and is not counted.
The merge counts the dropped scrubs of the events that join a held data error and sends the
count on ``sl_err_drops``. Because ``ERR_SCRUB_ADDR`` takes its line from the event that
carries the count, a dropped scrub may only join a held event that dropped its own. When a
data error with a dropped scrub arrives while its holder keeps an event without one, the held
event is sent at once, ahead of the round-robin turn, and the new event takes the holder.
This happens at most once per turn of each data holder, so a held event waits at most 12
cycles and gains at most two events a cycle, which the five-bit counts cover. The
configuration block adds INFO bit 15 and ``sl_err_drops`` of every CORR and UNCORR event to
``ERR_SCRUB_COUNT`` in the cycle in which the event reaches its log, and logs the line and
slice of the first one after ``ERR_STATUS.CORR`` was cleared.

The maintenance engine sends ``mt_op_*`` to each slice and receives ``tp_mt_*``, and it
releases and sweeps window transitions with ``mt_open_go`` and ``mt_sweep_done``. The crossbar
reports dropped messages to the configuration block on ``xb_err_*``.

Each slice sends one-cycle pulses ``of_cnt_offer``, ``of_cnt_accept`` and ``of_cnt_skip``
from its offer table. The configuration block registers the pulses of every slice, adds them
in the next cycle to ``L2S_OFFERED``, ``L2S_ACCEPTED`` and ``L2S_SKIPPED``, and holds each
sum at 0xFFFFFFFF. A register therefore shows a pulse two cycles after the slice sent it. A
write to a counter replaces its value with the pulses that arrived in the write's setup
phase, and the pulses of the access phase are added in the next cycle as usual. Pulses from
earlier cycles are cleared, and no pulse is lost at a clear.

Maintenance engine
------------------

``isl_maint`` sits between the configuration block and the slices. It holds one walker per
slice (``isl_maint_walk``), and every walker feeds its slice's maintenance queue with ops of
two kinds. A scan op (``mt_by_range`` set) looks at every way of one set and reports in
``tp_mt_ways`` the ways that need the operation. An action op (``mt_by_range`` clear) acts
on one way and needs at most one writeback entry and one snoop entry, which the slice keeps
for maintenance, so every action can start under any load. Results come back on
``tp_mt_done`` in issue order, one per op, at P5.

A range operation starts every walker. The walker issues one scan per set, from set 0 to
``P_SETS-1``, without waiting for each result. Each scan result with ways set goes into an
eight-entry action queue, and each of its ways then gets its own action op with the
operation's base and limit. A set-way operation starts only the walker of the chosen slice,
with one action op whose range is base 0 and limit all ones. An action answered with
``tp_mt_retry`` changes nothing in the slice. The walker keeps it in a retry queue and sends
it again ahead of new ops. An action answered with ``tp_mt_err`` is counted and sets ERROR
when the operation ends. The engine pulses ``mt_done`` to the configuration block once every
walker it started is idle. An action's result comes at P5, once it has taken its entries, so
DONE does not wait for the snoops and memory writes that those entries then carry.

Each walker has eight slots for ops between issue and final result. A new scan or action
takes a slot, a retry keeps its slot, and a final result frees it. A scan is issued only
when the action queue has room for its result, counting scans still outstanding. The
queues therefore never overflow. With eight entries the reservation does not hold back scans
on an idle slice, whose maintenance ops take about seven cycles from issue to result, so a
range operation or sweep runs at the slice's own limit of four sets every five cycles (2,580
cycles for 2,048 sets, measured at the top level). The queues need no flow control from the
slice beyond ``fe_mt_ready``. The walker records each op it sends in an eight-entry queue and pairs it with
the next result, which gives the way of an action that has to be retried.

Window transitions use the same walkers. For each window the engine pulses ``mt_open_go`` to
every slice in the cycle after every slice shows ``wc_open_ready``. It sends no second pulse
until every slice has dropped its ready, because a slice drops it only after it has seen the
pulse. When a slice raises ``wc_sweep_req`` for a window, its walker, once idle, scans every
set with ``MNT_WIN_SWEEP`` and the window's committed base and limit. When every sweep
result is in, it pulses ``mt_sweep_done`` for that window and does not sweep it again until
the request falls. A walker sweeps one window at a time. A software operation and a window
transition never run together, because the configuration block refuses both START and
COMMIT while either runs.

The engine also keeps one busy bit per slice (``mt_slice_busy``), which the slice's
prefetch queue drops under. It is a register, set in the cycle after the START pulse for
every slice the operation concerns (all of them for a range operation, the one named by SLICE
for a set-way operation). It clears in the cycle of the ``mt_done`` pulse, so a slice whose
walker finishes early stays busy until the operation ends. It is also set in the cycle after
each cycle in which the slice's walker has work, which covers window sweeps. The slice
registers it once more, so a prefetch can still be issued in the cycle of the START pulse and
the one after, and again from the cycle in which ``MNT_STATUS.DONE`` is set.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``cf_mnt_start``, ``cf_mnt_op``, ``cf_mnt_range``, ``cf_mnt_slice``, ``cf_mnt_set``,
       ``cf_mnt_way``, ``cf_mnt_base``, ``cf_mnt_limit``
     - from ``isl_cfg``
     - accepted START pulse with the fields of ``MNT_CTRL``, ``MNT_SET``, ``MNT_BASE`` and
       ``MNT_LIMIT``
   * - ``mt_busy``
     - to ``isl_cfg``
     - an operation runs or a walker has work (part of ``MNT_STATUS.BUSY``)
   * - ``mt_slice_busy``
     - per slice
     - registered busy bit, from the START pulse to DONE in every slice the operation
       concerns, and while the slice's walker has work
   * - ``mt_done``, ``mt_err``
     - to ``isl_cfg``
     - one-cycle pulse at the end of an operation, with ``mt_err`` when an op reported an
       error
   * - ``mt_op_valid``, ``fe_mt_ready``, ``mt_op``, ``mt_set``, ``mt_way``, ``mt_by_range``,
       ``mt_base``, ``mt_limit``
     - per slice
     - maintenance queue, valid and ready
   * - ``tp_mt_done``, ``tp_mt_set``, ``tp_mt_scan``, ``tp_mt_ways``, ``tp_mt_retry``,
       ``tp_mt_err``
     - per slice
     - one result per op, in issue order
   * - ``wc_open_ready``, ``mt_open_go``
     - per slice, per window
     - range recall barrier
   * - ``wc_sweep_req``, ``mt_sweep_done``
     - per slice, per window
     - window sweep request and completion

The engine's bound checkers (``isl_maint_sva``) check that an op is held until the slice
takes it, that every result matches the op recorded for it, that START never arrives while
the engine is busy, that ``mt_open_go`` follows a cycle in which every slice was ready, and
that no op is offered to a slice while BUSY is clear. They also check each slice's busy bit
against the START fields, from the cycle after START until DONE, while the walker has work
and whenever an op is offered, and that it is clear when DONE is set.
