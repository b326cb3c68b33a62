Isotherm LLC architecture
=========================

Isotherm LLC is built as ``P_SLICES`` slices behind a core crossbar. Each slice owns a set of
lines chosen by the slice hash, its own tag and data arrays, its own MSHRs, writeback
entries and snoop entries, and one AXI4 memory master. The stash port splits packet writes
into line writes for the slices. A configuration block holds the run-time settings and the
error logs, and a maintenance engine runs sweeps and sequences configuration changes.

.. code-block:: text

    core ports 0..7 --> isl_xbar <------> isl_slice 0..3 --> AXI4 256-bit masters 0..3
    AXI4 512-bit stash --> isl_stash ------^      ^    ^
    APB --> isl_cfg <------> isl_maint -----------+    |
               +---------- committed configuration ---+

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
     - input queues, arbitration, bank and set checks, wait buffer and replay, tag walk
   * - tag pipeline
     - ``isl_tag_pipe``
     - per slice
     - tag, state and replacement arrays with parity, one lookup per cycle, the coherence
       decision, grant table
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

``isl_slice`` is a structural wrapper that connects the slice units by name. Shared pieces
live in ``rtl/common``: the RAM wrappers ``isl_ram_sp`` and ``isl_ram_2p`` (behavioural in
simulation, ASAP7 ``fakeram7`` and ``fakeregfile`` macros when ``ISL_MACROS`` is defined),
``isl_fifo``, ``isl_rr_arb``, ``isl_prio_enc``, the SECDED pair, ``isl_rst_sync`` and
``isl_slice_hash``.

Naming
------

Signals carry the prefix of the unit that drives them (``fe_``, ``tp_``, ``al_``, ``ms_``,
``sn_``, ``wb_``, ``dc_``, ``rs_``, ``xb_``, ``st_``, ``cf_``, ``mt_``). Inside the slice
pipeline a stage suffix gives the stage (``_p0`` to ``_p5`` and ``_d1`` to ``_d3``).
Constants come from ``rtl/include/isl_defs.vh`` and derived widths from
``rtl/include/isl_params.vh``. A multicast handshake uses a target vector ``*_tgt`` and an
accept vector ``*_acc``. The sender offers one message to every core set in ``*_tgt``, the
receiver sets ``*_acc[c]`` for each core that took it, and the sender clears those bits next
cycle. ``*_tgt`` never depends on ``*_acc`` in the same cycle.

Crossbar
--------

Requests are routed by the slice hash. Each core's requests wait in an ingress queue sized to
its 16 credits, and requests from one core to one slice keep their order, which gives order
per line because a line has one home. A credit returns when the slice takes the request.
Each slice has separate inputs for requests, snoop answers with CompAcks, and WDAT, so snoop
answers always drain. Snoops carry a target vector and go to each target core that holds an
SNP credit. WDAT beats carry their destination and are routed without lookup. The crossbar
keeps one WDAT FIFO per core of ``2 * (16 + 4)`` beats.

RDAT is arbitrated per core over the slices. Every slice offers three lanes. The critical
lane carries first fill beats, the fill lane carries other fill beats and fill errors, and
the third lane carries hit data and dataless responses. The response unit keeps one queue for
even and one for odd cores, and the odd cores' queue shares the fill lane (fill beats win
it), so hit data drains on two lanes. Critical lanes win, then fill lanes, then the others,
with round-robin inside a class. The critical
beat path is the R input register, then the MSHR steer and the crossbar in one cycle, then
the core output register.

Slice pipeline
--------------

The front end takes one op per cycle into the tag pipeline. Completions (installs, snoop
completions, WriteBack data, scrubs) go first because they free resources and never park.
Replays from the wait buffer come next, oldest first, then stash and core requests in turn.
Maintenance takes idle slots and at least one slot in eight while it has work.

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
       configuration sampled
   * - P3
     - coherence decision, victim choice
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
replays at once. A new request to a line with parked ops parks behind them, which keeps
order per line.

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

A miss holds its MSHR from P5 to the last R beat, about 63 cycles with a 60-cycle memory
latency, and then moves the line to a four-entry install buffer. 32 MSHRs therefore cover the
port's 32 bytes per cycle. A writeback entry lives about 10 cycles (about 30 with a
back-invalidation), because the line's address moves to the 40-entry write-address table at
the last W beat. At one stash line per four cycles per slice, with every stash evicting a
dirty pinned line, about 8 of the 14 entries not kept for maintenance are in use.

P3 and P4 are separate stages because candidate masking, SRRIP and pinned-age selection, the
victim mux and the joint grant of MSHR, writeback and snoop entries take about 20 gate
levels, beyond one 1739 ps cycle.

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
     - ``tp_sn_alloc_*`` (index, op, targets, line, way, victim, linked writeback entry)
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
   * - read request
     - ``ms_ar_*`` to the memory master
     - valid and ``wb_ar_ready``
   * - fill beat
     - ``wb_fb_*`` from the R input register, and ``wb_rin_*`` in the R handshake cycle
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
   * - snoop answers and CompAcks
     - ``xb_sr_*``, one lane per core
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
reports ``tp_gen`` and ``tp_win_state``. The tag pipeline samples the active mask and pinned
ways once per op, so every allocation uses exactly one generation. Slices report errors on
``sl_err_*`` and occupancy on ``tp_occ_inc`` and ``tp_occ_dec``. The maintenance engine
sends ``mt_op_*`` to each slice and receives ``tp_mt_done``.
