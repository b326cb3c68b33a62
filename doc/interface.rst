Isotherm LLC interface specification
====================================

Isotherm LLC is an inclusive last-level cache for eight cores. At full size it holds
8 MiB in four slices of 2 MiB, each with 2,048 sets of 16 ways of 64-byte lines. You connect
eight private L2 caches through proprietary coherent core ports, one packet engine through a
write-only AXI4 stash port, one AXI4 memory slave per slice, and a configuration master
through APB4. Everything runs on one clock.

This document says what you see at the ports and registers of the top level ``isl_llc``. The
tests and the transaction-level reference model are written from it, and where the design
and this document disagree, this document decides.

Sizes
-----

All sizes are parameters of ``isl_llc``. The names below are used throughout.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Layout
     - Proof
     - Meaning
   * - ``P_CORES``
     - 8
     - 8
     - 2
     - core ports
   * - ``P_SLICES``
     - 4
     - 1
     - 1
     - slices and memory masters
   * - ``P_SETS``
     - 2048
     - 256
     - 4
     - sets per slice
   * - ``P_WAYS``
     - 16
     - 16
     - 4
     - ways per set
   * - ``P_MSHRS``
     - 32
     - 32
     - 4
     - miss status registers per slice
   * - ``P_WBS``
     - 16
     - 16
     - 2
     - writeback entries per slice (2, 2 and 1 kept for maintenance)
   * - ``P_WATS``
     - 40
     - 40
     - 2
     - write-address table entries per slice
   * - ``P_SNPS``
     - 16
     - 16
     - 2
     - snoop entries per slice (one kept for maintenance)
   * - ``P_WAITS``
     - 16
     - 16
     - 2
     - wait buffer entries per slice
   * - ``P_GRANTS``
     - 64
     - 64
     - 4
     - tracked grants awaiting CompAck per slice
   * - ``P_OFFERS``
     - 8
     - 8
     - 2
     - L2 stash offer entries per slice
   * - ``P_PF_STREAMS``
     - 2
     - 2
     - 1
     - prefetch streams per core
   * - ``P_PF_QUEUE``
     - 4
     - 4
     - 2
     - prefetch queue entries per slice
   * - ``P_PF_MSHRS``
     - 8
     - 8
     - 2
     - prefetch MSHRs open at once per slice, at most
   * - ``P_PA``
     - 40
     - 40
     - 16
     - physical address bits

Derived widths are ``LINE_W = P_PA - 6`` (line address), ``SET_W = log2(P_SETS)``,
``CORE_W``, ``SLICE_W`` and ``WAY_W`` (each at least 1), and ``HOME_W = SLICE_W + 8``. A line
address is ``PA[P_PA-1:6]``. Its set index is ``line[SET_W-1:0]``. With more than one slice,
the home slice of a line is the XOR of the ``SLICE_W``-bit groups of the line address (group 0
is ``line[SLICE_W-1:0]``, a partial top group is zero-extended), so consecutive lines go to
different slices. Per-core and per-slice fields are flattened: element ``i`` of a ``W``-bit
field is ``[i*W +: W]``.

Clock and reset
---------------

The block has one clock, ``clk``, and one reset domain. The target frequency is 575 MHz
(1739 ps). ``rst_n`` is active low and asynchronous. It is synchronized inside the block, so
the internal reset ends at the second rising edge of ``clk`` after ``rst_n`` rises. The cycle
that follows that edge is called the first cycle after reset below. No part of the block can
be reset alone.

A reset clears all control state. Every transaction in flight is abandoned, so you must reset
the L2s, the packet engine and the memory slaves together with the block. Tag and data RAM
contents are not reset. After reset each slice walks its tag array and invalidates every set,
four sets every five cycles, so the walk takes ``1.25 * P_SETS`` cycles (2,560 at full size).
Every line the cache held before the reset is lost, dirty lines included.

No port accepts a transfer while the logic behind it is in reset. The table gives the first
cycle in which each port can take one.

.. list-table::
   :header-rows: 1

   * - Port
     - First transfer after reset
   * - REQ
     - The L2 starts with no credits. ``req_credit`` is low in reset and in the first cycle
       after reset. From the second cycle after reset the block returns ``REQ_CREDITS`` (16)
       pulses on ``req_credit``, one per cycle, and a request may be sent from the cycle after
       the first pulse.
   * - SNP credits
     - The L2 returns its ``SNP_CREDITS`` (4) pulses on ``snp_credit`` only after it has seen
       its first ``req_credit`` pulse. Pulses during the internal reset are lost.
   * - SRSP, WDAT
     - Ignored during the internal reset. Nothing can be owed to the block then.
   * - Stash AW and W
     - ``s_awready`` and ``s_wready`` are low in reset and in the first cycle after reset.
   * - Memory R and B
     - ``m_rready`` and ``m_bready`` are low in reset and in the first cycle after reset. No
       AR or AW is issued before the walk has ended.
   * - APB
     - ``pready`` is low in reset and in the first cycle after reset. A transfer that the
       master keeps up through the reset is decoded in the first cycle after reset and
       completes in the second, with wait states until then. Otherwise there are no wait
       states.

Requests and stash writes that arrive during the walk are queued and served after it.
Queues are bounded by the credits and by ``s_awready``.

Top-level ports
---------------

Core ports
~~~~~~~~~~

Each signal is a vector over the cores (``C = P_CORES``). Widths below are per core.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``req_valid``
     - in
     - 1
     - request valid, one credit spent
   * - ``req_op``
     - in
     - ``REQ_OP_W`` (3)
     - request opcode
   * - ``req_addr``
     - in
     - ``LINE_W``
     - line address
   * - ``req_beat``
     - in
     - 1
     - critical beat (32-byte half of the line wanted first)
   * - ``req_txid``
     - in
     - ``TXID_W`` (4)
     - transaction ID, unique among the core's outstanding requests
   * - ``req_part``
     - in
     - ``PART_W`` (3)
     - partition ID, selects the allocation mask
   * - ``req_credit``
     - out
     - 1
     - one pulse returns one REQ credit
   * - ``rdat_valid``
     - out
     - 1
     - response message valid, no backpressure
   * - ``rdat_op``
     - out
     - ``RSP_OP_W`` (3)
     - response opcode
   * - ``rdat_txid``
     - out
     - 4
     - ``req_txid`` of the request answered
   * - ``rdat_grant``
     - out
     - ``GNT_W`` (2)
     - grant class on ``RSP_DATA`` and ``RSP_GRANT``, ``GNT_NONE`` otherwise
   * - ``rdat_beat``
     - out
     - 1
     - beat index of an ``RSP_DATA`` beat
   * - ``rdat_last``
     - out
     - 1
     - last message of the response
   * - ``rdat_poison``
     - out
     - 1
     - beat data is poisoned
   * - ``rdat_home``
     - out
     - ``HOME_W``
     - home tag to echo (see Home tags)
   * - ``rdat_data``
     - out
     - 256
     - beat data
   * - ``snp_valid``
     - out
     - 1
     - snoop valid, one SNP credit spent
   * - ``snp_op``
     - out
     - ``SNP_OP_W`` (3)
     - snoop opcode
   * - ``snp_addr``
     - out
     - ``LINE_W``
     - line address, or first line of a range
   * - ``snp_limit``
     - out
     - ``LINE_W``
     - last line of a range (inclusive), 0 for a line snoop
   * - ``snp_home``
     - out
     - ``HOME_W``
     - home tag to echo in the answer
   * - ``snp_credit``
     - in
     - 1
     - one pulse returns one SNP credit
   * - ``srsp_valid``
     - in
     - 1
     - snoop answer or CompAck, no backpressure
   * - ``srsp_op``
     - in
     - ``SRSP_OP_W`` (3)
     - answer opcode
   * - ``srsp_home``
     - in
     - ``HOME_W``
     - home tag echoed from the snoop or the grant
   * - ``srsp_txid``
     - in
     - 4
     - transaction ID reserved by a ``SRSP_STASH_ACCEPT``, ignored with every other opcode
   * - ``wdat_valid``
     - in
     - 1
     - write data beat, no backpressure
   * - ``wdat_home``
     - in
     - ``HOME_W``
     - destination, from ``RSP_WRITE_GO`` or from the snoop
   * - ``wdat_beat``
     - in
     - 1
     - beat index, beat 0 first
   * - ``wdat_last``
     - in
     - 1
     - second beat of the line
   * - ``wdat_poison``
     - in
     - 1
     - beat data is poisoned
   * - ``wdat_data``
     - in
     - 256
     - beat data

Stash port
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_awvalid``, ``s_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_awid``
     - in
     - ``STASH_ID_W`` (4)
     - transaction ID
   * - ``s_awaddr``
     - in
     - ``P_PA``
     - byte address
   * - ``s_awlen``, ``s_awsize``, ``s_awburst``
     - in
     - 8, 3, 2
     - burst length minus one, beat size, burst type
   * - ``s_awuser``
     - in
     - ``STASH_USER_W`` (8)
     - stash hint: bit 0 pin, bits 3:1 partition, bit 4 L2 stash, bits 7:5 its core
   * - ``s_wvalid``, ``s_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_wdata``, ``s_wstrb``, ``s_wlast``
     - in
     - 512, 64, 1
     - data, byte strobes, last beat
   * - ``s_bvalid``, ``s_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_bid``, ``s_bresp``
     - out
     - 4, 2
     - ID and response (OKAY or SLVERR)

Memory masters
~~~~~~~~~~~~~~

Each signal is a vector over the slices (``S = P_SLICES``). Widths below are per slice.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_arvalid``, ``m_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_arid``
     - out
     - ``MEM_ID_W`` (6)
     - MSHR index
   * - ``m_araddr``
     - out
     - ``P_PA``
     - byte address
   * - ``m_arlen``, ``m_arsize``, ``m_arburst``
     - out
     - 8, 3, 2
     - burst length minus one, beat size, burst type
   * - ``m_rvalid``, ``m_rready``
     - in, out
     - 1
     - read data handshake
   * - ``m_rid``
     - in
     - 6
     - read ID
   * - ``m_rdata``, ``m_rresp``, ``m_rlast``
     - in
     - 256, 2, 1
     - data, response, last beat
   * - ``m_ruser``
     - in
     - 1
     - beat is poisoned
   * - ``m_awvalid``, ``m_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_awid``
     - out
     - 6
     - write-address table index
   * - ``m_awaddr``
     - out
     - ``P_PA``
     - byte address
   * - ``m_awlen``, ``m_awsize``, ``m_awburst``
     - out
     - 8, 3, 2
     - burst length minus one, beat size, burst type
   * - ``m_wvalid``, ``m_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_wdata``, ``m_wstrb``, ``m_wlast``
     - out
     - 256, 32, 1
     - data, byte strobes, last beat
   * - ``m_wuser``
     - out
     - 1
     - beat is poisoned
   * - ``m_bvalid``, ``m_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_bid``, ``m_bresp``
     - in
     - 6, 2
     - ID and response

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - ``REG_ADDR_W`` (12)
     - byte offset
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - write data, byte strobes, protection (ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - read data, ready, error
   * - ``irq``
     - out
     - 1
     - level interrupt for enabled error status bits and maintenance DONE (see Errors and
       logs)

Core channels
-------------

Each core port has five channels. REQ and SNP are paced by credits. RDAT, SRSP and WDAT have
no backpressure, because the receiver has reserved room before the message can exist.

Encodings
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Name
     - Meaning
   * - ``req_op``
     - 0
     - ``REQ_READ_SHARED``
     - ReadShared, read for a shared copy
   * - ``req_op``
     - 1
     - ``REQ_READ_UNIQUE``
     - ReadUnique, read for a unique copy
   * - ``req_op``
     - 2
     - ``REQ_CLEAN_UNIQUE``
     - CleanUnique, upgrade a shared copy
   * - ``req_op``
     - 3
     - ``REQ_WRITE_BACK``
     - WriteBack of a dirty line
   * - ``req_op``
     - 4
     - ``REQ_EVICT``
     - Evict of a clean copy
   * - ``rdat_op``
     - 0
     - ``RSP_DATA``
     - one data beat of a grant, two per line
   * - ``rdat_op``
     - 1
     - ``RSP_GRANT``
     - dataless grant
   * - ``rdat_op``
     - 2
     - ``RSP_WRITE_GO``
     - send the WriteBack data
   * - ``rdat_op``
     - 3
     - ``RSP_WRITE_STALE``
     - drop the WriteBack data
   * - ``rdat_op``
     - 4
     - ``RSP_EVICT_ACK``
     - Evict done
   * - ``rdat_op``
     - 5
     - ``RSP_ERROR``
     - request refused, no grant and no data
   * - ``rdat_grant``
     - 0, 1, 2, 3
     - ``GNT_NONE``, ``GNT_S``, ``GNT_E``, ``GNT_RO``
     - no grant, shared, unique clean, shared and untracked
   * - ``snp_op``
     - 0
     - ``SNP_SHARED``
     - SnpShared, keep a shared copy and return dirty data
   * - ``snp_op``
     - 1
     - ``SNP_INV``
     - SnpInv, drop the copy and return dirty data
   * - ``snp_op``
     - 2
     - ``SNP_RANGE_RECALL``
     - SnpRangeRecall over ``snp_addr`` to ``snp_limit``
   * - ``snp_op``
     - 3
     - ``SNP_RANGE_INV``
     - SnpRangeInv over ``snp_addr`` to ``snp_limit``
   * - ``snp_op``
     - 4
     - ``SNP_STASH``
     - SnpStash, offer of a stashed line (see L2 stash)
   * - ``srsp_op``
     - 0
     - ``SRSP_ACK``
     - snoop done, no data
   * - ``srsp_op``
     - 1
     - ``SRSP_ACK_DATA``
     - snoop done, two WDAT beats of dirty data follow
   * - ``srsp_op``
     - 2
     - ``SRSP_COMP_ACK``
     - CompAck of a tracked grant
   * - ``srsp_op``
     - 3
     - ``SRSP_RANGE_ACK``
     - range snoop done
   * - ``srsp_op``
     - 4
     - ``SRSP_STASH_ACCEPT``
     - StashAccept, the offer is taken with the ID in ``srsp_txid``
   * - ``srsp_op``
     - 5
     - ``SRSP_STASH_DECLINE``
     - StashDecline, the offer is refused

``snp_op`` 5 to 7 are never sent. An SRSP message with ``srsp_op`` 6 or 7 is dropped and
logged as a protocol error.

Home tags
~~~~~~~~~

A home tag is ``{slice[SLICE_W], kind[2], index[6]}``. The L2 never decodes it. It copies
the tag it was given into the message that answers.

.. list-table::
   :header-rows: 1

   * - Kind
     - Value
     - Given on
     - Echoed on
   * - ``HOME_GRANT``
     - 0
     - ``RSP_DATA`` and ``RSP_GRANT`` with ``GNT_S`` or ``GNT_E``
     - ``SRSP_COMP_ACK``
   * - ``HOME_SNOOP``
     - 1
     - ``SNP_SHARED`` and ``SNP_INV``
     - ``SRSP_ACK``, ``SRSP_ACK_DATA`` and the WDAT beats of the snoop data
   * - ``HOME_SNOOP``
     - 1
     - ``SNP_STASH``, with the offer entry as the index
     - ``SRSP_STASH_ACCEPT`` and ``SRSP_STASH_DECLINE``
   * - ``HOME_WBUF``
     - 2
     - ``RSP_WRITE_GO``
     - the two WDAT beats of the WriteBack
   * - ``HOME_RANGE``
     - 3
     - ``SNP_RANGE_RECALL`` and ``SNP_RANGE_INV``
     - ``SRSP_RANGE_ACK``

``rdat_home`` is 0 on every other response, ``GNT_RO`` grants included. The slice tells the
answers to an offer from snoop answers by their opcode.

Messages
~~~~~~~~

A data grant is two ``RSP_DATA`` beats. The first carries the requested critical beat
(``rdat_beat`` equal to ``req_beat``) and the second carries the other beat with
``rdat_last`` set. Both beats carry the grant and home tag. Every other response is one
message with ``rdat_last`` set. Beats of different responses to one core may interleave on
RDAT, so the L2 must pair beats by ``rdat_txid``. The two beats of one response are always
in order.

A snoop answer is one SRSP message. With ``SRSP_ACK_DATA``, two WDAT beats follow with
``wdat_home`` equal to ``snp_home``, beat 0 first. The WDAT beats and the SRSP message travel
on separate channels, so they may reach the slice in either order, and the slice accepts
both orders. WriteBack data is two WDAT beats with the home tag of ``RSP_WRITE_GO``, beat 0
first.

Credits
~~~~~~~

The L2 spends one REQ credit per request and the block returns it on ``req_credit`` when the
home slice takes the request. The block spends one SNP credit per snoop message and the L2
returns it on ``snp_credit`` when it has taken the snoop, ``SNP_STASH`` included. A pull (see
L2 stash) spends no REQ credit. After reset the L2 holds 0 REQ
credits and is given 16, and the block holds 0 SNP credits and is given 4 (see Clock and
reset). A core never has more than 16 requests outstanding. An L2 sends ReadShared,
ReadUnique and CleanUnique only while it holds at least two REQ credits, and keeps its last
credit for WriteBack and Evict, so reads held by a bandwidth limit never take every credit of
a core.

The block keeps a core's last SNP credit for line and range snoops. It sends ``SNP_STASH``
to a core only while it holds at least two SNP credits for that core, so a recall or a
back-invalidation never waits for a credit that offers hold, however slowly the L2 returns
them. Line and range snoops need one credit.

L2 rules
~~~~~~~~

The block relies on the following behaviour of every L2. The testbench L2 models implement it
and check the block against it.

- An L2 has at most one request outstanding per line.
- It keeps its last REQ credit for WriteBack and Evict (see Credits).
- It sends CompAck after the last beat of a ``GNT_S`` or ``GNT_E`` data grant and after a
  dataless ``RSP_GRANT``. ``GNT_RO`` needs no CompAck.
- A CleanUnique reserves room for a full line, because it is answered with ``GNT_E`` and
  data when the L2 lost its copy before the block served it.
- Every snoop is answered at once from the line's current state. A line with a WriteBack
  outstanding still holds its data and answers with it. A line with a read outstanding and
  no copy answers without data.
- E may become M silently. S, E and RO copies are dropped only with Evict, except where a
  range snoop drops them. A dirty line leaves only by WriteBack or with snoop data.
- WriteBack data is sent only after ``RSP_WRITE_GO``. On ``RSP_WRITE_STALE`` the L2 drops its
  data.
- A range snoop never blocks other snoops, which are answered while it is processed. A range
  snoop whose ``snp_addr`` is above ``snp_limit`` covers no line.
- On SnpRangeRecall the L2 writes back every dirty line in the range and waits for each
  ``RSP_WRITE_GO`` or ``RSP_WRITE_STALE``, drops every copy in the range, then acknowledges.
- On SnpRangeInv the L2 drops every RO copy in the range and marks each outstanding
  ReadShared in the range, so that an RO grant that arrives later is used once and not
  kept. It then acknowledges at once.
- ``SNP_STASH`` is answered at once from the line's current state, with
  ``SRSP_STASH_DECLINE`` or ``SRSP_STASH_ACCEPT``. The L2 accepts only when it holds no copy
  of the line, has no request outstanding on it, and has a free transaction ID and room for
  a full line, which it reserves. It may decline any offer. ``srsp_txid`` of an accept
  carries the reserved ID, which must not be outstanding in that core.
- From its accept on, the L2 behaves exactly as if it had sent a ReadShared for the line with
  that ID, ``req_beat`` 0 and no REQ credit: the request is outstanding, a snoop to the line
  is answered as for a line with a read outstanding, SnpRangeInv marks it, and it ends with
  a data grant (``GNT_S``, ``GNT_E`` or ``GNT_RO``, two ``RSP_DATA`` beats, CompAck for S and
  E) or with ``RSP_ERROR``. The ID counts against the core's 16.
- Two offers of one line to one core can be in flight at once. Each is answered from the
  state when it arrives, so after accepting one the L2 declines the other.

Request outcomes
----------------

Each line in the cache has a presence vector (one bit per core), an exclusive-owner flag, an
LLC dirty bit and a partition ID. Presence bits may be stale, because an L2 may have dropped
a clean copy that the block still counts. A snoop to such a core is answered without data,
which is safe.

Two rules hold for every request. No snoop for a line goes to a core whose CompAck for that
line is outstanding, so a request that needs one waits for the CompAck. A request from a core
whose own CompAck for that line is outstanding waits for it too.

The block gives no fixed reply bound. Requests to different lines are served in any order
(see Where requests meet), so a request can be passed by requests issued after it, and its
wait depends on the traffic around it, stash writes included. At the proof size (two cores,
one slice, four sets, four ways, four MSHRs), with L2s that answer snoops in the next cycle
and send CompAck and WDAT beats within two cycles and a memory that answers within four
cycles, a request that needs a snoop of a modified copy takes about 35 cycles, and under load
a request can wait more than a hundred.

Outside windows
~~~~~~~~~~~~~~~

The table gives the outcome for a line outside any read-only window, or in a window that is
CLOSED. A hit is a line present in any way of its set. A miss allocates a way from the mask
of ``req_part`` without the pinned ways and reads the line from memory.

.. list-table::
   :header-rows: 1

   * - Request
     - Case
     - Snoops
     - Response to the requester
   * - ReadShared
     - hit, no other holder, way not pinned
     - none
     - ``RSP_DATA`` ``GNT_E``, requester becomes exclusive owner
   * - ReadShared
     - hit, other holders without an owner, or a pinned way
     - none
     - ``RSP_DATA`` ``GNT_S``
   * - ReadShared
     - hit, another core is exclusive owner
     - ``SNP_SHARED`` to the owner
     - ``RSP_DATA`` ``GNT_S`` after the answer. The owner keeps S, and its dirty data is
       written to the cache, which marks the line dirty.
   * - ReadShared
     - miss
     - back-invalidation of the victim's holders
     - ``RSP_DATA`` ``GNT_E``, or ``GNT_S`` to every target when another ReadShared merged
   * - ReadUnique
     - hit
     - ``SNP_INV`` to every other holder
     - ``RSP_DATA`` ``GNT_E`` after all answers
   * - ReadUnique
     - miss
     - back-invalidation of the victim's holders
     - ``RSP_DATA`` ``GNT_E``
   * - CleanUnique
     - hit, requester in the presence vector
     - ``SNP_INV`` to every other holder
     - ``RSP_GRANT`` ``GNT_E`` (no data) after all answers
   * - CleanUnique
     - hit with the requester not present, or miss
     - as ReadUnique
     - ``RSP_DATA`` ``GNT_E``
   * - WriteBack
     - requester is the exclusive owner
     - none
     - ``RSP_WRITE_GO`` with a ``HOME_WBUF`` tag. The data is written to the cache, the line
       becomes LLC dirty and the requester leaves the presence vector.
   * - WriteBack
     - any other case, a miss included
     - none
     - ``RSP_WRITE_STALE``
   * - Evict
     - any case
     - none
     - ``RSP_EVICT_ACK``. The requester leaves the presence vector and loses ownership.

Every ``GNT_S`` or ``GNT_E`` grant is tracked until its CompAck. The victim of a miss is
handled as follows. Its holders get ``SNP_INV``. When the victim is LLC dirty or has an
exclusive owner it takes a writeback entry, and its data (the owner's, when the owner
returns dirty data) is written to memory. A victim that is clean and whose owner returns no
data is dropped without a memory write. A miss whose victim needs a writeback entry waits until
one is free other than those kept for maintenance.

A secondary ReadShared to a line with an outstanding miss merges into it only when the miss
was opened by a core ReadShared or by a prefetch, no beat of the fill has yet arrived from
memory (see Prefetch fills for the first beat of a prefetch fill), the merge would get the
same grant class as a primary miss, and its critical beat equals the primary's (beat 0 for a
prefetch).
Every target of a merged fill gets ``GNT_S``, and so does a lone ReadShared merged into a
prefetch fill. Any other request to a line with a fill
outstanding waits for the install and is then served as a hit.

Read-only windows
~~~~~~~~~~~~~~~~~

Two read-only windows are set by base and limit page (4 KiB granularity). Each slice keeps a
state per window for the lines it homes, and slices move independently. The table gives the
outcome of a request to a line inside a window. WriteBack and Evict are handled as outside
windows in every state.

.. list-table::
   :header-rows: 1

   * - Request
     - CLOSED
     - OPENING
     - OPEN
     - CLOSING
   * - ReadShared
     - as outside windows
     - holders get ``SNP_INV``, then ``GNT_RO``. After the range recall is acknowledged, no
       snoop and ``GNT_RO``.
     - ``GNT_RO``, presence cleared, no snoop
     - ``GNT_S``, tracked, never ``GNT_E``
   * - ReadUnique, CleanUnique
     - as outside windows
     - ``RSP_ERROR``, no state change
     - ``RSP_ERROR``, no state change
     - waits until CLOSED
   * - stash line
     - as outside windows
     - refused, SLVERR on B
     - refused, SLVERR on B
     - waits until CLOSED

A ReadShared miss in OPENING or OPEN opens a fill whose targets all get ``GNT_RO``. A
ReadShared that would get a different class than an outstanding fill on its line (``GNT_S``
in CLOSING against an RO fill, or ``GNT_RO`` against a tracked fill) does not merge. It
waits for the install and is served as a hit.

Opening a window takes these steps in each slice:

1. The slice enters OPENING. From now on writes in the range are refused and reads get RO.
   This holds for every request the slice serves from then on, including one that was
   accepted earlier and still waits in the slice behind a busy line.
2. It waits until every fill, snoop entry and tracked grant in the range that was opened
   before OPENING has closed and had its CompAck, because those may still hand out S or E.
3. It reports to the maintenance engine and waits until every slice has done step 2. Only
   then is SnpRangeRecall sent, because the L2 applies a recall to the whole range, lines of
   other slices included.
4. It broadcasts SnpRangeRecall to every core and waits for every ``SRSP_RANGE_ACK``. From
   then on every presence bit in the range is stale.
5. The maintenance engine sweeps every set once and clears the presence bits of lines in the
   range. The slice then reports OPEN.

To close a window, the slice enters CLOSING, broadcasts SnpRangeInv, waits for every
acknowledgment, reports CLOSED and releases the waiting writes.

A slice shows OPENING or CLOSING in ``WIN_STATE`` from the cycle it adopts the generation
that sets or clears the enable. An enable that changes again while a transition runs takes
effect when that transition ends, but COMMIT refuses such a change while ``MNT_STATUS.BUSY``
is set. The wait of step 2 covers every fill, snoop entry and tracked grant that is open four
cycles after the slice entered OPENING, in the range or not, so it can last longer than the
range alone needs. A slice sends a window's range snoop only after every acknowledgment of
its other window's, window 0's first when both wait. A range acknowledgment that the slice does
not expect (a second one from a core, one for the wrong window, or one before the range snoop
was sent) is dropped and logged as a protocol error.

A window whose base page is above its limit page covers no line. COMMIT accepts it, and
enabling or disabling it still runs the transitions above, with range snoops whose
``snp_addr`` is above ``snp_limit``.

Stash writes
~~~~~~~~~~~~

The stash port turns each AXI4 write into line writes with a byte mask (see Stash port). A
line write is handled as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Acknowledged
   * - hit, no holders
     - bytes written, line LLC dirty
     - at once
   * - full line, hit with holders
     - line written at once, LLC dirty, with every presence bit and the exclusive flag
       cleared. Every holder gets ``SNP_INV``, and returned dirty data is discarded.
     - after the last answer and every data beat it announced
   * - partial line, hit with holders
     - every holder gets ``SNP_INV``, then the bytes are merged over the returned dirty data
       (or over the cache's line when none is returned), line LLC dirty
     - after the merge
   * - hit on a line with a fill outstanding
     - waits for the install, then as a hit
     - as a hit
   * - full line, on a line with a prefetch fill that no core merged into
     - see Stash over a prefetch
     - at once
   * - full-line miss
     - victim handled as for a core miss (a dirty or owned victim is read out to memory
       first), line installed LLC dirty with no memory read
     - at once
   * - partial miss
     - line read from memory, bytes merged over it, installed LLC dirty
     - at the install
   * - refused by a window
     - nothing
     - with an error

Each line write is acknowledged exactly once, with its error flag. A hit with holders waits
first, like any request, while one of them owes a CompAck for the line. A full line written
over holders keeps the line busy until every holder has answered, so the holders drop their
copies before the write is acknowledged and any later request sees the stash data. A
holder's store to its copy before its ``SNP_INV`` arrives is ordered before the stash, and the
data it returns is discarded. A second stash of the line waits like any request, so its
acknowledgment follows the first one's and its bytes stay.

A stash with the pin hint allocates into the pinned ways, replacing pinned lines in the order
of their installs (see Replacement). With no pinned way configured it uses the partition mask
without the pinned ways, as does a stash without the pin hint. Only a stash allocates into a
pinned way, and only a stash evicts a pinned line. A pinned line is any line in a pinned way
(see Configuration changes).

L2 stash
~~~~~~~~

A stash can name one core whose L2 should receive each of its lines. The block writes the
line as described in Stash writes, then offers it to that L2, which pulls it with a
ReadShared. Only the offer and its answer are new. What the L2 then holds was granted by the
read path, so presence, CompAck, snoops and windows apply unchanged.

- Hint. ``s_awuser`` bit 4 asks for an L2 stash and bits 7:5 name the core. A core number at
  or above ``P_CORES`` is ignored, and the transaction is then written without offers. The
  hint applies to every line of the transaction.
- Offer. Each slice has ``P_OFFERS`` offer entries. When a line write with the hint is
  acknowledged without an error (at any of the points in the Stash writes table), the slice
  takes a free entry that holds the line, the core and the stash's partition, and sends
  ``SNP_STASH`` to that core with ``snp_addr`` the line, ``snp_limit`` 0 and the home tag
  ``{slice, HOME_SNOOP, entry}``. With no free entry no offer is made and ``L2S_SKIPPED``
  counts it. A line write acknowledged with an error makes no offer. The acknowledgment, and
  so the B, never waits for an offer. An offer changes no state of the line and does not
  make it busy.
- Sending. ``SNP_STASH`` shares the slice's snoop output with line and range snoops. While
  both wait they take turns, one message each, so a stream of recalls never holds the offers
  back for long. It spends an SNP credit like any snoop but is sent only while the core has
  two or more (see Credits). While an offer waits for a second credit, the line and range
  snoops of its slice still take their turns on the snoop output. An offer is not held back
  while the core owes a CompAck for the line. The offers of a slice are sent in any order, and in any
  order with the slice's other snoops.
- Answer. ``SRSP_STASH_DECLINE`` frees the entry. ``SRSP_STASH_ACCEPT`` turns it into a pull,
  a ReadShared of the line for that core with ID ``srsp_txid``, ``req_beat`` 0 and the
  stash's partition. The pull enters the slice's request queue ahead of the requests that
  the crossbar passes on, and the entry frees then. From there it is served exactly as the
  core's own ReadShared would be, by the Request outcomes and Read-only windows tables.
- Errors. An ``SRSP_STASH_ACCEPT`` or ``SRSP_STASH_DECLINE`` whose home tag does not name an
  entry of its slice that waits for an answer from that core is dropped and logged as a
  protocol error (KIND 5, see Errors and logs). An accept whose ID the core already has
  outstanding breaks the L2 rules and is not detected. The pull is served with that ID, so
  the core receives the responses of two transactions with one ID. The line's state and
  every other core are served as if the ID were free.
- Reset abandons every offer and pull.

The following outcomes hold where an offer or a pull meets other work on its line.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A second stash writes the line while an offer or pull is outstanding
     - The second stash is served as usual, because the offer does not make the line busy.
       A pull served after it returns the second stash's data. A pull served before it makes
       the L2 a holder, which the second stash recalls. A hinted second stash makes its own
       offer, which the L2 declines when it already holds the line or has accepted the first.
   * - The named core has a request outstanding on the line, holds a copy, or owes a
       CompAck for it when the offer arrives
     - The L2 declines.
   * - Another core's request or a snoop meets the pull
     - The pull waits and is served like a ReadShared at its turn. Before the pull is
       served, a snoop to the core is answered without data.
   * - The line is evicted between the offer and the pull
     - The pull misses, allocates in the stash's partition with the generation active when
       its victim is chosen, and is filled from memory.
   * - A window transition meets an offer or a pull
     - The transition does not wait for offers or for pulls that have not entered the
       request queue. A pull is served by the window state at its turn, so one served in
       OPENING or OPEN gets ``GNT_RO``.

Three counters, summed over the slices, count the offers (see Configuration). ``L2S_OFFERED``
counts entries taken and ``L2S_SKIPPED`` offers skipped for want of an entry, each by the
fourth cycle after the B of its transaction. ``L2S_ACCEPTED`` counts pulls entering a
request queue, each before the first response message of the pull. So when no offer is
outstanding, ``L2S_OFFERED`` less ``L2S_ACCEPTED`` is the number of offers declined.

Replacement
~~~~~~~~~~~

Hits are found in any way. A victim is chosen from the active mask. The lowest invalid way is
taken first. Among valid non-pinned candidates, 2-bit SRRIP is used (insert at 2, a hit sets 0,
the victim is the first way at 3, and all candidates age together). Pinned candidates are
replaced in the order of their installs. The age of a way is renewed only when a stash with the
pin hint allocates it, so a stash that rewrites a pinned line in place does not renew it, and
a line in a way that a commit pinned has the age of that way's last such install. After reset
and after a replacement parity error, the ways of a set are aged as if installed from the
highest way down to way 0. Ways with a fill pending or an open transaction are not candidates.
When none is left the request waits.

Where requests meet
-------------------

The following outcomes hold whenever two requests meet on one line or one resource. Where
no case is listed the order is free. Requests from different cores, or from one core to
different lines, may be served in any order, and responses to one core may arrive in any
order. Requests that wait for a line are replayed in arrival order for that line.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A request meets an open transaction on its line (a fill, a snoop, a victim
       writeback, a WriteBack awaiting its data, a pending scrub)
     - The request waits until the transaction closes and is then served as the Request
       outcomes tables give it. The cases below are the exceptions and the consequences.
   * - A stash hits a line with a core miss pending
     - The stash waits for the fill to be installed. The core gets its data from memory
       with its grant, and the stash then recalls the core (after its CompAck) and writes
       the line. A core read issued after the stash's B returns the stash data.
   * - A core request meets a partial stash miss on its line
     - The request waits for the install and is served as a hit, so it sees the merged line.
   * - Two stash transactions write one line
     - Their line writes take effect in AW order, whatever their IDs, so where the strobes
       overlap the bytes of the later AW stay.
   * - A stash meets a WriteBack from the line's owner
     - The stash bytes end up over the owner's data in either order. A stash served first
       sends ``SNP_INV`` and the owner answers with its data. A partial stash merges its
       bytes over that data, and a full line, already written, discards it. The WriteBack
       waits while the recall is open and then gets ``RSP_WRITE_STALE``. A stash that
       finds ``RSP_WRITE_GO`` given waits for the data and writes over it.
   * - A core request meets a full-line stash that is recalling the line's holders
     - The request waits until every holder has answered and is then served as a hit on
       the stashed line, which has no holders. A ReadShared gets ``GNT_E`` (``GNT_S`` in a
       pinned way), a WriteBack gets ``RSP_WRITE_STALE`` and an Evict gets
       ``RSP_EVICT_ACK``.
   * - A full-line stash miss evicts a dirty pinned line
     - The victim is read out into a writeback entry before the new line is written, so the
       old packet reaches memory.
   * - A range maintenance operation meets a set with more dirty lines than free writeback
       entries
     - Each set is scanned once and each marked line then gets its own action, which needs
       at most one writeback entry and one snoop entry. Entries kept for maintenance let
       every action start, so the operation completes under any load.
   * - A maintenance operation meets requests to the lines it acts on
     - Each line is acted on once, in the order in which the slice takes the action and the
       requests for that line. A request served after the action is served as usual, so a
       core can hold or dirty the line again before DONE.
   * - A ReadShared meets a ReadUnique miss on its line
     - The ReadShared waits for the install and is served as a hit, which snoops the new
       owner. It never merges.
   * - A back-invalidation races the owner's WriteBack
     - The WriteBack waits while the victim's entries are open. The owner answers the
       ``SNP_INV`` with its data because its WriteBack is outstanding, and that data goes
       to memory. The WriteBack then finds no owned copy and gets ``RSP_WRITE_STALE``. A
       WriteBack that was given ``RSP_WRITE_GO`` first holds its way, which is not a victim
       until the data is written.
   * - Two cores upgrade one S line with CleanUnique
     - The first served gets ``SNP_INV`` sent to the other and then ``RSP_GRANT GNT_E``.
       The other answers without data, drops its copy and is no longer present, so its
       CleanUnique is served as a ReadUnique once the first CompAck is in. It gets
       ``SNP_INV`` sent to the first core and then two ``RSP_DATA`` ``GNT_E`` beats with the
       line's newest data.
   * - A commit removes the way a fill was headed for
     - Nothing changes for that fill. The way is fixed when the miss is served, the line is
       installed there and hits. It is replaced later only by an allocation whose active mask
       contains the way.
   * - Every allocation and a commit
     - Each allocation uses exactly one generation, the one active in its slice when its
       victim is chosen.
   * - An uncorrectable error or SLVERR on the second fill beat
     - The beat goes to every target with ``rdat_poison`` set, and the grant stands. The
       line is installed with that beat poisoned.
   * - DECERR on the second fill beat
     - As SLVERR, because a grant was already given with the first beat.
   * - DECERR on the first fill beat
     - Every target gets ``RSP_ERROR`` with no grant, the line is not installed, and a partial
       stash waiting on that fill is acknowledged with an error.
   * - A window closes with a read to it in flight
     - A ReadShared served before the slice entered CLOSING keeps its ``GNT_RO``. Because
       the L2 marked it at SnpRangeInv, it is used once. A ReadShared served in CLOSING gets
       ``GNT_S`` and does not merge into an RO fill.
   * - A window opens with misses and snoops in flight to the range
     - The range recall waits for them and their CompAcks (step 2 of opening), so no S or
       E copy survives into OPEN.
   * - A slice enters OPENING while another slice still grants in the range
     - No slice sends SnpRangeRecall until every slice has finished step 2.
   * - A read misses on a line held in a writeback entry
     - When the entry holds its data and the read's own victim can be taken, the read is
       served from it with no AR. A read whose victim waits for a writeback entry can find
       the line written out when it is served, and it then waits for the B and reads memory
       (next row). So can a read served just as the entry's last W beat is accepted. When
       the entry is still waiting for the owner's answer, the read waits. When the answer
       brings no data, the entry is freed and the read goes to memory.
   * - A read misses on a line whose memory write is awaiting B
     - The AR is issued only after the B, so no read overtakes a write to the same line.
   * - Two writes of one line to memory
     - The second waits for the first one's B.
   * - A corrected read is followed at once by a write of the line
     - The scrub of the corrected data is dropped when a newer write reached the line first,
       so the newer data stays.
   * - Snoop data arrives before its snoop answer, or after it
     - Both orders are accepted. The snoop completes only when the answer and, if it
       announced data, both beats are in.
   * - Two critical beats for one core arrive from memory in one cycle
     - Both are delivered, the second one cycle later, and no beat is dropped.
   * - A request finds its line busy and the line is released before it waits
     - The request is replayed at once.
   * - A replacement word fails its parity check
     - The set's replacement state is reinitialized and its lines are kept.
   * - Every candidate way of a request has failed its tag parity
     - The request gets ``RSP_ERROR`` (a stash, SLVERR) instead of waiting forever.

Stash port
----------

The stash port is an AXI4 write-only slave with 512-bit data and 4-bit IDs. It holds up to 32
transactions, each from its AW handshake until its B is shown on ``s_bvalid``, so a 33rd can be
outstanding while a B waits for ``s_bready``. INCR, WRAP and FIXED bursts and every size up to
64 bytes are accepted.

- W is accepted only after its AW.
- Beats are merged into one line write while consecutive beats stay in one 64-byte line. A
  FIXED burst gives one line write in which the last strobe wins per byte. A WRAP burst that
  returns to its first line sends that line twice with disjoint masks.
- Byte lanes outside a narrow beat's lanes are ignored. A line whose merged strobes are all
  zero is not written.
- An INCR burst that would cross a 4 KiB boundary, which AXI forbids, wraps within its page.
  ``s_awsize`` above 6 is taken as 6 and ``s_awburst`` 3 as INCR.
- ``s_awuser`` bit 0 asks for a pinned way and bits 3:1 give the partition. Bit 4 asks for
  an L2 stash into the core named by bits 7:5 (see L2 stash).
- Line writes go to the home slice of each line. Writes of one transaction to one slice keep
  AW order.
- B is returned for each ID in AW order, once every line of the transaction has been
  acknowledged. Different IDs are answered in any order. ``s_bresp`` is SLVERR when any line
  of the transaction was refused, otherwise OKAY. A burst with no strobe set gets OKAY after
  its last beat.
- ``s_awready`` is low while 32 transactions are held, and while five accepted transactions
  still wait for W beats.
- ``s_awready`` and ``s_wready`` fall when the slices' stash queues are full, which happens
  while a slice waits for pinned ways.

Memory masters
--------------

Each slice has its own master. It issues only these bursts.

.. list-table::
   :header-rows: 1

   * - Field
     - Read
     - Write
   * - ``len``, ``size``
     - 1, 5 (two 32-byte beats)
     - 1, 5
   * - ``burst``
     - WRAP
     - INCR
   * - ``addr``
     - line base plus 32 times the critical beat
     - line base
   * - ``id``
     - index of the MSHR (below ``P_MSHRS``)
     - index of the write-address table entry (below ``P_WATS``)
   * - data
     - critical beat first
     - beat 0 then beat 1, ``m_wstrb`` all ones, ``m_wuser`` set on a poisoned beat

The memory slave may return R beats of different IDs in any order and interleaved.
``m_rready`` is low in reset, in the first cycle after it, while a beat waits in the R skid
(the R input register was held by full fill lanes or a full install buffer when it arrived),
and while a read is served from a writeback entry. It never depends on ``m_rvalid`` in the
same cycle. ``m_bready`` is high from the second cycle after reset. W never starts before
its AW is accepted.

Reads of different lines leave in any order. At most one write per line is outstanding. No AR
for a line is issued while a writeback entry or a write awaiting B holds the line.

.. list-table::
   :header-rows: 1

   * - Response
     - Action
   * - ``m_rresp`` OKAY or EXOKAY
     - beat delivered
   * - ``m_ruser`` set
     - beat delivered poisoned and installed poisoned
   * - ``m_rresp`` SLVERR on any beat, DECERR on the second beat
     - beat delivered poisoned and installed poisoned, ``ERR_MEM_READ`` logged
   * - ``m_rresp`` DECERR on the first beat
     - ``RSP_ERROR`` to every target, line not installed, ``ERR_MEM_READ`` logged
   * - ``m_bresp`` SLVERR or DECERR
     - the line's data is lost, ``ERR_MEM_WRITE`` logged

Registers
---------

The APB4 port has 32-bit registers at the byte offsets below. Every register reads 0 in bits
that are not listed, and writes to them are ignored. Widths and reset values are given at full
size. At other sizes each field keeps its low bit, and its width follows the block: way masks
are ``P_WAYS`` bits (a mask resets to all ones), pages ``PAGE_W`` (``P_PA - 12``), SET
``SET_W``, WAY ``WAY_W``, a log's SLICE ``SLICE_W`` and ``OCC[p]`` the width of a count up to
``P_SLICES * P_SETS * P_WAYS``. ``SLICE_GEN``, ``WIN_STATE`` and ``BW_HELD`` have one field per slice.

A transfer is decoded in its setup cycle. A read returns the register as it was in that cycle,
and whether a transfer is refused is decided then. A write takes effect at the end of its
access cycle.

A transfer answers with ``pslverr`` and changes nothing when the offset is unknown, the
offset is not a multiple of 4, a read-only register is written, a COMMIT is refused, or
a maintenance start is refused (see Maintenance). ``pstrb`` is honoured. COMMIT.GO,
``MNT_CTRL`` byte 0, ``MNT_STATUS``, ``SHADOW_WIN_EN``, ``ERR_STATUS`` and ``ERR_ENABLE``
bits 5:0 act only when ``pstrb[0]`` is set, and ``ERR_ENABLE`` bit 8 only when ``pstrb[1]``
is set. ``pprot`` is ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x49534C04
     - [31:0] identification. The low byte is the release: 0x03 has bandwidth limits and
       0x04 the stream prefetcher.
   * - 0x004
     - ``COMMIT``
     - RW
     - 0
     - write [0] GO commits the shadow set. Read [7:0] GEN, the committed generation, and
       [8] PENDING, set while any slice uses a generation other than GEN.
   * - 0x008
     - ``SLICE_GEN``
     - RO
     - 0
     - [8s+7:8s] generation in use by slice s
   * - 0x00C
     - ``WIN_STATE``
     - RO
     - 0
     - [4s+2w+1:4s+2w] state of window w in slice s (0 CLOSED, 1 OPENING, 2 OPEN,
       3 CLOSING)
   * - 0x020 + 4p
     - ``SHADOW_MASK[p]``
     - RW
     - 0xFFFF
     - [15:0] allocation mask of partition p, one bit per way
   * - 0x040
     - ``SHADOW_PINNED``
     - RW
     - 0
     - [15:0] pinned ways
   * - 0x050, 0x058
     - ``SHADOW_WIN0_BASE``, ``SHADOW_WIN1_BASE``
     - RW
     - 0
     - [27:0] first 4 KiB page of the window (``PA[39:12]``)
   * - 0x054, 0x05C
     - ``SHADOW_WIN0_LIMIT``, ``SHADOW_WIN1_LIMIT``
     - RW
     - 0
     - [27:0] last page of the window, inclusive
   * - 0x060
     - ``SHADOW_WIN_EN``
     - RW
     - 0
     - [0] window 0 enabled, [1] window 1 enabled
   * - 0x080 + 4p
     - ``MASK[p]``
     - RO
     - 0xFFFF
     - committed copy of ``SHADOW_MASK[p]``
   * - 0x0A0
     - ``PINNED``
     - RO
     - 0
     - committed copy of ``SHADOW_PINNED``
   * - 0x0B0 to 0x0BC
     - ``WIN0_BASE``, ``WIN0_LIMIT``, ``WIN1_BASE``, ``WIN1_LIMIT``
     - RO
     - 0
     - committed copies
   * - 0x0C0
     - ``WIN_EN``
     - RO
     - 0
     - committed copy of ``SHADOW_WIN_EN``
   * - 0x100
     - ``MNT_CTRL``
     - RW
     - 0
     - [0] START (reads 0), [3:1] OP (1 CLEAN, 2 RECALL, 3 INVALIDATE), [4] RANGE (1 an
       address range in every slice, 0 a set and way of one slice), [9:8] SLICE (2 bits at
       every size)
   * - 0x104
     - ``MNT_SET``
     - RW
     - 0
     - [10:0] SET, [19:16] WAY
   * - 0x108
     - ``MNT_BASE``
     - RW
     - 0
     - [27:0] first page of the range
   * - 0x10C
     - ``MNT_LIMIT``
     - RW
     - 0
     - [27:0] last page of the range, inclusive
   * - 0x110
     - ``MNT_STATUS``
     - W1C
     - 0
     - [0] BUSY (read only), see Maintenance. [1] DONE, set when an operation finishes.
       [2] ERROR, set with DONE when an op of the operation reported an error. Writing 1
       clears DONE or ERROR.
   * - 0x200
     - ``ERR_STATUS``
     - W1C
     - 0
     - [0] CORR, [1] UNCORR, [2] MEM_READ, [3] MEM_WRITE, [4] PARITY, [5] PROTO
   * - 0x204
     - ``ERR_ENABLE``
     - RW
     - 0x3F
     - [5:0] interrupt enable per ``ERR_STATUS`` bit, [8] MNT_DONE, interrupt enable of
       ``MNT_STATUS.DONE``
   * - 0x210
     - ``ERR_CORR_COUNT``
     - RO
     - 0
     - [15:0] COUNT (saturates), [19:16] LINE_HI, [21:20] SLICE, [26:24] KIND,
       [30] OVERFLOW, [31] VALID
   * - 0x214
     - ``ERR_CORR_ADDR``
     - RO
     - 0
     - [31:0] line address bits 31:0 of the first corrected error
   * - 0x218
     - ``ERR_UNCORR_ADDR``
     - RO
     - 0
     - [31:0] line address bits 31:0
   * - 0x21C
     - ``ERR_UNCORR_INFO``
     - RO
     - 0
     - [15:0] INFO, [19:16] LINE_HI (line address bits 35:32), [21:20] SLICE, [26:24] KIND,
       [30] OVERFLOW, [31] VALID
   * - 0x220, 0x224
     - ``ERR_MEM_ADDR``, ``ERR_MEM_INFO``
     - RO
     - 0
     - as the UNCORR pair, for memory read and write errors (KIND 2 read, 3 write)
   * - 0x228, 0x22C
     - ``ERR_PARITY_ADDR``, ``ERR_PARITY_INFO``
     - RO
     - 0
     - as the UNCORR pair, for parity errors
   * - 0x230
     - ``ERR_PROTO_INFO``
     - RO
     - 0
     - as ``ERR_UNCORR_INFO``, with LINE_HI 0. KIND is 5 for a message that a slice found
       not owed, 6 for a request sent without a credit and 7 for an SRSP or WDAT message
       whose home names a slice that does not exist. For KIND 6, SLICE is the request's home
       slice and INFO is [15:12] core, [10:8] ``req_op``, [3:0] ``req_txid``. For KIND 5 and
       7, INFO is [15:13] core, [12:10] ``srsp_op`` (0 for WDAT), [9] WDAT, [8] SRSP, [7:0]
       the rest of the home tag. SLICE is the slice that found the message for KIND 5 and
       the slice field of the home tag for KIND 7.
   * - 0x234
     - ``ERR_SCRUB_COUNT``
     - RO
     - 0
     - [15:0] COUNT of scrubs dropped (saturates), [19:16] LINE_HI, [21:20] SLICE,
       [30] OVERFLOW, [31] VALID, see Errors and logs
   * - 0x238
     - ``ERR_SCRUB_ADDR``
     - RO
     - 0
     - [31:0] line address bits 31:0 of the first dropped scrub
   * - 0x300 + 4p
     - ``OCC[p]``
     - RO
     - 0
     - [17:0] valid lines of partition p, summed over the slices
   * - 0x340
     - ``L2S_OFFERED``
     - RW
     - 0
     - [31:0] L2 stash offers made (see L2 stash). Saturates at 0xFFFFFFFF. A write of any
       value clears it, and events of the cycle of the write are counted after the clear.
   * - 0x344
     - ``L2S_ACCEPTED``
     - RW
     - 0
     - [31:0] L2 stash offers accepted, counted as their pulls enter a request queue. As
       ``L2S_OFFERED`` otherwise.
   * - 0x348
     - ``L2S_SKIPPED``
     - RW
     - 0
     - [31:0] L2 stash offers skipped for want of an offer entry. As ``L2S_OFFERED``
       otherwise.
   * - 0x400 + 4p
     - ``SHADOW_BW[p]``
     - RW
     - 0
     - [11:0] RATE, [23:16] BURST, [31] EN, the bandwidth limit of partition p (see
       Bandwidth limits)
   * - 0x420 + 4p
     - ``BW[p]``
     - RO
     - 0
     - committed copy of ``SHADOW_BW[p]``
   * - 0x440 + 4p
     - ``BW_BEATS[p]``
     - RW
     - 0
     - [31:0] memory beats charged to partition p, summed over the slices. Saturates at
       0xFFFFFFFF. A write of any value clears it, and beats of the cycle of the write are
       counted after the clear.
   * - 0x460
     - ``BW_BEATS_NONE``
     - RW
     - 0
     - [31:0] memory beats charged to no partition. As ``BW_BEATS[p]`` otherwise.
   * - 0x464
     - ``BW_HELD``
     - RO
     - 0
     - [8s+p] partition p is held by slice s
   * - 0x480, 0x488
     - ``SHADOW_PF0_BASE``, ``SHADOW_PF1_BASE``
     - RW
     - 0
     - [27:0] first 4 KiB page of the prefetch region (``PA[39:12]``)
   * - 0x484, 0x48C
     - ``SHADOW_PF0_LIMIT``, ``SHADOW_PF1_LIMIT``
     - RW
     - 0
     - [27:0] last page of the prefetch region, inclusive
   * - 0x490
     - ``SHADOW_PF_CTRL``
     - RW
     - 0x1000
     - [0] EN0, region 0 enabled, [1] EN1, region 1 enabled, [13:8] DISTANCE (see Stream
       prefetcher)
   * - 0x4A0 to 0x4AC
     - ``PF0_BASE``, ``PF0_LIMIT``, ``PF1_BASE``, ``PF1_LIMIT``
     - RO
     - 0
     - committed copies
   * - 0x4B0
     - ``PF_CTRL``
     - RO
     - 0x1000
     - committed copy of ``SHADOW_PF_CTRL``
   * - 0x4C0
     - ``PF_ISSUED``
     - RW
     - 0
     - [31:0] prefetches handed to the slices. Saturates at 0xFFFFFFFF. A write of any value
       clears it, and events of the cycle of the write are counted after the clear.
   * - 0x4C4
     - ``PF_DROPPED``
     - RW
     - 0
     - [31:0] prefetches dropped by the slices. As ``PF_ISSUED`` otherwise.
   * - 0x4C8
     - ``PF_READS``
     - RW
     - 0
     - [31:0] memory reads started by prefetches. As ``PF_ISSUED`` otherwise.
   * - 0x4CC
     - ``PF_LATE``
     - RW
     - 0
     - [31:0] reads that met a prefetch fill on their line. As ``PF_ISSUED`` otherwise.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

You write the shadow registers and then write COMMIT with GO set. The commit copies every
shadow register to its committed copy and increments GEN, which wraps at 8 bits. Each slice
adopts the new set between pipeline slots and reports it in ``SLICE_GEN``. COMMIT.PENDING
clears when every slice has adopted it. A commit written while PENDING is set is accepted,
and a slice may then go straight to the newest generation.

A commit is refused with ``pslverr`` and changes nothing in these cases:

- A partition would have no way that is not pinned (``SHADOW_MASK[p] & ~SHADOW_PINNED`` is
  0 for some p).
- ``MNT_STATUS.BUSY`` is set.
- A window enabled in the committed set would get a different base or limit, even in a
  commit that disables it.
- An enabled bandwidth limit would have RATE 0 or above 2,048, or BURST below 4
  (``SHADOW_BW[p]`` with EN set, see Bandwidth limits).
- An enabled prefetch region would have its base above its limit.
- A prefetch region would be enabled with DISTANCE 0 or above 32.

A commit may enable and disable windows in the same write, and it may give a window that it
enables a new base and limit. Because BUSY stays set until every slice reports each window as
OPEN (enabled) or CLOSED (disabled), a window transition always ends before the next commit is
accepted.

Shrinking a mask changes only later allocations. Lines in a way that leaves a mask stay and
hit. A line in a way that a commit pins is a pinned line from then on, whatever put it there,
and a line in a way that stops being pinned becomes an ordinary line. Setting a window's
enable bit starts opening it, and clearing it starts closing it.

Bandwidth limits
~~~~~~~~~~~~~~~~

You can limit the memory bandwidth that the core reads of a partition, and the prefetches
they train, cause. Each slice
enforces the limit on its own memory master. While a partition's budget in a slice is spent,
that slice holds the partition's core reads in the crossbar, before they take any resource of
the slice, so the other partitions keep every MSHR, wait-buffer slot, writeback entry and
pipeline slot.

Each partition has a limit register with an enable, RATE and BURST. RATE is the sustained
budget in beats per 1,024 cycles in each slice, read and write beats counted together, from 1
to 2,048. BURST is the depth of the budget in beats, from 4 to 255. The limits are written in
``SHADOW_BW[p]`` and take effect with the masks when you write COMMIT (see Configuration
changes). No limit is enabled after reset.

Charges
^^^^^^^

A beat is charged when its address is accepted on the memory port: two beats for each AR
handshake and two for each AW handshake, so the charges of a slice equal the beats of its
memory port. Each charge goes to a partition, or to none, and either debits the partition's
budget or only counts.

.. list-table::
   :header-rows: 1

   * - Memory transfer
     - Charged to
     - Debits the budget
   * - AR of a miss opened by a core ReadShared or ReadUnique
     - the request's ``req_part``
     - yes
   * - AR of a prefetch fill, discarded or not
     - the prefetch's partition, taken from its stream
     - yes
   * - AR of a miss opened by a CleanUnique, a pull or a stash write
     - the partition of the request, the offer or the stash write
     - no
   * - AW of a victim whose writeback was taken by a core ReadShared or ReadUnique
     - the partition of that read
     - yes
   * - AW of a victim whose writeback was taken by a prefetch
     - the prefetch's partition
     - yes
   * - AW of a victim taken by any other allocation (CleanUnique, pull or stash write)
     - the partition of that allocation
     - no
   * - AW of a maintenance writeback or any other writeback that no allocation took
     - no partition
     - no

The partition of a victim's write is that of the request or prefetch whose allocation evicted
it, not the partition that held the line. A hit, a request merged into a fill, a read served from a
writeback entry and a victim that is dropped without a write cost nothing. Stash writes,
pulls and CleanUnique requests are never held, so their beats only count, and a packet stream
into a limited partition never holds that partition's cores.

Budget and hold
^^^^^^^^^^^^^^^

Each slice keeps a level per partition, in units of 1/1,024 beat. Every cycle an enabled
partition's level gains RATE, up to BURST beats, and then loses 1,024 for each beat charged
to the partition that debits its budget. A partition is held by a slice while its limit is
enabled and its level is below one beat. A hold takes effect in the crossbar at most two
cycles after the handshake of the charge that brought the level below one beat, and ends at
most two cycles after the level reaches one beat again. ``BW_HELD`` shows the hold of every
partition in every slice as the crossbar sees it.

While a partition is held by a slice, the crossbar takes no ReadShared or ReadUnique of that
partition from any core for that slice. Each core has two queues per slice: one for
ReadShared and ReadUnique, and one for CleanUnique, WriteBack and Evict. A held read waits at
the head of its queue, and the core's later reads to that slice, of any partition, wait
behind it in order. CleanUnique, WriteBack and Evict requests, snoop answers, WDAT, stash
writes and pulls are never held, and the slice takes requests of the two queues of a core in
either order. Requests of a core to other slices are not affected.

Reads admitted before a hold takes effect are charged later, so the level goes below zero.
This debt is repaid from later refills. A level never falls below ``-D`` beats, where
``D = 4 * 16 * P_CORES + 2 * P_WBS + 4 * (P_PF_QUEUE + P_PF_MSHRS)`` (592 at full size). Every
debiting charge comes from a core read that was admitted, or a prefetch that passed the
slice's hold check, while the partition was not held. Each core has at most 16 requests
outstanding, each read or prefetch is charged at most four beats, and a victim's write can be
charged after its read has completed. Over any interval, the debiting beats of a partition in
a slice are at most RATE per 1,024 cycles plus BURST plus ``D``.

The level refills with time alone, so a hold always ends and needs no event from the block or
from software. A hold lasts at most ``D * 1024 / RATE + 2`` cycles, rounded up (about
606,000 cycles at RATE 1 and 298 cycles at RATE 2,048 at full size).

A COMMIT acts on the levels when each slice adopts it. The limits of a slice take effect in
the cycle after the slice reports the new generation in ``SLICE_GEN``. The level of a limit
that stays enabled is kept and clipped to the new BURST. A limit that becomes enabled starts
full, at BURST beats. A disabled limit never holds. A COMMIT may enable, change and disable
limits while reads are held. It is refused when it would enable a limit with RATE 0 or above
2,048 or BURST below 4.

Monitors
^^^^^^^^

``BW_BEATS[p]`` counts every beat charged to partition p and ``BW_BEATS_NONE`` every beat
charged to no partition, summed over the slices, whether a limit is enabled or not. They are
32 bits wide, saturate at 0xFFFFFFFF, and clear on a write of any value, and beats of the
cycle of the write are counted after the clear. A charge is counted in the monitors at most
three cycles after its handshake. When no write has cleared them and none has saturated, their sum equals
the number of beats (two per AR and two per AW handshake) seen at the memory ports.

Stream prefetcher
~~~~~~~~~~~~~~~~~

A core that reads a packet ring line by line misses whenever the ring's lines are not in the
cache. The stream prefetcher follows each core's reads inside two regions that you set and
reads the lines ahead of each reader from memory into the cache, so that the reader's later
reads hit. A prefetch sends no message to a core, takes no grant and changes no private copy.
A prefetched line is an ordinary line of the cache, and no core holds it until one reads it.

What a core sees is the same with and without the prefetcher. Every read returns the same
data and gets the same grant, with one exception: a ReadShared merged into a prefetch fill
gets ``GNT_S`` where a miss of its own would get ``GNT_E`` (see Prefetch fills). The
prefetcher can be observed only in the
memory reads and victim writes it causes, in the prefetch counters, the bandwidth monitors and
the memory error log, and in latency, because reads that would have missed now hit.

Regions and settings
^^^^^^^^^^^^^^^^^^^^

Each region is a range of 4 KiB pages given by a base page, an inclusive limit page and an
enable. DISTANCE, from 1 to 32, is the number of lines that a stream fetches ahead of its
reader. You write them in ``SHADOW_PF0_BASE`` to ``SHADOW_PF_CTRL``, and they take effect with
the next accepted COMMIT (see Configuration changes). Every accepted COMMIT clears all
streams, whether or not it changes the prefetch settings. A COMMIT may change or disable an
enabled region. Nothing is enabled after reset, and DISTANCE resets to 16, so both
``SHADOW_PF_CTRL`` and ``PF_CTRL`` read 0x1000. Reset clears every stream and abandons every
prefetch.

The prefetcher adopts a COMMIT a short time after it is accepted, and no cycle is specified.
Reads that the crossbar accepts around the COMMIT can therefore train nothing, and the
streams from before the COMMIT can still issue up to two prefetches after it, of lines in
their old regions.

The first line of a region is the first line of its base page, and its last line is the last
line of its limit page. The line after a region's last line is its first line, so a stream
follows a ring around. Regions may overlap. A new stream takes region 0 when both enabled
regions contain the read.

Streams
^^^^^^^

The prefetcher keeps ``P_PF_STREAMS`` streams per core. A stream holds its region, the next
line it expects the core to read, the next line it will fetch, its count of lines fetched
ahead of the reader, and a partition. A stream is live once a read has advanced it.

Streams are trained by every ReadShared and ReadUnique that the crossbar accepts from a core
port, up to one per core per cycle, whether the read later hits, misses or is held for
bandwidth. Pulls, stash writes, CleanUnique, WriteBack and Evict requests train nothing, and
neither does a request dropped for want of a REQ credit. A read trains a short time after it
is accepted, and no cycle is specified. A read matches a stream by its line alone, whichever
region the read lies in, and the line after a line is taken within the stream's own region,
with the wrap above.

.. list-table::
   :header-rows: 1

   * - Read
     - Effect on the core's streams
   * - of the line that one of the core's streams expects
     - The stream advances. It expects the line after the read, takes ``req_part`` as its
       partition and is live. When its count is above zero, one is taken from the count.
       When the count is zero, the next line to fetch becomes the line after the read.
   * - of the line that two of the core's streams expect
     - One stream advances as above and the other is unchanged. A live stream goes before
       one that is not live, and of two alike the lower-numbered stream goes.
   * - of any other line in an enabled region, a line of the other region than the core's
       streams included
     - An unused stream is taken, or else the core's least recently used stream is replaced.
       The new stream is not live. It holds the read's region and ``req_part``, expects the
       line after the read and has a count of zero.
   * - outside every enabled region
     - none

A stream that is advanced or created becomes the core's most recently used stream. The
streams of a core are numbered from 0, and after reset and after every COMMIT the
lower-numbered streams are the less recently used, so stream 0 is taken first. An unused
stream is less recently used than every used one.

A live stream can issue while its count is below DISTANCE. Each issue sends a prefetch of
the stream's next line to fetch with the stream's partition, moves that pointer to the line
after it and adds one to the count. When a stream issues as a read advances it, the issue is
counted first and the read then takes one from the count. The next line to fetch is
therefore always the line that is count lines after the expected line, around the region.
A region holds at least 64 lines and DISTANCE is at most 32, so the next line to fetch never
laps the expected line. The count is not reduced when a slice drops the
prefetch, and a dropped line is not fetched again.

In each cycle at most one prefetch leaves the prefetcher, chosen round-robin among the live
streams that can issue and whose fetch line's home slice has room in its prefetch queue and
does not hold the stream's partition for bandwidth (as ``BW_HELD`` shows it). The streams are
numbered core times ``P_PF_STREAMS`` plus the stream's number in its core, and the search
starts at the stream after the last one that issued. A stream that cannot go waits, and the
prefetcher drops nothing. A prefetch spends no REQ or SNP credit and no core transaction ID.
No cycle is specified for a prefetch or its read.

Prefetches in a slice
^^^^^^^^^^^^^^^^^^^^^

Each slice has a prefetch queue of ``P_PF_QUEUE`` entries. The slice issues the oldest queued
prefetch into its tag pipeline only in a cycle in which no other op wants the slot and the
slice would admit a core read that may miss. It also issues only while it has fewer
prefetch MSHRs open than ``P_PF_MSHRS`` or ``P_MSHRS``, whichever is smaller, counting the
prefetches in the pipeline that may still open one. The cap limits the share of the MSHRs
that prefetches can take and reserves none of them, so demand misses can still use every
MSHR. An issued prefetch counts against the MSHRs that the slice keeps for the core reads it
has admitted, so it never leaves such a read without one. A prefetch takes no wait-buffer
slot and no response room, and it never waits for a line or parks. A prefetch is either
dropped or opens a fill. It is dropped in these cases:

.. list-table::
   :header-rows: 1

   * - Where
     - Dropped when
   * - prefetch queue
     - a maintenance operation or a window sweep that concerns the slice is in progress, or
       a window of the slice showed OPENING or CLOSING in ``WIN_STATE`` in the previous
       cycle (see Maintenance and prefetches). The queued prefetches are then dropped from
       the oldest, one per cycle.
   * - prefetch queue
     - requests are parked on the line
   * - tag pipeline
     - the line is present in any way
   * - tag pipeline
     - the line is busy with any open transaction (a fill, an install, a snoop, a writeback
       entry, a write awaiting B, a WriteBack awaiting its data, a pending scrub or a grant
       awaiting CompAck), or requests are parked on it
   * - tag pipeline
     - the line is in a read-only window that is not CLOSED in the slice
   * - tag pipeline
     - the slice holds the prefetch's partition for bandwidth
   * - tag pipeline
     - no MSHR is free
   * - tag pipeline
     - no victim candidate is left (see below)
   * - tag pipeline
     - the victim is LLC dirty and no writeback entry is free other than those kept for
       maintenance

The victim is chosen by the Replacement rules from the mask of the prefetch's partition in the
generation active in the slice, leaving out the pinned ways and every way whose line has a
presence bit set or an exclusive owner. A prefetch therefore never allocates or evicts a
pinned line and never sends a snoop. An LLC-dirty victim is written to memory through a
writeback entry, and a clean one is dropped.

Maintenance and prefetches
^^^^^^^^^^^^^^^^^^^^^^^^^^

The maintenance engine tells each slice whether it has work in progress that concerns the
slice, and the slice drops its queued prefetches while it has. In the table, cycle S is the
access cycle of the ``MNT_CTRL`` write that starts an operation, and cycle D is the cycle in
which ``MNT_STATUS.BUSY`` clears and ``MNT_STATUS.DONE`` is set for it.

.. list-table::
   :header-rows: 1

   * - Work
     - Slices it concerns
     - Cycles in which the slice drops its queued prefetches
   * - set-way operation
     - the slice given by SLICE
     - S + 3 to D - 1
   * - range operation
     - every slice
     - S + 3 to D - 1, in every slice until the last slice has finished
   * - window sweep (step 5 of opening a window)
     - the slice that runs it
     - every cycle of the sweep. The sweep runs while the window is OPENING in the slice,
       so the OPENING rule of the drop table already covers it, from the cycle after the
       slice first shows OPENING to the first cycle in which it shows OPEN.

A slice that an operation does not concern keeps serving prefetches. The operation's first
op is issued into a slice's tag pipeline in cycle S + 4 at the earliest, and no prefetch is
issued into the tag pipeline of a slice that the operation concerns from S + 3 to D - 1. You
can therefore rely on the following.

- Every prefetch that such a slice serves between S and D reaches its tag lookup ahead of
  every op of the operation in that slice. A line that the operation cleaned, recalled or
  invalidated is not fetched again by a prefetch before D, so only a core request or a stash
  can bring an invalidated line back before DONE.
- The prefetches that were issued into the slice's tag pipeline in S + 2 or earlier are
  served as usual. Their memory reads can start after S, at most ``P_PF_MSHRS`` or ``P_MSHRS``
  (whichever is smaller) of them per slice, because that cap counts every prefetch in the
  pipeline or with an MSHR open. A range operation skips a line whose prefetch fill is still
  pending when its set is scanned, and the line is installed afterwards. Such a line is the
  only way that a prefetch can leave a line inside an enabled prefetch region present, clean,
  after a range operation's DONE. To leave none, you can commit with the regions disabled
  and wait until the slices are idle (see Counters) before START.
- Every prefetch dropped from the queue is counted in ``PF_DROPPED``. From cycle D on, the
  slice issues prefetches again under the other rules of this section.

Prefetch fills
^^^^^^^^^^^^^^

A prefetch that is not dropped opens an MSHR of its own kind with no target. Its read is a
WRAP burst at the line base, beat 0 first. At the last beat the line is installed clean, at
the SRRIP insert value, with the prefetch's partition (counted in ``OCC[p]``) and with the
presence bit of every core that merged into the fill. When no core merged, the line is
installed with no holder.

A secondary core ReadShared merges into a prefetch fill under the rules of Outside windows
when it has ``req_beat`` 0 and is served before the first R beat of the fill is accepted.
One served in the cycles around that beat's handshake may either merge or wait. A merged
read becomes a target of the fill, gets ``GNT_S`` on both beats and is tracked until its
CompAck. A pull never merges into a prefetch fill. Every other request to the line, a pull,
a ReadShared with ``req_beat`` 1 and one served after the first R beat included, waits for
the install and is then served as a hit. A prefetch fill has the tracked class, so a ReadShared
that would get ``GNT_RO`` never merges into it.

A memory error on a prefetch fill is handled and logged as on any fill (see Memory masters).
A poisoned beat is delivered poisoned to every merged target and installed poisoned. With
DECERR on the first beat the line is not installed, and every merged target gets
``RSP_ERROR``. A prefetch can therefore log ``ERR_MEM_READ`` for a line that no core has
read.

Stash over a prefetch
^^^^^^^^^^^^^^^^^^^^^

A reader that keeps just behind the packet engine makes its streams fetch lines that the
engine has not yet written. A full-line stash that finds such a fill on its line does not wait
for it when no target has merged into the fill, no request is parked on the line and no snoop
or writeback of the line is open, whether the fill is still in its MSHR or its line waits in
the install buffer. A stash that arrives after requests have parked on the line waits behind
them. The stash writes the line in its own pass into the way chosen for the prefetch, LLC
dirty, with the stash's partition and no holder, and is acknowledged at once, as a hit without
holders is (see Stash writes). A hinted stash then makes its offer as usual. The fill is
discarded. Its read is still issued if it was not yet, its beats are accepted on R and
dropped, and its install is cancelled, so the older data from memory never overwrites the
stash. From the stash's write on, the fill no longer holds the line, so every later request
sees the stashed line. The discarded fill keeps its MSHR, and its place under the
``P_PF_MSHRS`` cap, until its last beat, and a memory error on its beats is logged as on any
fill.

A partial stash, or a full-line stash that finds a target merged into the fill, a request
parked on the line or an open snoop or writeback of the line, waits for the install and is
served as a hit, as on any line with a fill outstanding. A stash refused by a window is
refused first.

Where a prefetch meets other work
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The following outcomes hold where a prefetch meets other work on its line. In every case
not listed, a prefetch and the other work may be served in either order.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A prefetch reaches the tag pipeline while the line is present, busy or has parked
       requests
     - The prefetch is dropped, and the other work is served as without it.
   * - A core ReadShared meets a prefetch fill
     - It merges as given in Prefetch fills, or waits for the install and is served as a
       hit. A hit on a line installed with no holder gets ``GNT_E``.
   * - A ReadUnique or CleanUnique meets a prefetch fill
     - It waits for the install and is served as a hit. Every merged target gets ``SNP_INV``
       once its CompAck is in. A CleanUnique whose requester is not present is served as a
       ReadUnique.
   * - A WriteBack or Evict meets a prefetch fill
     - It waits for the install and is served as a hit. Its requester cannot be the line's
       exclusive owner, so a WriteBack gets ``RSP_WRITE_STALE``. An Evict gets
       ``RSP_EVICT_ACK``.
   * - A full-line stash meets a prefetch fill
     - As given in Stash over a prefetch.
   * - A partial stash meets a prefetch fill
     - The stash waits for the install and merges its bytes over the installed line as a
       hit.
   * - A pull meets a prefetch fill
     - The pull never merges. It waits for the install and is served as a hit.
   * - An offer is outstanding on a line that a prefetch reaches
     - The stashed line is present, so the prefetch is dropped. Offers and pulls are not
       affected.
   * - A snoop, a back-invalidation or another allocation meets a prefetch
     - A prefetch sends no snoop and its victim has no holder. A way with a prefetch fill
       pending is not a candidate for any other allocation. A prefetched line that is later
       chosen as a victim is handled as any line.
   * - A maintenance operation meets prefetches
     - A slice that the operation concerns drops its queued prefetches from the third cycle
       after the START write until DONE, so no prefetch reaches its tag lookup behind an op
       of the operation. A prefetch that entered the tag pipeline earlier is served as
       usual, and a range operation skips its line if the fill is still pending when the set
       is scanned (see Maintenance and prefetches).
   * - A window transition meets prefetches
     - Queued prefetches are dropped while the transition runs in the slice (see the drop
       table of Prefetches in a slice), and a prefetch
       of a line in a window that is not CLOSED is dropped in the tag pipeline. A prefetch
       fill opened before OPENING is waited for in step 2 like any fill, and the range recall
       then removes the S copies of its merged targets.
   * - A COMMIT meets prefetches
     - The streams are cleared as given in Regions and settings, and no prefetch that has
       left the prefetcher is lost. Prefetches already sent to a slice
       keep their partition and are served under the generation that the slice has active
       when each reaches its tag pipeline.
   * - A bandwidth hold meets prefetches
     - The prefetcher sends the slice no prefetch of the held partition, and the slice drops
       one that reaches its tag pipeline while it holds the partition. Prefetches already
       past that point are charged as given in Charges.

Counters
^^^^^^^^

Four counters, summed over the slices, follow the prefetches. Each is 32 bits wide, saturates
at 0xFFFFFFFF and clears on a write of any value, and events of the cycle of the write are
counted after the clear, as for ``L2S_OFFERED``. An event is counted at most four cycles
after it happens.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``PF_ISSUED``
     - prefetches that the prefetcher handed to a slice's prefetch queue
   * - ``PF_DROPPED``
     - prefetches that a slice dropped, in its prefetch queue or in its tag pipeline
   * - ``PF_READS``
     - AR handshakes of prefetch fills, discarded fills included
   * - ``PF_LATE``
     - core ReadShared and ReadUnique requests, pulls not included, that at their first
       lookup merged into a prefetch fill or found one on their line and parked. A replay is
       not counted, and neither is a request that arrives while other requests are parked on
       its line and waits behind them.

Every prefetch that a slice takes is either dropped once or starts exactly one memory read.
So once no prefetch is in a prefetch queue, in a tag pipeline or waiting for its AR
handshake, and four cycles have passed, ``PF_ISSUED`` equals ``PF_DROPPED`` plus
``PF_READS``. This holds when none of the three has saturated and they were last cleared
while no prefetch was in flight. To reach such a point, you can commit with both regions
disabled, which stops new prefetches, and wait until the slices are idle and the memory has
accepted every AR.

Maintenance
~~~~~~~~~~~

You start an operation by writing ``MNT_CTRL`` with START set, after ``MNT_SET`` or
``MNT_BASE`` and ``MNT_LIMIT``. The engine copies the fields when it starts, so you may
write the next fields while it runs. A set-way operation acts on one way of one set in the
slice given by SLICE. A range operation acts on every line of the page range in every
slice, and SLICE is ignored. When the operation has finished in every slice it concerns,
BUSY clears and DONE is set in the same cycle, with ERROR when an op reported an error. When
DONE or ERROR is set at the end of the access cycle of a write that clears it, it stays set.
If ``ERR_ENABLE.MNT_DONE`` is set, DONE raises ``irq`` one cycle later until you clear it.

``MNT_STATUS.BUSY`` is set while any of these holds:

- a maintenance operation runs, from the cycle after its START write;
- a window sweep runs in any slice;
- some slice reports a window in a state other than the one the committed ``WIN_EN`` asks
  for (OPEN when enabled, CLOSED when disabled). This covers OPENING and CLOSING and the
  cycles before a slice has adopted the commit.

A write to ``MNT_CTRL`` with START set is refused with ``pslverr`` and changes nothing when
BUSY is set, when OP is not 1, 2 or 3, or when RANGE is 0 and SLICE is ``P_SLICES`` or more.
SLICE is taken from the write when ``pstrb[1]`` is set and from the register otherwise.

A set-way operation acts on the way whatever line it holds. A way that failed its tag
parity check is returned to use by INVALIDATE, and CLEAN or RECALL of it sets ERROR. A range
operation skips lines with a fill pending and ways that failed tag parity, so a prefetch that
reached a slice before the operation can leave its line present after DONE (see Maintenance
and prefetches). A line that is busy with another transaction is acted on once that
transaction closes, so an operation can take longer under load but always finishes. A range
whose base page is above its limit page is empty. The operation still scans every set and then
sets DONE, with no effect on any line.

.. list-table::
   :header-rows: 1

   * - Operation
     - Effect on each line
   * - CLEAN
     - An LLC-dirty line is written to memory and kept clean. Private copies are untouched.
   * - RECALL
     - Private copies are invalidated (dirty data comes back to the cache), and the line is
       kept.
   * - INVALIDATE
     - Private copies are recalled, dirty data is written to memory, and the line is dropped.
       No data is lost.

To make memory hold every written byte of a range, you run RECALL and then CLEAN over it, or
INVALIDATE when the lines may be dropped.

DONE does not wait for the snoops and memory writes that the operation started. At DONE a
private copy may still wait for its ``SNP_INV``, and the memory write of a line that a CLEAN
or INVALIDATE acted on may still wait for the owner's data, for its AW or for its B. A slice
has at most ``P_WATS`` writes awaiting B, so while the memory holds B responses back, later
writes wait for their AW, and some can be issued long after DONE. Every such write is issued
without further action from you. A read through the cache still returns the newest data,
because a request to such a line waits for its snoop or write, or is served from its writeback
entry (see Where requests meet). The block gives you no signal when the last write of the
operation has had its B. An agent that reads memory directly, not through the block, finds
the range written only after the memory has answered every write of the operation with B,
which you must learn from the memory system.

Errors and logs
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Response
     - Status bit and log
   * - write or stash to a window in OPENING or OPEN
     - ``RSP_ERROR`` or SLVERR, no state change
     - none
   * - single-bit data error
     - corrected in the response, line rewritten by a scrub
     - CORR, count and first address
   * - double-bit data error
     - beat poisoned, line kept poisoned (see below)
     - UNCORR
   * - memory read error
     - see Memory masters
     - MEM_READ, MEM log
   * - memory write error
     - data reported lost
     - MEM_WRITE, MEM log
   * - tag or state parity error
     - way treated as invalid and never chosen until a maintenance invalidate, data
       possibly lost
     - PARITY
   * - replacement parity error
     - set's replacement state reinitialized, lines kept
     - PARITY
   * - core protocol violation (a CompAck, snoop answer or offer answer that is not owed, a
       second data announcement for one snoop, an SRSP opcode 6 or 7, a WDAT beat whose home
       tag is of the ``HOME_GRANT`` or ``HOME_RANGE`` kind)
     - message dropped
     - PROTO
   * - request sent without a REQ credit, SRSP or WDAT whose home names a slice that does
       not exist
     - message dropped, no credit returned for it
     - PROTO, reaches ``ERR_STATUS`` four cycles after the message is at the port
   * - request with an unused opcode (5 to 7)
     - ``RSP_ERROR``, no state change
     - none

Each slice holds two scrubs pending until its front end writes them back. A scrub takes a
pipeline slot after installs, snoop completions and WriteBack data, and ahead of replays and
requests. A core read that finds a data error (corrected or
uncorrectable) queues a scrub of the line. When two scrubs are pending in its slice, its
scrub is dropped. The read still gets its data, corrected or poisoned, but the array keeps
the error until the line is next written, so a later read of the line finds it again. A
dropped scrub is counted in ``ERR_SCRUB_COUNT`` in the same cycle as its error reaches its
log (``ERR_CORR_COUNT`` or the UNCORR log), and ``ERR_SCRUB_ADDR`` with LINE_HI and SLICE log
the first one after the log was re-armed. A further drop sets OVERFLOW. Writing 1 to
``ERR_STATUS.CORR`` clears the count and re-arms the log. A dropped scrub sets no status bit
and raises no interrupt of its own, because its error has set CORR or UNCORR. A scrub that is dropped because a newer
write reached its line first (see Where requests meet) is not counted, since no error is
left behind.

A poisoned beat stays poisoned in the array until a write covers all of its 32 bytes. Such a
write (a WriteBack or snoop data beat, a full-line stash, or a partial stash whose strobes
cover the whole beat) gives the beat the write's own poison, so a clean write clears it. A
write that covers part of the beat keeps the poison. A poisoned line that is LLC dirty or
returned dirty by its owner is written to memory with ``m_wuser`` set on its poisoned beats.
A clean poisoned victim is dropped without a memory write like any clean victim, so a later
read of the line gets memory's data, unpoisoned unless memory poisons it. Reading a beat that
is stored poisoned logs no event and queues no scrub, and a core gets the beat with
``rdat_poison`` set.

A slice passes its error events to the configuration block one per cycle. An event reaches
``ERR_STATUS`` and its log two cycles after the slice passes it on, and ``irq`` follows one
cycle later. Events that units of one slice raise in the same cycle are passed on in turn, and
a protocol event that the tag pipeline sees in the same cycle as a parity event is passed on
one cycle after it. When a unit raises an event while its earlier event of the same kind still
waits for its turn, the later event is passed on with the earlier one. It adds to COUNT and sets
OVERFLOW of its log in the cycle in which the earlier event reaches the log, and it is never
logged itself. The same holds when one slice finds messages of several cores that are not
owed in one cycle, whichever of its units finds them. The message of the lowest core is
passed on and logged, and each of the others sets OVERFLOW as a later event does, so no
dropped message goes uncounted. A CompAck that the tag pipeline holds beside a parity event
is an exception. It meets the messages of the next cycle instead, so a higher core's
message of its own cycle can be logged ahead of it. A WDAT beat with a ``HOME_GRANT`` or ``HOME_RANGE`` home tag is
logged with KIND 5 by the slice that its home tag names. ``irq`` is a register. In each cycle it is the OR of
``ERR_STATUS & ERR_ENABLE[5:0]`` and ``MNT_STATUS.DONE & ERR_ENABLE.MNT_DONE`` of the cycle
before. Writing 1 to a status bit clears it and re-arms its log (CORR also clears the count,
and MEM_READ or MEM_WRITE re-arms the shared memory log). An event that reaches a register in
cycle n is returned by a read whose setup cycle is n, and a clear whose access cycle is n - 1
leaves it set, logged and counted. Each log keeps the first event after it was re-armed (VALID
set), and a further event sets OVERFLOW. When several slices report to one log in one cycle,
the lowest slice is logged and OVERFLOW is set. A slice event wins the protocol log over a
crossbar event in the same cycle, and among crossbar events a request comes before an SRSP
and an SRSP before a WDAT beat, each from the lowest core. ``OCC[p]`` follows installs and
drops of lines two cycles later.

A log's KIND field names its event, and its ADDR register holds bits 31:0 of the line address
that the event concerns. For a parity event that is the line of the request that found it, so
only its set index names the failing entry. INFO holds the following.

.. list-table::
   :header-rows: 1

   * - KIND
     - Event
     - INFO
   * - 0
     - corrected data error
     - not shown, ``ERR_CORR_COUNT`` holds COUNT in its place
   * - 1
     - uncorrectable data error
     - [15] a pending scrub was dropped, [14:12] data array access (for diagnosis only),
       [11:8] way, [7:0] one bit per 64-bit word of the line that had an error
   * - 2
     - memory read error
     - [9:8] ``m_rresp``, [7] beat of the line (address bit 5), [6] ``m_ruser``, [5:0]
       ``m_rid``
   * - 3
     - memory write error
     - [9:8] ``m_bresp``, [7:0] ``m_bid``
   * - 4
     - parity error
     - [8] replacement word, [7] tag or state word, [3:0] lowest way whose tag or state
       failed (``WAY_W`` bits, valid with bit 7)
   * - 5, 6, 7
     - protocol error
     - see ``ERR_PROTO_INFO``

Performance
-----------

Cycles are counted between the cycles in which the two events are seen at the ports. The
figures are the specification's targets. Unless its condition says otherwise, a figure holds
with no bandwidth limit and no prefetch region enabled.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Condition
   * - read hit, first data beat
     - 14 cycles from ``req_valid`` to ``rdat_valid``
     - unloaded, after the tag walk
   * - read hit, first data beat, 99th percentile
     - 32 cycles
     - eight cores at 60% of slice bandwidth, that is ReadShared hits that return 0.6
       ``RSP_DATA`` beats per cycle in each slice, each of a line that no other core holds.
       The target holds both for L2s that keep every line they read and for L2s of a fixed
       size, which send one Evict for every line they read once full.
   * - full-line stash, B
     - 20 cycles from the last W handshake to ``s_bvalid``
     - no private copies of the line. A core read issued after the B hits.
   * - critical beat of a fill
     - 3 cycles from the R handshake to ``rdat_valid`` (2 with no collision)
     - at most two critical beats for one core arrive on R, summed over the slices, in any
       two consecutive cycles
   * - fill bandwidth
     - 32 bytes per cycle per slice
     - 60-cycle memory latency from the AR handshake to the first R handshake, the two beats
       of a burst back to back, every read a miss
   * - stash throughput
     - one 64-byte beat per cycle (36.8 GB/s)
     - slices accept, and every stash may evict a dirty pinned line
   * - opening a four-way window on every slice
     - 10,000 cycles, core read throughput at least 70% of its steady figure
     - 60% load
   * - L2 stash delivery
     - 40 cycles from the last W handshake of a one-line hinted stash to the last
       ``RSP_DATA`` beat of its pull at the named core's port
     - unloaded, no private copy of the line, the L2 answers ``SNP_STASH`` in the next cycle
   * - hinted stash stream
     - one 64-byte beat per cycle, no offer skipped, every B within 20 cycles of its last W
       handshake for a ring larger than the pinned ways (every stash evicts a line that an
       L2 holds) and within 30 cycles for a ring that fits them (every stash rewrites a line
       that an L2 holds)
     - transactions of one to four lines naming the cores in turn, L2s that answer every
       snoop within 4 cycles, return its SNP credit with the answer and accept when the
       rules allow, each core reading the lines it is offered
   * - bandwidth limit accuracy
     - memory beats of the limited partition within 2% of RATE per 1,024 cycles in each
       slice, for RATE 128, 256 and 384
     - one partition limited, four cores of it missing on every read, with clean and with
       dirty victims, memory answering each read in 20 to 40 cycles, measured over 100,000
       cycles after the first 10,000. The same load with no limit moves at least 1.25 times
       RATE.
   * - isolation by a limit
     - first-beat latency of partition A at the 99th percentile within 15% of its figure
       with B idle, and A's hits within 32 cycles at the 99th percentile
     - two cores of partition A each read a table of their own (128 lines), held in ways
       that neither partition allocates, so no hit needs a snoop. Each core reads one line
       every 6 cycles with at most 15 open, every fourth read a line not in the cache, and
       drops each line with Evict once read. Six cores of partition B miss on every read, B
       limited to RATE 128.
   * - ring read with the prefetcher
     - at least 95% of the reads after the first eight hit, with the first beat within 14
       cycles, and the 99th percentile first-beat latency within 20 cycles, with the figures
       of the same run without the prefetcher given beside them
     - one core reads 4,096 lines of a 4,096-line region that is in memory and not in the
       cache, one line every 16 cycles, starting halfway through, so half its reads follow
       the wrap, with DISTANCE 16
   * - isolation from prefetches
     - hits of six cores within 32 cycles at the 99th percentile, and no slice with more
       than ``P_PF_MSHRS`` prefetch MSHRs open
     - six cores read at the per-core rate of the loaded hit target while two cores read
       rings with the prefetcher
   * - bandwidth limit accuracy with the prefetcher
     - memory beats of the limited partition within 2% of RATE per 1,024 cycles in each
       slice
     - one partition limited to RATE 256, four cores of it reading rings with the
       prefetcher, dirty victims
   * - packet ring stash with the prefetcher
     - one 64-byte beat per cycle, every B within 20 cycles of its last W handshake
     - a ring twice the size of the pinned ways stashed in full lines, each core reading its
       lines just behind the packet engine with the prefetcher on
