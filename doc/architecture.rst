Architecture
============

Omaha-RNIC is the RDMA datapath of an Ethernet-attached SSD controller. It moves data between the
controller's DRAM (through one AXI4 manager port) and hosts (through one 100 Gb/s Ethernet MAC
client interface) over a reliable-connection transport in UDP/IPv4 defined in
:doc:`transport`. Firmware on the controller's embedded cores drives it through an AXI4-Lite
subordinate port and receives eight level interrupts.

Block diagram
-------------

::

                 AXI4-Lite (core_clk)                                 irq[7:0]
                        |                                                ^
                 +------v-------+   doorbells    +-----------+           |
                 | register file|--------------->| doorbell  |     +-----+------+
                 | counters     |   QP setup     | scheduler |     | completion |<-- send CQEs --+
                 +--+-----------+                +-----+-----+     |    unit    |<-- recv CQEs -+|
                    | QP setup, debug                  | QPN       +-----+------+              ||
                    v                                  v                 | CQE writes          ||
   +-------------------+  context   +------------------------+           |                     ||
   | context cache     |<---------->| WQE parser, segmenter  |<--WQEs--+ |                     ||
   | 512 x 128 B, 4-way|  (5 client | (rate limiter)         |  +------+-+--+                  ||
   +---------+---------+   ports)   +---+-------------+------+  | descriptor |                  ||
             | fill / write-back        | packet cmds            |   cache    |                  ||
             |                          v                        +------+-----+                  ||
             |                  +---------------+                       | refills              ||
             |                  | TX frame      |  +---------------+    |                      ||
             |                  | builder 32 KB |  | requester ACK |----+----------------------+|
             |                  +--+------+-----+  | handling      |                            |
             |           gather    |      | ACKs   +-------^-------+                            |
             v           reads     |      +------------+   | ACK/NAK                            |
   +---------------------------------+                 |   |                                    |
   | DMA engine: 6 read + 4 write    |<---scatter------+---+--------+                           |
   | clients, 16 KB read reorder buf |    writes       |   |        |                           |
   +----------------+----------------+          +------+---+---+  +-+---------+                 |
                    |                           | responder     |<-| RX parser |                 |
               AXI4 manager 512 b               | PSN check     |  | steering  |                 |
               (core_clk)                       +-------+-------+  | 64 KB buf |                 |
                                                        +----------+-----+-----+-----------------+
                                                                   ^     
        mac_clk:  AXI4-Stream TX  <-- async FIFO (TX builder)      |  AXI4-Stream RX --> async FIFO

Every unit runs on core_clk (400 MHz). Only the MAC side of the two asynchronous FIFOs runs on
mac_clk (312.5 MHz): the TX frame builder writes finished frames into a Gray-pointer FIFO that the
MAC reads; the MAC writes received beats into a Gray-pointer FIFO that the RX parser drains at
one beat per core_clk cycle. The AXI4 and AXI4-Lite ports are on core_clk.

Units
-----

===================== ====== ============================================================= ==========================
Unit                  Folder Function                                                      RAMs (enclosure-100g)
===================== ====== ============================================================= ==========================
register file         regs   AXI4-Lite subordinate, registers, doorbell pages, QP setup,   context staging 128 B
                             counters (64 x 48 bit), interrupt registers, debug window      (flops)
doorbell scheduler    sched  64-deep doorbell FIFO, 2-bit per-QP state, intrusive class  state 2 Ki x 16 (8 QPs
                             lists, DRR over 4 classes, burst re-queue, parking until a     a word), next pointer
                             wake, class read from the context, turn table                  16 Ki x 14
descriptor cache      desc   256 cells x 8 slots x 64 B WQE segments, owner tags, refill   128 KB data 1r1w,
                             by DMA below a threshold, stale refills dropped               cell records 256 x 177
WQE parser/segmenter  seg    SGE walk, per-packet commands, PSNs, rate limiter, burst       none
context cache         ctx    512 x 128 B, 4-way, non-blocking (hit/miss FIFOs, logical     data 64 KB, tags, reorder
                             queues from a pool, 256-entry reorder buffer), write-back     buffer 256 x 128 B
DMA engine            dma    AXI4 manager, 6 read + 4 write clients, weighted arbitration,  read reorder buffer 16 KB
                             1 KB / 4 KB burst split, read reorder buffer, error report
TX frame builder      txb    packet buffer, header insertion, IPv4/UDP checksums, CRC-32,   packet buffer 32 KB
                             ACK > read response > request arbitration, TX async FIFO
RX parser, steering   rxp    RX async FIFO, 64 KB store-and-forward buffer, header and     frame buffer 64 KB
                             CRC checks, dispatch, tail drop with reasons
responder             resp   PSN check, placement by scatter, ACK coalescing, NAK, receive receive-WQE slots 16 x
                             WQE fetch (own DMA read client), Send SGE walk, receive CQE   320 B (8 at boot-25g)
                             requests, QP error on scatter write errors
RDMA Read responder   rdrsp  read-request table (256 entries), read-response segmentation, entries 256 x 312, start
                             duplicate Reads answered from the table, table-full RNR NAK   256 x 64, send queue
requester ACK         ack    unacknowledged window per QP, ACK/NAK processing, send CQE     outstanding-WQE records
handling                     requests                                                      (multi-queue)
completion unit       cmpl   CQ contexts, overflow detection, CQE writes after payload     CQ contexts 1 Ki x ~128
                             write responses, interrupt moderation, error event queue
trace buffer          trace  records of TX/RX headers, hand-outs and context misses from   records 4 Ki x 128
                             observed handshakes, QPN/opcode filters, trigger, read-out
===================== ====== ============================================================= ==========================

Requester retransmission with its timer wheel (:doc:`units/retx`), the requester side of RDMA
Read (:doc:`units/rdq`) and the error flush are built. The key and translation unit
(:doc:`units/key`) and the raw queues' RX steering (classification, hash and indirection
table, :doc:`units/raw`) are built alone, not yet wired; the raw receive rings and send queues
are specified in :doc:`transport` and :doc:`data_structures` and not yet built. The README's
known-issues list tracks them.

Work-queue model
----------------

RDMA Write (requester side):

1. Firmware writes the WQE (64-byte segments, :doc:`data_structures`) into the QP's send queue in
   DRAM and writes the new SQ producer index (in segments) to the QP's doorbell page.
2. The register file pushes ``(qpn, sq_pi)`` into the doorbell scheduler's 64-deep FIFO; a full
   FIFO holds the AXI4-Lite write response.
3. If the QP is idle, the scheduler marks it active and queues it in its class list (the class
   read from context word 0); if it is already active the doorbell is coalesced (a doorbell
   during the QP's turn is remembered with the turn).
4. When the QP wins arbitration the scheduler hands ``qpn`` to the segmenter.
5. The segmenter reads the QP context through the context cache (WQE position, next PSN, MTU,
   rate-limiter state, peer address, ``sq_pi`` of word 11, class), then asks the descriptor
   cache for the WQE at ``sq_next``.
6. The descriptor cache returns the WQE's segments from its cell, or reports a miss and refills
   the cell by DMA; below the refill threshold it prefetches the following segments.
7. The segmenter walks the SGE list and emits one packet command per packet, with the gather
   slices of the SGE list that make the packet's payload, until the message ends, the burst
   ends or the QP runs out of rate-limiter tokens. It writes the new position back into the
   context, reports each fully segmented WQE to the requester ACK handling, and returns the QP
   to the scheduler with its new ``sq_next``, whether ``sq_pi`` lies beyond it and its class; the
   scheduler re-queues the QP if work remains.
8. The TX frame builder gathers each packet's payload through the DMA engine into its packet
   buffer, computing the CRC-32 trailer and the UDP checksum on the way, and sends the frame
   with its Ethernet, IPv4, UDP and transport headers once it is complete.

RDMA Write (responder side):

9. The RX parser checks the frame (:doc:`transport`, checks) as it is written into the
   store-and-forward buffer, and releases it to the responder only when every check passed.
10. The responder reads the QP context, checks the PSN, and places the payload through the
    DMA scatter client at the packet's remote address. It schedules an ACK (on the ack-request
    bit, after the programmed packet count or time) through the TX frame builder's ACK path.
11. Write with immediate (last or only packet) consumes a receive WQE and asks the completion
    unit for a receive CQE, which is written only after the message's payload writes have
    received their write responses.

Acknowledgement and completion:

12. The RX parser sends ACK frames to the requester ACK handling, which releases every
    outstanding WQE whose last PSN the ACK covers and asks the completion unit for a send CQE for
    each signaled one.
13. The completion unit checks the CQ for room (an overflow is reported and never overwrites an
    unconsumed CQE), writes the CQE through the DMA completion client, advances the CQ producer
    index and raises the CQ's interrupt vector, subject to moderation.

RDMA Read, responder side (built): the responder checks a ``READ_REQ`` like any request,
advances ``epsn`` by the response count and hands it on ``rdreq`` to the RDMA Read responder
(``rtl/rdrsp``), which records it in its 256-entry read-request table, segments the response at
the QP's MTU and hands the packets to the TX frame builder's read-response path (its own gather
client, served ahead of requests) once the scatter writes of the packets before the Read have
their write responses; duplicate Reads are answered from the table. The requester
side (a Read WQE becomes one Read request packet per message, length up to 2 GB; responses
scattered into the local SGEs) is built: Transport, "RDMA Read, requester".

Send and Send with immediate (responder side): the first packet of a Send message, and the last
packet of a Write with immediate, fetch the QP's next receive WQE at ``rq_ci`` through the
responder's own DMA read client into a receive-WQE slot; the Send's payload is scattered along
the WQE's SGEs (a packet may span SGEs), and a receive CQE (wr_id from the receive WQE) is
written after the message's write responses (:doc:`units/resp`).

Streams between units
---------------------

All streams are on core_clk and use valid/ready handshakes: a transfer happens in a cycle where
both are high; valid, once high, stays high with stable payload until accepted. Field names
below are the port names without the ``s_``/``m_`` prefix and the stream prefix; every stream's
ports are named ``<prefix>_<stream>_<field>``. ``QPN_W`` is log2 of the number of QPs (14 in
enclosure-100g, 6 in boot-25g); ``DATA_W`` is the datapath width (512, or 128 in boot-25g).

Doorbell: register file to scheduler (``db``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``sq_pi[16]``. The register file first writes
    ``sq_pi`` into context word 11 (a field write on its context client port) and raises
    ``valid`` only once the context cache has accepted that write, so every later context read
    of the QP (the error flush's included) sees the posted producer index.

QP notice: register file to the units that hold work of a QP (``qpcfg``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``class[2]``, ``state[3]`` (the state field of the
    word 0 written, ``OMR_QPS_*``; ``ready`` is the scheduler's ANDed with the retransmit timer
    wheel's, each a register). Sent when firmware writes context word 0 through the register
    file; QP_CMD stays busy until it is taken, so firmware's next command of the QP comes after
    every unit took it. The scheduler takes it as a wake, so a parked QP created again is served
    at its next doorbell, and takes the class from the context; the descriptor cache drops the
    QP's cached window at every notice, also while a request of the QP waits in it (that request
    is answered with no hit at its replay, never from the window); the completion unit closes
    the QP's error episode.

    A notice whose ``state`` is reset or init ends the QP's life: each unit below ends the
    work of the QP it holds when it serves the notice (a cycle after it is taken, through the
    common cell ``omr_qp_notice``; per-entry QPN copies compared with the notice's, no array
    indexed by QPN). Ended work writes no context, reports no QP error, sends no frame, ACK,
    wake, timer command, CQE or flush that it had not yet issued, and frees its slots as a
    normal end does; a transfer already offered (``valid`` raised) completes. So a QP created
    again shares nothing with its earlier life: no Read, window, timer, job, turn, frame,
    report or write-back of that life serves or overwrites the new one.

    - read-request table: every entry of the QP (also at an error-state notice: the table only
      sends for the QP), its Reads in the input FIFO, the response being sent at its next packet
      boundary (:doc:`units/rdrsp`, QP notice);
    - responder: the packets in its slots then (no Read hand-off, context write-back, QP error,
      ACK or NAK, placement or receive CQE; a QP-state drop), its queued placement actions, ACK
      requests and CQE records, and its scatter writes in flight and error log entries, so an
      earlier life's failed write is only counted (:doc:`units/resp`, Packets of a QP's earlier
      life);
    - retransmit timer wheel: an armed QP goes into the wheel's stale table, so the earlier
      life's slot link hands out no timer check and the new life's first arm is applied at that
      link's visit (its first timeout late, never early); the QP's checks in the fire FIFO and an
      arm or link presented then are ended (:doc:`units/retx`, QP notice);
    - requester ACK handling: the QP's jobs, queued inputs and output queue entries
      (:doc:`units/ack`, QP notice);
    - segmenter: the QP's turn in progress issues no further WQE request, packet command,
      context write, timer arm or QP error report, its queued commands, word-6 writes and arms
      are dropped, and it ends with turn done ``RETRY`` once the responses it asked for have
      come, so a doorbell of the new life taken meanwhile is served (:doc:`units/seg`, QP
      notice);
    - TX frame builder: every request and read-response frame of the QP whose first beat has
      not been issued (no further gather read, no frame, no QP error report or NAK; counted as
      a dropped frame; :doc:`units/txb`, QP notice);
    - Read response placement: the QP's Read records and its place slots not yet placing
      (their payload discarded; a Read's last response reported with ``err``;
      :doc:`units/rdq`, QP notice);
    - completion unit: the QP's error reports and flushes held in it (a state write already
      raised completes; no flush or episode follows), and the segmenter's and TX frame builder's
      QP error report queues in ``omr_top`` (``omr_fifo_end``) drop the QP's reports held
      (:doc:`units/cmpl`, QP error path).

    A notice in the error state ends nothing but the read-request table's entries, so a QP
    that firmware moves to the error state keeps its completions and its flush; a
    ready-to-send notice (a class change, the last step of a creation) ends nothing.

Scheduled QP: scheduler to segmenter (``sched``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``class[2]`` (not used by the segmenter).

Turn done: segmenter to scheduler (``turn``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``sq_next[16]`` (SQ index of the next WQE still to
    segment), ``more`` (``sq_next`` differs from the ``sq_pi`` read at the turn's start),
    ``class[2]`` (read at the turn's start), ``pkts[9]`` (packets sent in this turn),
    ``reason[3]`` (``OMR_TURN_*``). A QP is given to the segmenter at most once at a time. The
    scheduler's rule at turn done, where "work remains" means ``more``, or a doorbell taken
    during the turn whose producer index differs from ``sq_next``:

    ========= ==================================================================================
    Reason    Scheduler
    ========= ==================================================================================
    0 BURST   re-queue at the tail of the class if work remains, else idle
    1 DRAINED idle, unless a doorbell arrived during the turn (work remains): re-queue
    2 TOKENS  re-queue at the tail (no rate-limiter tokens; the QP asks again)
    3 RETRY   re-queue at the tail (the descriptor cache had no refill credit or the QP's cell
              was held by another QP)
    4 WINDOW  park: the send window or the outstanding-segment limit is reached; the QP is
              queued again only by a ``wake`` for it. A ``wake`` that arrives while the QP is in
              its turn is remembered, and the turn done then re-queues instead of parking, so a
              wake is never lost between the segmenter's context read and its turn done
    5 STOPPED idle until the next doorbell: the QP is not in ready-to-send or its WQE is invalid;
              ``sq_next`` is the handed producer index
    ========= ==================================================================================

    A doorbell for a parked QP only updates its producer index (the QP stays parked; the wake
    queues it, and a QP notice or flush notice also ends the parking: :doc:`units/sched`).
    Reasons 6 and 7 are not used.

Wake: requester ACK handling to scheduler (``wake``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``kick``. One per ACK handling job that moved the QP's
    ``una_psn`` forward, released a WQE or decided a replay, after its context write-back was
    accepted by the context cache (so the segmenter's next context read sees the new
    ``una_psn``, ``sq_done`` and ``replay_seq``). ``kick`` 0: a wake for a QP that is idle or
    already queued is ignored. ``kick`` 1 (a replay: sequence NAK, timeout, RNR wait over): the
    QP is queued even when idle. The ACK handling keeps wakes in a small FIFO and may merge a
    wake for the QP already at the FIFO's tail (kicks ORed); it never drops one.

Timer arm: segmenter to retransmit timer wheel (``tmr_arm``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``code[5]`` (timeout code of context word 0). At the end
    of a turn that sent packets; links a QP that is not armed, leaves an armed one alone.

Timer command: requester ACK handling to timer wheel (``tmr_cmd``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``k[5]``: link the QP again for ``2^k`` ticks (at most
    the wheel's longest link). Only as the result of a timer check, after the check job's
    context write-back was accepted; dropped by the wheel for a QP already armed.

Timer fire (timer check): timer wheel to requester ACK handling (``tmr_fire``)
    ``valid``, ``ready``, ``qpn[QPN_W]``; and ``tmr_now[32]``, the wheel's tick position (a
    level). Every visit of a slot hands each QP linked there over as a check; the ACK handling
    decides from context word 15 (timeout, RNR wait over, link again, or stop). An ACK and a
    check of one QP presented in the same cycle: the ACK is taken first (:doc:`units/ack`,
    "Timer").

Flush: completion unit to requester ACK handling (``flush``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``status[8]``. The ACK handling completes every WQE of
    the QP from ``sq_done`` up to ``sq_pi`` (context word 11) in order with error CQEs, the
    first with ``status``, the rest with status 3. ``omr_top`` gives each flush request to the
    doorbell scheduler too (flush notice: a parked QP becomes idle); the transfer takes place
    when both are ready.

Send window (segmenter, from the context and ``SEND_WINDOW``)
    Before the first packet of a turn and before each later packet the segmenter checks
    ``(next_psn - una_psn) mod 2^24 < SEND_WINDOW.psn_window`` (packets) and, before loading a
    WQE, ``(sq_next - sq_done) mod 2^16 < SEND_WINDOW.seg_limit`` (SQ segments outstanding);
    ``una_psn`` and ``sq_done`` come from context word 9 in the line read at turn start. When
    either check fails the turn ends with reason ``WINDOW``.

Requester position ordering
    The segmenter writes context word 6 (``next_psn``, ``sq_next``, ``ssn``) before it
    releases any packet command with ``ack_req`` set, and the context cache keeps all requests
    for one QP in order, so the ACK handling's read of ``next_psn`` for the ACK of that packet is
    current. The ACK handling keeps no record per WQE: it re-reads the WQEs from the send queue
    (DMA read client ``OMR_DMA_RD_ACK``) and never moves ``una_psn`` past ``next_psn``.

Replay through the context
    The ACK handling records each replay decision by stepping ``replay_seq`` (context word 15)
    and sends a wake with ``kick``; at its next turn start the segmenter compares it with its
    copy ``replay_seen`` (word 8) and rewinds to ``una_psn`` (Go-Back-N) or sends the one packet
    at ``una_psn`` (selective repeat), recomputing the position inside the WQE at ``sq_done`` from
    ``una_psn - una_wqe_psn`` (:doc:`units/seg`, "Replay"). No stream carries the decision.
    A timeout is counted only once the segmenter has taken the last replay (``replay_seen``
    equals ``replay_seq``); before that a timer check only kicks the QP again
    (:doc:`units/ack`, "Timer").

Doorbell hint: register file to descriptor cache (``db_hint``)
    ``valid``, ``qpn[QPN_W]``, ``sq_pi[16]``; no ``ready``. A copy of each doorbell the
    scheduler's FIFO accepts. The descriptor cache starts a refill for the QP's cell at once when
    it owns one and the SQ holds segments past its window; a hint it cannot act on in that cycle
    is dropped (the segmenter's request refills anyway).

WQE request: segmenter to descriptor cache (``wqe_req``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``idx[16]`` (SQ segment index of the WQE),
    ``sq_pi[16]``, ``sq_base[48]``, ``sq_log[4]``, ``tag[8]``.

WQE response: descriptor cache to segmenter (``wqe_rsp``)
    ``valid``, ``ready``, ``tag[8]``, ``hit``, ``err``, ``seg[512]``, ``last`` (last segment of
    the WQE). A hit returns the WQE's ``nseg`` segments in order, one per beat, the beats of one
    response back to back. A request whose WQE is not yet in the cell waits inside the
    descriptor cache for its refill and is answered as a hit when the segments land, so
    responses may return out of request order (the tag tells them apart); requests of other QPs
    pass it. ``hit`` 0 (one beat) means the request cannot be served now (no refill credit, no room
    to wait, the cell held by another QP, or the producer index not covering the WQE; the
    Descriptor cache document lists every case): the segmenter ends the turn with reason
    ``RETRY``.
    ``err`` 1 (with ``hit`` 0, one beat) means the WQE's refill returned SLVERR or DECERR: the
    segmenter stops the QP (reason ``STOPPED``) and counts it; the QP error path takes it when
    it is built. A refill error is never retried forever.

Packet command: segmenter to TX frame builder (``pkt``), one per packet
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``opcode[8]``, ``psn[24]``, ``ack_req``,
    ``solicited``, ``msn[24]``, ``raddr[64]``, ``rkey[32]``, ``msg_len[32]``, ``imm[32]``,
    ``payload_len[13]``, ``nslices[5]`` (gather slices that follow on ``slice``, 0 for a
    zero-length packet), and the destination bundle ``dmac[48]``, ``dip[32]``, ``vlan_en``,
    ``vlan_tci[16]``, ``rqpn[24]``, ``sport[16]``, ``dscp[6]``.

Gather slice: segmenter to TX frame builder (``slice``)
    ``valid``, ``ready``, ``addr[48]``, ``len[13]``, ``last`` (last slice of its packet). The
    slices of a packet follow the order of its ``pkt`` command; their lengths add up to
    ``payload_len``.

ACK request: responder to TX frame builder (``ackq``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``psn[24]``, ``msn[24]``, ``synd[8]``, and the
    destination bundle.

Read request: responder to RDMA Read responder (``rdreq``)
    ``valid``, ``ready``, ``dup`` (1: duplicate Read), ``qpn[QPN_W]``, ``psn[24]``,
    ``cnt[24]`` (response count), ``addr[48]``, ``len[32]``, ``msn[24]`` (``rmsn`` after the
    Read), ``mtu[3]`` (MTU code), and the destination bundle (``sport`` the final source port).
    A push stream: ``ready`` (the read-request table's input FIFO) does not depend on
    ``valid``, and the responder raises ``valid`` only in the cycle it retires the packet with
    ``ready`` high. One per accepted ``READ_REQ`` and one per duplicate ``READ_REQ``
    (:doc:`transport`, RDMA Read). Beside it the level ``rdreq_room`` (RDMA Read responder to
    responder): a new Read decided while it is 1 finds its table entry; while it is 0 a Read
    at ``epsn`` gets the table-full RNR NAK.

Read-response packet: RDMA Read responder to TX frame builder (``rdrsp``, ``rdrsp_slice``)
    The fields of ``pkt`` and ``slice``: one command per response packet (opcode
    ``READ_RESP_*``, ``raddr`` the byte offset, ``rkey``, ``imm``, ``ack_req``, ``solicited``
    zero) and one slice of at most one MTU per packet with payload (``last`` 1). The TX frame
    builder gathers read-response slices through its own DMA read client
    (``OMR_DMA_RD_RDRSP``) into the read-response ring of its packet buffer, and its writer
    takes read-response messages before request messages at message boundaries, so a read
    response waits neither for request gathers nor for request frames beyond the one being
    sent.

Received request: RX parser to responder (``rxreq``), header then payload
    Header stream ``rxreq_hdr``: ``valid``, ``ready``, ``qpn[QPN_W]``, ``opcode[8]``,
    ``psn[24]``, ``ack_req``, ``solicited``, ``msn[24]``, ``raddr[64]``, ``key[32]``,
    ``msg_len[32]``, ``imm[32]``, ``payload_len[13]``, ``smac[48]``, ``sip[32]``,
    ``sport[16]``, ``vlan_en``, ``vlan_tci[16]``.
    Payload stream ``rxreq_data``: ``valid``, ``ready``, ``data[DATA_W]``, ``last``. The
    payload is packed: its byte 0 is byte 0 of the first beat; the last beat carries
    ``payload_len`` mod ``DATA_W/8`` bytes (all when zero). A packet with no payload has no
    beats. The responder consumes (places or discards) every beat of every header it accepts.

Received response: RX parser to requester ACK handling (``rxrsp``)
    Same fields as ``rxreq_hdr`` plus ``synd[8]``, and a payload stream ``rxrsp_data`` for Read
    responses. ACKs
    and NAKs go here and never wait behind request frames: the RX parser keeps separate queues
    for the two destinations (:doc:`units/rxp`).

Send CQE request: requester ACK handling to completion unit (``scqe``)
Receive CQE request: responder to completion unit (``rcqe``)
    ``valid``, ``ready``, ``cqn[16]``, ``qpn[QPN_W]``, ``wr_id[64]``, ``byte_len[32]``,
    ``imm[32]``, ``op[8]`` (CQE opcode), ``status[8]``, ``flags[8]``, ``wqe_idx[16]``,
    ``wait_seq[16]`` (receive side: the CQE may be written only once the DMA scatter client's
    count of completed write requests has reached this value; ignored on the send side).

Write completion count: DMA engine to completion unit and RDMA Read responder
(``scatter_done_seq[16]``)
    Count of scatter write requests whose write responses have all arrived, modulo 2^16, in
    request order. The responder numbers its scatter requests with the same counter.

Read ordering counts: responder to RDMA Read responder (``scatter_act_in_cnt[40]``,
``scatter_act_done_cnt[40]``, ``scatter_req_cnt[16]``)
    Registers of the responder's placement: the placement actions taken (one per packet with
    payload or a CQE, in packet order), those whose scatter write requests are all queued, and
    the scatter write requests queued (the counter that numbers them). The read-request table
    takes the first with each ``rdreq`` push and holds a Read's gather reads until the second
    has reached it and ``scatter_done_seq`` the third (:doc:`transport`, RDMA Read, "Writes
    before the Read").

CQ commands: register file to completion unit (``cqcmd``) and its response (``cqrsp``)
    ``cqcmd``: ``valid``, ``ready``, ``op[2]`` (create, read, consumer-index update),
    ``cqn``, ``base[48]``, ``log_size[4]``, ``vector[3]``, ``irq_en``, ``ci[16]``.
    ``cqrsp``: ``valid``, ``ready``, ``pi[16]``, ``ci[16]``, ``enabled``, ``overflow``,
    ``irq_en``, ``log_size[4]``, ``vector[3]`` (:doc:`units/regs`, :doc:`units/cmpl`).

QP error: units to completion unit (``qperr``), one stream per source
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``status[8]`` (the CQE status code of the cause).
    Sources (``OMR_QPERR_*``): context cache (failed fill, write-back that failed every retry;
    8), segmenter (WQE load failed; 8), TX frame builder (gather SLVERR/DECERR of a request frame;
    8), responder (scatter write error or failed receive-WQE fetch on its own QP; 8) and requester ACK handling (retry 6,
    RNR 7, remote error NAKs 9, 4, 5, an AXI error on its WQE re-read 8; the segmenter gives 1 for
    a WQE whose SGE sum is short of its length). Every source holds a report until it is taken,
    so none is lost (the segmenter in its turn's slot, the TX frame builder in its frame ring, a
    word per accepted command); ``omr_top`` passes the segmenter's and the TX frame builder's
    through four-entry queues with back-pressure (``omr_fifo_end``: a reset notice drops the
    QP's reports held but the one presented). A QP may be reported
    several times; the completion unit opens one flush episode per errored QP
    (:doc:`units/cmpl`, "QP error path").

Flush: completion unit to requester ACK handling (``flush``)
    ``valid``, ``ready``, ``qpn[QPN_W]``, ``status[8]``. One per flush episode (status = its
    first report's cause), plus one with status 3 (``WR_FLUSH``) for each report of work posted
    to a QP already in error. Sent only after the QP's error state write was accepted by the
    context cache. The ACK handling completes the QP's WQEs from ``sq_done`` to ``sq_pi`` (word
    11) in order with error CQEs, the first with ``status``, the rest ``WR_FLUSH``; when the
    send-queue ring cannot be read, one CQE completes the rest (:doc:`units/cmpl`, "Flush
    outcomes"). The doorbell scheduler takes the same transfer as its flush notice.

Context cache client port ``c`` (``ctx``), one per client (segmenter, ACK handling, responder,
completion, register file; the completion unit's port only writes the QP error state)
    Request ``ctx_req``: ``valid``, ``ready``, ``qpn[QPN_W]``, ``write``, ``op[2]``,
    ``wmask[16]`` (one bit per 64-bit context word), ``wdata[1024]``, ``tag[8]``. Reads return
    the whole line (``op`` 0). Writes are posted (no response) and update only the words in the
    mask, each by ``op`` (``OMR_CTX_OP_*``), applied at the cache's data stage in the QP's
    request order: 0 replace the word with ``wdata``; 1 set bits (``word | wdata``); 2 clear
    bits (``word & ~wdata``); 3 field write (bits 31:0 take ``wdata[31:0]`` under the bit mask
    ``wdata[63:32]``, bits 63:32 kept). Operations 1 to 3 are atomic: two units can update
    different bits of one word without a lost update; they are built for the words of
    ``OMR_CTX_OP_WORDS`` (0 and 11) only (:doc:`units/ctx`).
    Response ``ctx_rsp``: ``valid``, ``ready``, ``tag[8]``, ``data[1024]``.
    Ordering: all requests of all clients for one QP take effect in the order the cache accepted
    them; a client's read that follows its own write for the same QP returns the written data.
    Responses to one client for one QP return in request order; responses for different QPs may
    return out of order (tags tell them apart). Each context word has one writing unit, or its
    writers use operations 1 to 3 (word 0: firmware and the error state; word 11: the RQ and SQ
    doorbells), so masked writes never lose another unit's update; a unit with several requests in flight for one QP
    keeps its own read-modify-write sequence consistent.

DMA read client ``i`` (``rd``): descriptor cache (0), context cache (1), TX frame builder
(request gather, 2), requester ACK handling (3, send WQE re-reads), responder (4, receive WQE
fetch: up to 320 bytes per WQE), TX frame builder (5, read-response gather)
    Request ``rd_req``: ``valid``, ``ready``, ``addr[48]``, ``len[13]`` (1 to 4096 bytes),
    ``tag[8]``.
    Data ``rd_data``: ``valid``, ``ready``, ``data[DATA_W]``, ``last``, ``tag[8]``, ``err``
    (the AXI response of the burst that carried this beat was SLVERR or DECERR; every beat is
    still delivered). The data is packed (byte 0 of the request at byte 0 of the first beat) and
    returns in the client's request order.
    Clients 0, 1, 3 and 4 request only from 64-byte aligned addresses (the queues' segments
    and the contexts are aligned): the engine reads them from the beat boundary without
    realignment (``OMR_DMA_RD_ALIGNED``).

DMA write client ``j`` (``wr``): context cache (write-back, 0), responder (scatter, 1), completion
unit (2), RDMA Read response placement (3, ``OMR_DMA_WR_RDPLACE``)
    Request ``wr_req``: ``valid``, ``ready``, ``addr[48]``, ``len[13]``, ``tag[8]``. A client
    may present the data of a request before the request is accepted.
    Data ``wr_data``: ``valid``, ``ready``, ``data[DATA_W]``, ``last``; packed as for reads; the
    data of requests follows request order.
    Response ``wr_rsp``: ``valid``, ``ready``, ``tag[8]``, ``err``; one per request, after every
    AXI burst of the request has its write response, in request order.

Counter events
    Each unit drives ``evt[8]`` (the RX parser 16): single-cycle pulses at the indices of
    ``omr_defs.vh`` (``OMR_EVT_*``), listed per unit in :doc:`registers`.

Configuration from the register file
    Each unit takes its configuration registers as plain core_clk level inputs named
    ``cfg_<name>``, listed in :doc:`registers`. They change only while the affected function
    is idle, as the register descriptions state.

On-chip state indexed by QPN
----------------------------

The specification's budget: at most 32 on-chip bits per QP in arrays indexed by QPN, for the
whole block (the active-QP state, list links and class); every other per-connection field lives
in the QP context in DRAM, reached through the context cache. What the block holds today, at
enclosure-100g (16,384 QPs):

=========================== ============================================= ============
Unit                        Array                                         Bits per QP
=========================== ============================================= ============
doorbell scheduler          state (eight QPs to a 16-bit word)            2
doorbell scheduler          class-list next pointer                       14
requester ACK handling      none (state in context words 9 and 15)        0
retransmit timer wheel      armed bit (the timer's fields in word 15)     1
retransmit timer wheel      slot-list next pointer                        14
context cache               poison bit (queue descriptors are a pool)     1
=========================== ============================================= ============

The budget is shared out as at most 16 bits per QP for the doorbell scheduler, 15 for the
retransmit timer wheel (its slot-list link, 14, and an armed bit; the timer's fields are in
context word 15, :doc:`units/retx`, "On-chip state per QP") and 1 for the context cache (a QP
whose context was lost by a failed fill or write-back must never be filled from DRAM again until
firmware rewrites it, however many QPs are so marked: :doc:`units/ctx`, "Errors"). The
scheduler holds 16: its 2-bit state and the list link. Neither the SQ producer index nor the service class is held per QP:
both are in the QP context (words 11 and 0), read by the segmenter at each turn's start and
returned with the turn done, and by the scheduler's class lookup when a QP is queued at another
time and its class is not in the scheduler's class cache (256 entries at enclosure-100g, chosen
by the low QPN bits and tagged with the high ones: a cache of recent classes, not one entry per
QP; :doc:`units/sched`, "Class cache"); doorbells and wakes during a turn are kept in a table of the QPs in
their turn (32 entries), not per QPN. In all, at enclosure-100g, 32 bits per QP against the
budget of 32: 16 for the scheduler (262,144 bits: 32,768 of state and 229,376 of links), 15 for
the timer wheel (245,760 bits) and 1 for the context cache's poison RAM (16,384 bits). At
boot-25g (64 QPs, 6-bit links) the same arrays hold 8 bits per QP for the scheduler and 1 for the
context cache. The descriptor cache's cells (256, in sets of four chosen by the
low QPN bits, each way by its owner tag) hold only the active QPs' windows, not one entry per
QP; its cell-choice copies are per cell (256 x 15 flops) and per set (64 rotating ways of 2
bits).

Clock domains and reset
-----------------------

``core_clk`` with ``core_rst`` and ``mac_clk`` with ``mac_rst``, both resets synchronous and
active high. The integrator asserts both resets together for at least 16 cycles of the slower
clock; each may later be asserted alone (the asynchronous FIFOs see the other side's reset through
``omr_sync_reset`` and flush). Units that clear RAM-held state after reset (active-QP bitmap,
multi-queue pointers, cell records, context tags) hold their inputs' ready low until done; the
``STATUS.init_done`` register bit reports when all are done. No crossing other than the two
frame FIFOs and the reset synchronizers exists.
