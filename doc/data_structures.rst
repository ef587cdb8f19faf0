Data structures
===============

All structures in DRAM are little-endian: byte ``b`` of a structure is bits ``[8b+7:8b]`` of
its word in ``rtl/include/omr_defs.vh``, which defines every bit position named here. Addresses
are 48-bit byte addresses.

Send WQE
--------

A send queue is a ring of ``2^sq_log`` 64-byte segments at ``sq_base`` (64-byte aligned). The
SQ producer index (doorbell) and every SQ index count segments modulo ``2^16``; segment ``i`` is
at ``sq_base + 64 * (i mod 2^sq_log)``. A WQE is 1 to 5 consecutive segments and may wrap at
the ring's end.

Control segment (segment 0 of a WQE):

========== ======= ==================================================================
Bits       Field   Meaning
========== ======= ==================================================================
7:0        opcode  0 WRITE, 1 WRITE_IMM, 2 SEND, 3 SEND_IMM, 4 READ
15:8       flags   bit 0 signaled (write a send CQE), bit 1 solicited, bit 2 fence
23:16      nsge    number of SGEs, 0 to 16
31:24      nseg    segments in the WQE: 1 + ceil(max(0, nsge - 2) / 4)
63:32      length  total bytes, the sum of the SGE lengths, up to 2^31
127:64     raddr   remote address (Write, Read)
159:128    rkey    remote key
191:160    imm     immediate data (WRITE_IMM, SEND_IMM)
255:192    wr_id   work request ID, returned in the CQE
383:256    SGE 0
511:384    SGE 1
========== ======= ==================================================================

Extension segments (1 to 4) hold four SGEs each, SGE ``2 + 4(s-1) + k`` at bits
``[128k+127:128k]`` of segment ``s``. An SGE is ``[63:0]`` address, ``[95:64]`` length (bytes,
a zero-length SGE is skipped), ``[127:96]`` local key. The segmenter checks ``length`` against
the SGE sum only as far as it walks; a mismatch is a local length error (completion with
``LOC_LEN_ERR``).

Receive WQE
-----------

A receive queue is a ring like the send queue, at ``rq_base`` with ``2^rq_log`` segments
(``rq_log`` at least 3); the RQ producer index arrives by the RQ doorbell. A receive WQE has the
send WQE's layout: ``nsge`` (0 to 16), ``nseg`` (1 to 5, as for a send WQE), ``wr_id`` and the
SGEs are used; ``opcode``, ``flags``, ``length``, ``raddr``, ``rkey`` and ``imm`` are ignored.
A Send message is placed into its SGEs in order, from SGE 0 byte 0, skipping zero-length SGEs;
a Write with immediate consumes it without placing data into it. Consuming a receive WQE moves
the responder's ``rq_ci`` by the WQE's ``nseg``. The responder reads min(5, ``rq_pi`` -
``rq_ci``) segments from the WQE's position (wrapping at the ring's end), so the segments after
a short WQE that are read must be readable memory of the ring (they are, as the ring is at
least 8 segments). A WQE with ``nseg`` 0 or above 5, ``nsge`` above 16, ``nseg`` past the
segments read (past ``rq_pi``) or SGEs past them is treated like a read error
(:doc:`units/resp`). The
receive buffer is the sum of the lengths of SGEs 0 to ``nsge`` - 1; a Send longer than it is
refused (:doc:`transport`, Send and receive WQEs).

CQE
---

32 bytes, in a CQ ring of ``2^log_size`` entries at the CQ's base.

========== ========== ===========================================================
Bits       Field      Meaning
========== ========== ===========================================================
63:0       wr_id      from the WQE (receive side: from the receive WQE)
95:64      byte_len   receive side: bytes of the message, 0 in an error CQE; send
                      side: the WQE's length, also in an error CQE (0 with flags
                      bit 2)
127:96     imm        immediate data, when flags bit 0
151:128    qpn        local QP
159:152    opcode     0 WRITE, 2 SEND, 4 READ (send side; a WQE with an opcode
                      above 4 completes with opcode 0); 8 RECV, 9 RECV_IMM,
                      10 RECV_WRITE_IMM (receive side)
167:160    status     below
175:168    flags      bit 0 immediate valid, bit 1 receive side, bit 2 WQEs not read
                      (below)
191:176    wqe_idx    SQ or RQ segment index of the WQE; with flags bit 2, the SQ
                      index after the last WQE the CQE completes
247:192    reserved   zero
248        owner      phase bit: 1 on the first pass of the ring, flipping on each pass
255:249    reserved   zero
========== ========== ===========================================================

Status codes: 0 success, 1 local length error, 2 local protection error, 3 WR flush error,
4 remote access error, 5 remote operational error, 6 retry count exceeded, 7 RNR retry count
exceeded, 8 local DMA (AXI) error, 9 remote invalid request.

A send-side error CQE with flags bit 2 (*WQEs not read*, written by the error flush when the
send-queue ring cannot be read) completes every WQE of the QP not completed before, whose first
segment's SQ index lies before ``wqe_idx`` (modulo 2^16, half range): the first of them with
the CQE's status, the rest with 3 (WR flush error). It carries opcode 0xFF, ``wr_id`` 0 and
``byte_len`` 0; the driver takes ``wr_id`` and opcode from its own records (Completion unit
document, "Flush outcomes").

Receive CQEs (responder): opcode 8 RECV (Send), 9 RECV_IMM (Send with immediate), 10
RECV_WRITE_IMM (Write with immediate); ``wr_id`` from the receive WQE; ``wqe_idx`` the RQ index
of the receive WQE (``rq_ci`` before it was consumed); flags bit 1 always, bit 0 with the
immediate of a successful CQE. Status 0 success; 1 local length error (a Send longer than the
receive buffer: the WQE is consumed with this CQE); 8 local DMA error (a scatter write of the
message, or of another message of the QP still waiting for its CQE, got SLVERR or DECERR; or
the receive WQE could not be read: ``wr_id`` is then whatever was read); 3 WR flush error, byte
count 0 (the receive WQE of a Send message left open when its QP left the ready-to-send state,
whose slot a slot check takes back: Responder document, "Slot checks"). A receive WQE bound to
a Send message that a scatter error ends also completes with status 8. A Send left open by an
error completes with opcode 8 RECV (its immediate is not known).

QP context
----------

128 bytes per QP at ``CTX_BASE + 128 * qpn``, held in DRAM and cached by the context cache. It
is sixteen 64-bit words; each word has exactly one writing unit, so masked word writes through
the context cache never lose another unit's update.

==== ======================= ================== ===============================================
Word Writer                  Fields             Meaning
==== ======================= ================== ===============================================
0    firmware; error state:  state (3 bits: 0 reset, 1 init, 2 ready-to-send,
     completion unit (set                       3 error), class (2), retx_mode (0 GBN, 1 SR),
     bits, QP error path)                       vlan_en, mtu code (MTU = 128 << code, 1..5),
                                                vlan_tci (16), burst (packets per scheduler
                                                turn, 0 = 256), retry_limit (3), rnr_limit (3,
                                                7 = infinite), timeout code (5), min_rnr (5)
1    firmware                dmac (48), sport (16)  peer MAC; UDP source port, 0 = 0xC000 | QPN
2    firmware                dip (32), rqpn (24), dscp (6)
3    firmware                sq_base (48), sq_log (4), rq_log (4), pd low byte
4    firmware                rq_base (48), send CQ (16)
5    firmware                recv CQ (16), pd high byte, rate (16, bytes per tick, 0 =
                                                unlimited), bucket (16, 64-byte units)
6    segmenter               next_psn (24), sq_next (16), ssn (24)
7    segmenter               msg_off (32), sge_idx (5), sge_off (24): position inside the
                                                WQE being segmented
8    segmenter               tokens (32, signed bytes), token_time (16, rate tick of last refill),
                                                replay_seen [49:48] (the segmenter's copy of
                                                ``replay_seq``: a replay is pending while they
                                                differ), rd_fence [50] (a Read was the
                                                last request sent and is not yet released:
                                                nothing more is sent; :doc:`transport`, RDMA
                                                Read, requester), packets since the last ack
                                                request [63:56]
9    requester ACK handling  una_psn (24): oldest unacknowledged PSN (never past the expected
                                                response PSN of an outstanding Read);
                                                una_wqe_psn (24):
                                                first PSN of the WQE at sq_done; sq_done (16):
                                                SQ index of the oldest unreleased WQE
10   responder               epsn (24), rmsn (24), rq_ci (16)
11   register file           rq_pi (16) [15:0]: RQ producer index from the RQ doorbell; sq_pi
                                                (16) [31:16]: SQ producer index from the SQ
                                                doorbell; each a field write, so neither
                                                doorbell overwrites the other's field
12   responder               ack_pend (8), nak_sent (1), msg_state (2: 0 none, 1 Write open,
                                                2 Send open, 3 resynchronizing), refused (1),
                                                rwqe_valid (1, bit 12) and rwqe_slot (4, bits
                                                16:13: the responder's receive-WQE slot of the
                                                open Send message), rsp_err (1, bit 17: a
                                                scatter write or receive-WQE fetch failed; the
                                                responder drops the QP's packets), recv_off
                                                (32, bits 63:32: payload bytes of the open
                                                message accepted in order); :doc:`transport`,
                                                Refused requests
13   responder               selective-repeat bitmap bits 63:0 (bit i: PSN epsn + 1 + i)
14   responder               selective-repeat bitmap bits 127:64
15   requester ACK handling  msn_done (24): WQEs released modulo 2^24 (the ssn of the
                                                WQE at sq_done); retry_cnt (3): replay
                                                decisions by sequence NAK, implied NAK or
                                                timeout since una_psn last moved (cleared
                                                then), nonzero while a recovery episode is
                                                open: an implied NAK then decides nothing
                                                unless its PSN is e + 1 (:doc:`units/ack`,
                                                Decision); rnr_cnt (3),
                                                replay_seq (2): stepped on every replay
                                                decision; retx_count (12) [43:32] replay
                                                decisions and nak_count (12) [55:44] NAKs
                                                received, both saturating at 4,095, readable
                                                through the debug window; retransmit timer:
                                                tmr_st (2) [57:56] (0 idle, 1 running, 2
                                                touched), tmr_kind [58] (0 timeout, 1 RNR
                                                wait), tmr_grp (2) [60:59] (round group),
                                                tmr_rnr (3) [63:61] (RNR wait exponent - 2);
                                                :doc:`units/ack`, "Timer"
==== ======================= ================== ===============================================

Word 0 has two writers: firmware (whole-word writes through the register file's QP command) and
the completion unit's QP error path, which sets the error state with the context cache's
set-bits operation (``3'b011`` ORed into the state field: the error state from reset, init and
ready-to-send), so a concurrent firmware write of the word is never lost; firmware leaves the
error state by writing word 0 again (which also ends the QP's flush episode). Word 11's two
fields are written by field writes (context cache operation 3), so an RQ doorbell and an SQ
doorbell of one QP never overwrite each other; the SQ doorbell's write is accepted by the cache
before the doorbell reaches the scheduler.

The segmenter reads ``sq_pi`` (word 11) and the class (word 0) with the context at the start of
each turn, and the doorbell scheduler reads word 0 for the class of a QP it queues at another
time (its class lookup) unless its class cache holds the class that a recent turn or lookup
returned; neither keeps a copy per QP. Each write of word 0 through the QP command also tells
the descriptor cache that the QP was configured (it drops the QP's cached window) and the
scheduler (it drops the QP's class cache entry).

Firmware creates a QP by writing the whole line through the register file's QP command while
the QP is in the reset state (words 6 to 15 zero, except initial PSNs: ``next_psn``,
``una_psn`` and ``una_wqe_psn`` equal, and ``epsn``, as agreed with the peer), then writes word 0 with the ready-to-send
state. Initial PSNs are arbitrary 24-bit values, so PSN wrap is exercised by starting near
2^24.

The retransmit timer applies the timeout code (word 0) and the RNR timer code of an RNR
NAK as powers of two of its tick (register ``RETX_TICK``, core_clk cycles, 2.56 us by default):
timeout code ``c`` 1 to 31 is ``2^(c-1)`` ticks (0: no timer), RNR code ``c`` is ``2^(2 + c/4)``
ticks, ``c/4`` rounded down (10.24 us to 1.31 ms at the default tick); the Retransmit timer
wheel document, "Codes". The timer's state is in word 15 (written by the requester ACK handling
only); the wheel keeps on chip only an armed bit and a slot-list link per QP.

Asynchronous event queue entry
------------------------------

32 bytes, in the event queue ring of ``2^AEQ_CFG.log_size`` entries at ``AEQ_BASE`` (aligned to
the ring's size), written by the completion unit while ``AEQ_CFG.enable`` is 1 (otherwise the
same event word is held in the on-chip queue at ``AEQ_DATA``).

========== ========== ===========================================================
Bits       Field      Meaning
========== ========== ===========================================================
23:0       id         CQN (codes 1 to 3); code 4: bits 15:0 QPN, bits 23:16 the
                      CQE status code of the error (8 local DMA error, 6 retry
                      exceeded, ...); code 5 as code 4
31:24      code       1 CQ overflow, 2 CQE for an invalid or disabled CQ, 3 CQE
                      write error response, 4 QP moved to the error state, 5 QP
                      context lost (QP moved to the error state; its context
                      line cannot be read or written back, so no CQE of its WQEs
                      follows: firmware completes them)
247:32     reserved   zero
248        owner      phase bit: 1 on the first pass of the ring, flipping on each pass
255:249    reserved   zero
========== ========== ===========================================================

Firmware reads entries in ring order while their owner bit matches the pass and writes its
consumer index to ``AEQ_CI``; an event that finds the ring full is not written and sets
``AEQ_PI.overflow`` (no unread entry is overwritten).

CQ context
----------

Held on chip in the completion unit, one per CQ (``NUM_CQ``): base (48, 32-byte aligned),
log_size (4; rings up to 2^15 CQEs, as CQ indices are 16-bit), producer index (16), consumer index (16, written by firmware), owner phase,
interrupt vector (3), enabled. Set through the register file's CQ command.

Key table entry
---------------

32 bytes at ``KEY_BASE + 32 * key[31:8]`` (``KEY_BASE`` 32-byte aligned; the table holds
``2^log_size`` entries), read by the key and translation unit (:doc:`units/key`); written by
firmware only. A key is ``key[31:8]`` the entry index and ``key[7:0]`` the variant, which must
equal the entry's ``tag`` (so a re-registered entry refuses the keys of its earlier variant).

========== ========== ===========================================================
Bits       Field      Meaning
========== ========== ===========================================================
0          valid      1: the entry describes a region
4:1        rights     bit ``1 + acc`` grants access kind ``acc``: bit 1 local write,
                      bit 2 remote read, bit 3 remote write, bit 4 local read
5          paged      1: translate through the page table at ``base``; 0: the region
                      is contiguous in DRAM at ``base``
7:6        reserved   zero
15:8       tag        key variant
31:16      pd         protection domain
63:32      reserved   zero
127:64     start      address of the region's first byte (the address space that
                      SGEs and remote addresses use)
191:128    length     bytes in the region
239:192    base       paged: DRAM address of the page table (8-byte aligned, bits 2:0
                      ignored); unpaged: DRAM address of the byte at ``start``
255:240    reserved   zero
========== ========== ===========================================================

The region is bytes ``start`` to ``start + length - 1``; an access of ``n`` bytes at ``va`` is
inside it when ``start <= va`` and ``va + n <= start + length`` and ``va + n <= 2^64`` (no
wrap). Unpaged: byte ``va`` is at ``base + (va - start)`` (modulo 2^48; firmware keeps
``base + length <= 2^48``).

Page table entry
----------------

8 bytes; the page table of a paged key entry is an array of them at ``base``, one per 4 KB page
of the region, the first for the page that holds ``start``: the entry for ``va`` is at
``base + 8 * (floor(va / 4096) - floor(start / 4096))`` (modulo 2^48). Written by firmware
only.

========== ========== ===========================================================
Bits       Field      Meaning
========== ========== ===========================================================
0          valid      1: the page is mapped
11:1       reserved   zero
47:12      page       DRAM address of the page, bits 47:12 (byte ``va`` is at
                      ``page * 4096 + va mod 4096``)
63:48      reserved   zero
========== ========== ===========================================================

Until the key and translation unit is wired to its callers, addresses in SGEs and in Write and
Read packets are used as DRAM addresses without a key check.
