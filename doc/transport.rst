Transport
=========

Omaha-RNIC carries a proprietary reliable-connection protocol in UDP over IPv4 over Ethernet II,
with an optional 802.1Q tag. It is not RoCE and claims no interoperability. The constants below
are defined once in ``rtl/include/omr_defs.vh``.

Frame layout
------------

The MAC client interface carries frames from the destination MAC address to the end of the
CRC-32 trailer. The MAC adds the preamble, start delimiter and its own Ethernet FCS on transmit,
and checks and strips the FCS on receive (a bad FCS sets the ``tuser`` error flag on the last
beat). On the stream, byte 0 of the frame is ``tdata[7:0]`` of the first beat, byte ``k`` of a
beat is ``tdata[8k+7:8k]``; ``tkeep`` is all ones except on the last beat, where it is a run of
ones from bit 0.

======== ======= =================================================================
Offset   Bytes   Field
======== ======= =================================================================
0        6       destination MAC (QP context word 1)
6        6       source MAC (register ``SRC_MAC``)
12       2       EtherType 0x0800, or 0x8100 followed by the tag control information
                 (QP context ``vlan_tci``) and EtherType 0x0800 at offset 16
14 (18)  20      IPv4 header: version 4, IHL 5, DSCP from the context, ECN 0, total
                 length, identification 0, flags DF (0x4000), TTL 64, protocol 17,
                 header checksum, source IP (register ``SRC_IP``), destination IP
                 (context word 2). No options.
34 (38)  8       UDP: source port (context ``sport``, or 0xC000 OR QPN[13:0] when 0),
                 destination port (register ``UDP_PORT``, reset 0x4D52), length
                 (8 + 32 + payload + 4), checksum over the IPv4 pseudo header, the UDP
                 header and the UDP payload (a computed 0 is sent as 0xFFFF)
42 (46)  32      transport header, below
74 (78)  0-4096  payload
...      4       CRC-32 trailer
======== ======= =================================================================

All multi-byte header fields are big-endian on the wire. The largest frame is
78 + 4096 + 4 = 4178 bytes.

Transport header
----------------

====== ====== ==============================================================================
Offset Bytes  Field
====== ====== ==============================================================================
0      1      opcode (table below)
1      3      PSN, 24 bits
4      1      flags: bit 7 ack request, bit 6 solicited event, bits 5:0 zero
5      3      destination QPN (24 bits; values at or above the configuration's QP count are
              dropped)
8      1      ACK/NAK syndrome (ACK opcode only, zero otherwise)
9      3      MSN: message sequence number (requester: sequence of the message this packet
              belongs to; ACK: responder's count of completed messages)
12     8      remote address: for Write, the address where *this packet's* payload goes
              (message start plus the packet's offset), so every packet can be placed
              without state; for Send, the packet's byte offset within the message; for a
              Read request, the start address; for a Read response, the offset
20     4      remote key (Write, Read request), zero otherwise
24     4      message length in bytes (every packet of a Write, Send or Read)
28     4      immediate data (last and only packets of the "with immediate" opcodes)
====== ====== ==============================================================================

Opcodes
-------

==== ========================== ==== ==========================
Code Opcode                     Code Opcode
==== ========================== ==== ==========================
0x00 WRITE_FIRST                0x0A SEND_LAST
0x01 WRITE_MIDDLE               0x0B SEND_LAST_IMM
0x02 WRITE_LAST                 0x0C SEND_ONLY
0x03 WRITE_LAST_IMM             0x0D SEND_ONLY_IMM
0x04 WRITE_ONLY                 0x10 READ_REQ
0x05 WRITE_ONLY_IMM             0x11 READ_RESP_FIRST
0x08 SEND_FIRST                 0x12 READ_RESP_MIDDLE
0x09 SEND_MIDDLE                0x13 READ_RESP_LAST
                                0x14 READ_RESP_ONLY
                                0x18 ACK (ACK or NAK, by syndrome)
==== ========================== ==== ==========================

Any other opcode is dropped with reason ``OPCODE``. First and middle packets carry exactly one
MTU of payload; last and only packets carry 0 to MTU bytes (the segmenter sends a message of at
most one MTU as one only packet; a zero-length Write is one WRITE_ONLY packet with no payload).
The responder refuses packets that break these rules (Refused requests, below).

Syndrome: bits 7:5 give the kind, bits 4:0 a value.

======== ===================================================================================
Kind     Meaning
======== ===================================================================================
0b000    ACK: every request packet up to and including the PSN is received and placed
0b001    RNR NAK: the packet at PSN needs a receive WQE and none is posted (or the responder
         has no free receive-WQE slot); value = RNR timer code, the QP's ``min_rnr``
         (retry after 10 us x 2^(code/4) rounded, table in :doc:`data_structures`);
         packets before PSN are acknowledged; it starts a NAK episode (below)
0b011    NAK, value 0 PSN sequence error (PSN is the expected PSN), 1 invalid request,
         2 remote access error, 3 remote operational error; packets before PSN are
         acknowledged; codes 1-3 move the requester's QP to the error state
======== ===================================================================================

CRC-32 trailer
--------------

The trailer is the CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, reflected input and output,
initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF; the value of ``zlib.crc32``) over the transport
header and the payload, in wire order. It is sent least significant byte first (like the
Ethernet FCS). It is part of the UDP payload and so covered by the UDP checksum. The MAC's FCS is
separate and covers the whole frame including the trailer.

PSN arithmetic
--------------

PSNs are 24-bit and wrap. ``a`` is before ``b`` when ``(b - a) mod 2^24`` is in 1 ..
2^23 - 1. The requester keeps at most 2^23 - 1 packets outstanding (in practice the window
below). The responder classifies a packet against its expected PSN ``e``:

- ``psn == e``: expected; placed, ``e`` advances.
- ``(e - psn) mod 2^24`` in 1 .. 2^23: duplicate; not placed again; acknowledged at once (an ACK
  with PSN ``e - 1``) so that a lost ACK is recovered.
- otherwise: out of sequence (a gap). Go-Back-N: discarded, and one sequence-error NAK with PSN
  ``e`` is sent per episode (the episode ends when ``e`` is received). Selective repeat: if
  ``(psn - e) mod 2^24`` is in 1 .. 128 the packet is placed and bit ``psn - e - 1`` of the
  128-bit bitmap is set; a sequence-error NAK with PSN ``e`` asks for the missing packet once per
  episode; when ``e`` arrives, ``e`` advances past it and past every consecutive set bit
  (the bitmap shifts). Beyond 128 the packet is discarded.

Selective repeat or Go-Back-N is chosen per QP (context ``retx_mode``); the responder and the
requester of a connection use the same mode.

Acknowledgement
---------------

An ACK with PSN ``p`` means every request packet up to and including ``p`` has been received
and its payload write has been issued in order behind all earlier writes of the QP. Data
placement order in memory is not otherwise guaranteed (selective repeat places out of order); a
receive CQE is written only after the payload writes of its message have their write responses.

ACK coalescing: the responder sends an ACK for the newest in-order PSN when a packet with the
ack-request bit arrives, when ``ACK_COALESCE.count`` packets have arrived since the last ACK, or
when ``ACK_COALESCE.timer`` core_clk cycles have passed since an unacknowledged packet arrived.
The requester sets the ack-request bit on the last packet of each message and on every
``ACK_REQ_INTERVAL``-th packet. Set ``ACK_REQ_INTERVAL``, or the peer's ``ACK_COALESCE`` timer,
whenever ``psn_window`` is not above the peer's ``ACK_COALESCE`` count: otherwise a message
longer than the window waits at each window edge for a retransmit timeout.

ACKs and read responses never wait behind request data: the TX frame builder arbitrates at frame
boundaries with ACKs first, read responses second, requests last, and keeps request payloads in
a separate part of its packet buffer; the RX parser queues ACK/response frames separately from
request frames.

RDMA Read
---------

The responder side is the read-request table (:doc:`units/rdrsp`); the requester side is the
segmenter's Read request, the requester ACK handling's response checks and the Read response
placement unit (:doc:`units/rdq`), specified in "RDMA Read, requester" below.

Request. A Read WQE sends one ``READ_REQ`` packet per message: no payload, PSN ``p``, the
remote start address (48 bits used), the remote key, the message length ``L`` (0 to 2^31
bytes) and the requester's MSN; the ack-request bit is ignored by the responder. A replay
inside the Read sends a shorter ``READ_REQ`` (below).

Response count. ``n = 1`` when ``L = 0``, else ``n = ceil(L / MTU)``, with the MTU of the QP
context (both ends of a connection use the same MTU code). The Read occupies the PSNs ``p`` to
``p + n - 1``: the requester's next request after it has PSN ``p + n``, and the ACK handling
counts the Read's span as ``n`` PSNs.

Responder, accepted Read (a ``READ_REQ`` at ``e`` that passes the checks of Refused requests,
below, with room in the read-request table):

- ``e`` advances by ``n`` (``e := e + n mod 2^24``), ``rmsn`` increments by one, ``nak_sent``
  and the refused flag clear, the open message stays none; ``ack_pend`` is unchanged and no ACK
  is requested for the Read itself: its response acknowledges it. Under selective repeat the
  bitmap shifts by ``n`` (cleared when ``n >= 128``); packets placed out of order after a Read
  that was still missing are not absorbed into ``e`` (Not built and known weak, below).
- The Read is recorded in the read-request table: QPN, ``p``, ``n``, start address, ``L``, the
  MSN to send (``rmsn`` after the increment), the MTU code and the destination bundle.
- Response packets ``i = 0 .. n - 1`` carry PSN ``p + i`` and the opcode ``READ_RESP_ONLY``
  when ``n = 1``, else ``READ_RESP_FIRST`` (``i = 0``), ``READ_RESP_MIDDLE``, ``READ_RESP_LAST``
  (``i = n - 1``). Packet ``i`` carries bytes ``i x MTU`` up to ``min(L, (i + 1) x MTU)`` of the
  data at the start address (first and middle packets exactly one MTU; a zero-length Read is one
  ``READ_RESP_ONLY`` with no payload). Header fields: remote address = the packet's byte offset
  ``i x MTU``, length = ``L``, MSN as recorded, key 0, immediate 0, flags 0, syndrome 0.
- The responder hands response packets to the TX frame builder in PSN order, Read by Read in the
  order of the table's send queue (below); a restart (duplicate Read) is the only case where a
  PSN goes backwards.
- Writes before the Read. A QP's requests are executed in PSN order, so a Read returns the data
  of every Write and Send of its QP before it. AXI4 orders a read after a write to the same
  address only once the write's response has come, and the memory may make a write visible only
  at its response. So no gather read of a Read's response is issued before every scatter write
  of the request packets the responder processed before the ``READ_REQ`` (of its QP and, as the
  simple bound, of every other QP) has its write response: the read-request table records with
  the Read the responder placement's count of actions taken at that moment, and the entry being
  sent hands out nothing until the placement has turned those actions into requests and the
  scatter write responses (the DMA engine's ``scatter_done_seq``) have reached the request count
  then (:doc:`units/rdrsp`, Read ordering). A duplicate Read queued again waits likewise for the
  writes before the duplicate. The wait is bounded by the write latency of the packets before
  the Read; it holds the read responses queued behind it, which would wait for the same writes.

Read responses and ACKs. The TX frame builder sends ACKs before read responses, so an ACK with a
PSN at or past ``p`` can reach the requester before the Read's response packets. The requester's
rules are in "RDMA Read, requester" below.

Table full. A Read at ``e`` that passes the checks when the read-request table has no room is
answered with an RNR NAK (kind 0b001, value ``min_rnr`` of the context, PSN ``e``), exactly like a
missing receive WQE: nothing is recorded, ``e`` and ``rmsn`` stay, ``ack_pend`` clears,
``nak_sent`` is set (the out-of-sequence packets behind it are discarded without a further NAK
until a packet at ``e`` is accepted), and the requester retries after the RNR timer. The table has no room when any of the next
``RRT_MARGIN`` (6) entries in ring order is still queued or being sent (the margin covers the Reads
between the responder's decision and the table write); the responder never waits for the table.

Duplicate Read. A ``READ_REQ`` with PSN ``q`` before ``e`` (PSN arithmetic) is not acknowledged;
it is handed to the read-request table, which looks for an entry of the QP whose range ``p`` to
``p + n - 1`` holds ``q``:

- Found, response already sent (the entry is idle): the entry is queued again at the tail of
  the send queue and sends packets ``q`` to ``p + n - 1`` in order.
- Found, response queued and not started: it starts at ``min(start, q)``.
- Found, response being sent, ``m`` the next packet not yet handed to the TX frame builder: if
  ``q >= m`` nothing changes (packet ``q`` is still to come, in order); if ``q < m`` the
  response restarts at ``q`` at a packet boundary, after the packet being handed out (at most
  one more): the packets from ``q`` to the last one handed out are sent again, after their
  first copies, then the rest once. So every packet from ``q`` to the end is sent after the
  duplicate arrived, none is lost, and each pass is in PSN order.
- The duplicate's own address and length fields are not used: the table's are (the packet at
  ``q`` has offset ``(q - p) x MTU``).
- Not found (the entry was reused by a later Read, ``q`` was never the PSN range of an accepted
  Read, or the entry is among the next ``RRT_MARGIN`` entries in ring order and about to be
  reused, or the entry was a Read of the QP's earlier life): no response; the read-request table
  counts it (event). The requester's retransmit timer and retry limit cover it.
- A QP created again has no entry of its earlier life: firmware's write of context word 0 with a
  state other than ready-to-send (the reset write that starts a re-creation, or the error state)
  ends every entry of the QP, stops its response being sent at the next packet boundary and
  drops it from the send queue (:doc:`units/rdrsp`, QP notice); a Read the responder decided
  from the QP's context before that write and had not yet handed to the table is ended on its
  way or never handed over when the write is the reset write (:doc:`units/resp`, Packets of a
  QP's earlier life).

Ordering in the table. Entries are allocated in ring order and never freed early: an entry whose
response has been sent stays available to duplicates until the ring comes back to it. The send
queue holds the entries to send, one at a time, in the order they were queued: a new Read's
response follows every response queued before it, of any QP; a duplicate whose entry is idle
is queued behind them, so a QP's replayed Read may be answered after the response of a later
Read of the same QP (the requester discards that one as beyond its expected response PSN and
replays the later Read in turn, as Go-Back-N does).

RDMA Read, requester
--------------------

Units: the segmenter sends the request (:doc:`units/seg`), the requester ACK handling checks
every response against the QP context and decides (:doc:`units/ack`), the Read response
placement unit writes the payload into local memory (:doc:`units/rdq`). Terms: a Read WQE with
first PSN ``p``, length ``L``, remote address ``raddr``; ``MTU`` is ``128 << mtu`` of context
word 0 clamped to 256 .. ``MAX_MTU`` (as the segmenter clamps it); ``n = max(1, ceil(L / MTU))``
is its response count and PSN span. PSN comparisons are those of PSN arithmetic (above).

Request. One ``READ_REQ`` per Read WQE: opcode 0x10, PSN ``p``, flags: ack request 1 (the
message's last packet; the responder ignores it), solicited: the WQE's flag bit 1 (the
responder ignores it); remote address ``raddr``, remote key ``rkey``, length ``L``, MSN the
WQE's SSN, immediate 0, no payload. The requester's next
packet has PSN ``p + n``; the send window (``SEND_WINDOW.psn_window``) counts the ``n`` PSNs.

Read fence. After a ``READ_REQ`` the segmenter sends nothing more on the QP (its turn ends)
until that Read WQE is released (step 4 below), or a Go-Back-N replay (which rewinds to or
before the Read, the newest outstanding WQE, and sends the Read again) or the error flush passes
the fence; a selective-repeat replay while the fence is set is such a rewind (Retransmission,
below). The Read is always the newest outstanding WQE of its QP, so every ACK or NAK the
requester receives while its responses are outstanding has a boundary at or before its last
PSN, and at most one Read per QP is outstanding. WQEs before the Read may still be
outstanding. Other QPs are not affected. (Pipelining Reads behind each other, or Writes behind
a Read, needs the acknowledged request PSN of an ACK that overtook the Read's responses to be
kept in the context beside ``una_psn``; the context has no 24 bits left for it.)

Acknowledgement position. Context word 9's ``una_psn`` is the oldest unacknowledged PSN, with
one more rule: it never passes a PSN of a Read whose response packet at that PSN has not been
accepted. So while the Read is outstanding and its earlier WQEs are acknowledged, ``una_psn``
is its *expected response PSN* ``e``: ``p`` before any of its responses is accepted, ``p + i``
after responses ``0 .. i - 1``. No other per-QP state is kept for a Read.

ACKs and NAKs. An ACK or NAK acknowledges the request packets before its boundary (Acknowledgement,
above), but the release stops at an outstanding Read WQE (it is released only by step 4 below)
and ``una_psn`` moves at most to that Read's ``e``. The NAK decisions (sequence, RNR, invalid
request, remote access, remote operational) are unchanged for NAKs of Read PSNs: a remote
access NAK (0x62) of a ``READ_REQ`` moves the QP to the error state with status 4, and the flush
completes the Read with that status (its first error CQE).

Response packets (``READ_RESP_FIRST/MIDDLE/LAST/ONLY``, opcodes 0x11 to 0x14) with PSN ``q``, of a
QP in ready-to-send (a QP in any other state: dropped as ``QP_STATE``, as for ACKs), are
processed one at a time per QP, in arrival order:

1. Release: ``q`` acknowledges every request packet before ``q``: the WQEs before it are
   released in order as for an ACK with boundary ``q`` (capped at ``next_psn``), up to the
   outstanding Read WQE (never past it); ``una_psn`` moves as for that ACK.
2. Expected PSN: ``S`` is the oldest WQE not released after step 1, if any, with first PSN
   ``w``. When ``S`` is a Read (span ``n``, length ``L``): ``e = una_psn`` if ``una_psn`` is at
   or after ``w``, else ``e = w``. Otherwise ``e = una_psn``.
3. Classify ``q``, in this order:

   - ``q`` before ``e``: duplicate (of an accepted or completed response); dropped, reason
     ``DUP``.
   - no ``S``, ``S`` not a Read, or ``q`` at or after the context's ``next_psn``: dropped,
     reason ``UNEXPECTED``.
   - ``q`` after ``e``: implied NAK (the responses ``e .. q - 1`` were lost): dropped, reason
     ``IMPLIED_NAK``; ``una_psn := e``. One lost response is one recovery episode: every
     response in flight behind it is an implied NAK, but only one of them decides a replay. The
     implied NAK *opens an episode* when no replay has been decided since ``una_psn`` last moved
     (``retry_cnt`` is 0, counting this response's own move of ``una_psn`` to ``e``), or when
     ``q = e + 1``: then the decision of a sequence-error NAK with PSN ``e`` follows (retry
     count + 1; past ``retry_limit`` the QP error with status 6; else ``replay_seq`` + 1,
     ``retx_count`` + 1, timer re-arm, wake with kick), in both retransmission modes (responses
     are never placed out of order). Otherwise it decides nothing: the replay already decided in
     the episode starts at the same ``una_psn = e`` and resends the lost response. The response
     at ``e + 1`` arrives once in each pass of the Read's responses (the first pass, and each
     pass the responder sends again from ``e`` for a replay), and in a pass that delivers ``e``
     it is accepted, not an implied NAK. So an implied NAK at ``e + 1`` with ``retry_cnt`` above
     0 comes from a pass that lost ``e`` after a replay from ``e`` was decided: in the common
     case the replay's own pass, which lost its first response; it opens the next episode (one
     more replay, counted against ``retry_limit``) instead of leaving the Read to the
     retransmit timer. (When the replay was decided by a NAK or a timeout before the first
     pass's ``e + 1`` arrived, that response costs one replay more, a duplicate Read the
     responder answers again.) A pass that loses both ``e`` and ``e + 1`` after the episode's
     replay is left to the timer.
     The episode ends when a response at ``e`` is accepted (``una_psn`` moves, ``retry_cnt``
     clears). ``nak_count`` is not incremented (no NAK was received).
   - ``q == e``: position ``i = q - w``. The packet must have the opcode ``READ_RESP_ONLY`` when
     ``n = 1``, else ``READ_RESP_FIRST`` for ``i = 0``, ``READ_RESP_LAST`` for ``i = n - 1`` and
     ``READ_RESP_MIDDLE`` between, and a payload of exactly ``min(MTU, L - i x MTU)`` bytes (0
     when ``L = 0``); otherwise it is dropped, reason ``MALFORMED``, and nothing else changes
     (the retransmit timer recovers). A packet that passes is *accepted*: ``una_psn := q + 1``
     (progress: timer re-armed, wake, as for an advancing ACK), and its payload is written to
     byte offset ``i x MTU`` of the Read's local buffer: SGEs 0 .. ``nsge`` - 1 of the WQE in
     order, zero-length SGEs skipped; a packet may span SGEs.

   A drop changes nothing but what step 1 released (its ``una_psn`` and WQE releases are
   written) and, for an implied NAK, the decision stated. The header's MSN, remote address
   (offset) and length fields are not checked: placement follows the PSN. A dropped packet's
   payload is discarded. Every drop is recorded as one pulse of the placement unit's counter
   event of its reason (``DUP``, ``UNEXPECTED``, ``MALFORMED``, ``IMPLIED_NAK``, ``QP_STATE``;
   :doc:`units/rdq`, Events); a ``QP_STATE`` drop is also reported to the RX parser's drop record
   like an ACK's.
4. Completion: when the Read's last response (``i = n - 1``) has been accepted and every
   placement write of all its responses has its write response without error, the Read WQE is
   released: ``sq_done`` and ``una_wqe_psn`` pass it, ``msn_done`` + 1, and, if it is signaled,
   a send CQE with ``wr_id`` of the WQE, ``byte_len = L``, ``imm`` 0, opcode 4 (READ), status 0,
   flags 0, ``wqe_idx`` the WQE's SQ index. The WQEs after it are released after it, in SQ
   order, so its CQE precedes theirs. A zero-length Read completes when its one
   ``READ_RESP_ONLY`` is accepted.
5. Placement errors: a placement write answered with SLVERR or DECERR, or an error on the
   placement unit's WQE read, moves the QP to the error state with status 8 (local DMA error);
   the Read is not released by step 4; the error flush completes it (status 8, the first flushed
   WQE) and the WQEs after it (status 3). Payloads of later responses of that QP are still
   consumed; nothing reports success after the error.

Replay inside a Read. A Go-Back-N replay (sequence NAK, timeout, RNR wait over, implied NAK)
from ``una_psn = p + k`` with ``0 < k < n`` sends the ``READ_REQ`` for the rest of the Read:
PSN ``p + k``, remote address ``raddr + k x MTU``, length ``L - k x MTU``, key, MSN (the WQE's
SSN) and flags as the original, span ``n - k``; then the WQEs after it as usual. ``k = 0`` sends
the whole Read again. The responder finds the original Read in its read-request table (the
PSN ``p + k`` is before its ``e``: a duplicate Read, above) and sends responses ``p + k`` on with
the original's offsets and length, which the requester places by PSN. A selective-repeat replay
of a Read PSN sends the same shortened ``READ_REQ`` (its one packet of the turn).

Ordering of responses and payload. The placement unit takes the response payloads in their
arrival order (the RX parser's response queue is one stream), so a response waiting for its
check or its Read's WQE read (once per Read: the placement keeps the Read's SGE list and walk
position in a Read record, :doc:`units/rdq`) holds the payloads of the responses behind it, of
every QP; the
placement writes of one QP are issued in PSN order and their write responses return in issue
order.

Retransmission
--------------

Each QP has a retransmit timer (``timeout`` code in the context, in 1,024-slot timer-wheel ticks)
armed while packets are outstanding and re-armed on progress, and a retry limit. The requester
ACK handling decides a replay on a sequence-error NAK, on a timeout and at the end of an RNR
wait (:doc:`units/ack`); the segmenter's next turn of the QP replays from the oldest
unacknowledged PSN ``una_psn`` (:doc:`units/seg`, "Replay"):

- Go-Back-N: it resends every packet from ``una_psn`` on (a rewind).
- Selective repeat: the responder has placed the packets after a missing one, so the replay
  resends only the packet at ``una_psn`` (the NAKed packet, or the oldest on timeout). It rewinds
  as Go-Back-N instead where the responder has discarded the packets after that one:

  - after an RNR NAK (the QP's RNR NAK count, word 15, is not 0: no progress since one): the
    responder discards every packet behind the packet it answered with the RNR NAK (NAK episodes,
    below), so the replay at the end of the RNR wait resends them all;
  - when the WQE that holds ``una_psn`` (the one at ``sq_done``) is a Send or a Send with
    immediate: out of sequence the responder discards every Send packet (Send and receive WQEs,
    below), so the packets after the missing one were discarded too;
  - while the Read fence is set (RDMA Read, requester): a Read is outstanding behind ``una_psn``,
    and the responder accepts a ``READ_REQ`` only at its expected PSN (RDMA Read), so after a
    loss it discarded the Read's request; the rewind sends the Read again, and nothing after it.

  So the packets the responder discarded are resent right after the RNR wait or the NAK, not one
  per retransmit timeout. A missing Write packet followed by Send packets of later WQEs: its
  one-packet replay fills the gap, and the Send packets discarded behind it are resent by the
  next replay (a sequence NAK, or the timeout), whose ``una_psn`` then lies in a Send: a rewind.
  A Write with immediate takes the one-packet replay: of its packets only the last one (with the
  immediate) is discarded out of sequence, and it is resent by the next replay, whose
  ``una_psn`` is then that packet. Resent packets the responder had placed are duplicates,
  acknowledged and not placed again.

Replay re-fetches the WQE and re-gathers the payload. An RNR NAK waits the RNR timer and retries
up to the RNR retry limit. Exhausted retries move the QP to the error state; its WQEs are flushed
with error CQEs.

Checks on receive
-----------------

The RX parser checks every frame in this order; the first failing check gives the reason, and
the frame is dropped with the reason of ``OMR_DROP_*`` (code in parentheses):

1. ``tuser`` error flag on any beat (``MAC_ERR``, 1).
2. Frame longer than the largest frame of the configuration, 78 + ``MAX_MTU`` + 4 bytes
   (``TOO_LONG``, 13).
3. Frame that ends before the end of its headers (``LENGTH``, 5): shorter than 74 bytes, or
   shorter than 78 bytes when its bytes 12 and 13 are 0x8100. This is decided on the frame's
   own length alone, before any header field is looked at, so a frame of 1 to 73 bytes (77
   tagged) fails ``LENGTH`` whatever its bytes and whatever frames came before it.
4. EtherType: 0x0800, or 0x8100 followed by 0x0800 (``ETHERTYPE``, 2).
5. IPv4 header (``IP_HDR``, 3): version 4 and IHL 5 (no options); MF flag clear and fragment
   offset 0; protocol 17; destination address equal to ``SRC_IP``.
6. IPv4 header checksum (``IP_CSUM``, 4).
7. Lengths (``LENGTH``, 5): IPv4 total length at least 64, frame length equal to 14 (18 tagged)
   plus the total length, UDP length equal to the total length minus 20. They must match
   exactly: Ethernet padding is never needed, as a frame that passed step 3 is at least 74
   bytes long. A UDP payload longer than 32 + ``MAX_MTU`` + 4 bytes fails ``TOO_LONG``.
8. UDP destination port equal to ``UDP_PORT`` (``UDP_PORT``, 6).
9. UDP checksum; 0 means not computed and is accepted (``UDP_CSUM``, 7).
10. CRC-32 trailer (``CRC``, 8).
11. Opcode in the opcode table (``OPCODE``, 9).
12. Destination QPN below the configuration's QP count (``QPN``, 10).
13. Room in the store-and-forward buffer and its queue (``BUF_FULL``, 12), checked last, so a
    frame that would be dropped anyway is reported with its real fault.

Every drop increments its reason's counter event, the drop total (``RX_DROP_TOTAL``) and
updates the last-drop record (``RX_DROP_LAST``: reason and the destination QPN field, or 0
when the frame failed one of steps 1 to 5; a frame dropped as ``DISABLED``: its QPN field when
it would pass steps 1 to 5, else 0).

Fields that are not checked and never cause a drop: the IPv4 TTL (0 included), DSCP and ECN
bits (any value; an ECN mark is neither acted on nor counted), identification, the DF flag and
the reserved flag bit of the IPv4 header; the source MAC and IP addresses and the UDP source
port; the reserved bits 5:0 of the transport header's flags byte and the syndrome byte of
request opcodes (both sent as zero, ignored on receive so that a later revision can use them).

Stream faults the MAC client interface forbids are not checked as such: a beat counts its
bytes up to its highest kept byte and a byte not kept reads as zero, so a ``tkeep`` hole
changes the frame's content, which the checksums and the CRC-32 trailer then judge (the frame
is dropped with their reason unless the bytes not kept were zero); a missing ``tlast`` joins two
frames into one, which fails ``LENGTH`` (step 7); ``tuser`` on any beat fails step 1.

Frames received while ``CTRL.enable`` is 0 (sampled at the frame's first beat) are not written
to the buffer and are dropped with reason ``DISABLED`` (14), counted and recorded like every
other drop (counter index 96; the other reasons' indices are in the RX parser's unit document).

A frame cut by a reset: when the MAC-side reset (``mac_rst``) is asserted while a frame is being
received, what arrived of it is dropped as ``MAC_ERR``, one drop (the MAC starts a new frame
after its reset); a frame whose first beats arrive while the RX crossing still recovers from a
reset of either side loses its remaining beats and is dropped as ``MAC_ERR``, one drop. A
core-side reset restarts the parser, its counters and its record; frames inside the block at
that moment are lost without a count.

The QP state (ready-to-send) is checked by the responder and by the requester ACK handling,
which report such drops to the RX parser's record under the reason ``QP_STATE`` (11).
Requests that the responder refuses are recorded under ``REFUSED`` (15), below.

Refused requests
----------------

The responder refuses a request packet that a reliable-connection responder must not serve. It
checks each packet of a QP in the ready-to-send state after the PSN classification (PSN
arithmetic, above), in this order; the first failing check decides the NAK:

==== ================================================================== =====================
Step Refused when                                                       NAK (syndrome)
==== ================================================================== =====================
1    Opcode not served: any other than the Write, Send and Read request invalid request 0x61
     opcodes
2    Opcode sequence against the QP's open message (below): a middle    invalid request 0x61
     or last packet with no message open; a first or only packet or a
     Read request while a message is open; a Write packet while a Send
     message is open or a Send packet while a Write message is open
3    Payload longer than the QP's MTU (128 << ``mtu`` code of context   invalid request 0x61
     word 0), any opcode; a first or middle packet whose payload is not
     exactly one MTU; a Read request with a payload
4    Message length (the header's ``length`` field ``L``, bytes ``r``   invalid request 0x61
     already received of the open message, 0 when none is open): ``L``
     above 2^31; a first or middle packet with ``r`` + MTU above ``L``;
     a last packet with ``r`` + payload not equal to ``L``; an only
     packet with a payload not equal to ``L``; for Send, an offset (the
     remote address field) not equal to ``r``; a Send packet failing
     its checks against the receive WQE (Send and receive WQEs, in
     every message state)
5    Remote address (Write packet with payload; Read request with       remote access error
     ``L`` > 0): bits 63:48 of the remote address not zero, or the       0x62
     address plus the payload length (``L`` for a Read) beyond 2^48
     (the block's address space is 48 bits; until the key unit checks
     bounds this is the only address check)
==== ================================================================== =====================

Steps 2 to 5 apply to packets at the expected PSN ``e``. A duplicate is not checked (it is not
placed; it is acknowledged as a duplicate). An out-of-sequence packet is checked against steps
3 (payload longer than the MTU; a first or middle packet not exactly one MTU) and 5 only, as
the others need the message state at its PSN: under selective repeat a packet that fails them
is not placed and its bitmap bit stays clear, exactly like a packet beyond the window; it is
refused when it is resent and arrives at ``e``.

A refused packet:

- places nothing: its payload is discarded, no receive WQE is consumed, no CQE is requested;
- is answered with a NAK of the table's syndrome with PSN ``e`` (the refused packet's PSN) and
  MSN ``rmsn``; the NAK acknowledges the packets before ``e`` (``ack_pend`` clears);
- leaves ``e``, ``rmsn`` and the open message (its state and ``r``) unchanged, and sets the
  QP's refused flag. While it is set, out-of-sequence packets of the QP are discarded in
  both retransmission modes (nothing is placed under selective repeat) and cause no
  sequence-error NAK; duplicates are acknowledged as usual. The flag clears when a packet at
  ``e`` is accepted;
- pulses the responder's ``NAK sent`` event (counter index 68) and its refusal event (counter
  index 100 for invalid request, 101 for remote access error), and updates the RX parser's
  last-drop record with reason ``REFUSED`` (15) and the QPN, counted in ``RX_DROP_TOTAL`` and
  in the RX parser's refusal event (counter index 97).

Both NAKs move the requester's QP to the error state. The responder's own QP stays in the
ready-to-send state.
Recovery is by firmware: it re-creates the QP at both ends (reset state, the QP command with the
agreed initial PSNs, then ready-to-send), after which traffic is served from the new ``epsn``
with no message open. Without re-creating the responder's QP, a valid packet at PSN ``e`` (one
that passes the checks against the unchanged open message: the packet the requester meant to
send there, say) is accepted and clears the refused flag.

Open message. Context word 12 holds the responder's view of the message in progress:
``msg_state`` (none, Write open, Send open, resynchronizing) and ``recv_off`` (``r``, payload
bytes of the open message accepted in order). An accepted first packet opens a message of its
kind with ``r`` = MTU, a middle packet adds MTU, a last or only packet closes it (``r`` = 0).
Under selective repeat, when ``e`` moves past packets placed out of order (a gap filled), the
responder has not seen their opcodes in order: the state becomes *resynchronizing*, in which
steps 2 and 4 are not applied, until an accepted first or only packet opens or completes a
message (then tracking resumes), or a last packet closes one (state none). The checks of a Send
packet against its receive WQE (Send and receive WQEs, below) apply in every state, the
resynchronizing one included.

The address of a Write packet (the message start plus the packet's offset) is not compared
with the previous packet's: that would need the 48-bit start address in the context, which
word 12 cannot hold beside the fields above. Each Write packet is placed at its own address.

Send and receive WQEs
---------------------

A Send message is placed into the QP's next receive WQE (:doc:`data_structures`, Receive WQE).
Its first or only packet at the expected PSN ``e`` consumes the WQE at the responder's
``rq_ci``; so does the last or only packet of a Write with immediate (its data goes to its own
remote addresses, the WQE only gives the receive CQE's ``wr_id``). Consuming moves ``rq_ci`` by
the WQE's ``nseg``. The packets of a Send message are placed in order: byte ``o`` of the
message (``o`` is the packet's offset field plus its byte index) goes to the receive buffer's
byte ``o``, the buffer being SGEs 0 to ``nsge`` - 1 in order, zero-length SGEs skipped; a packet
may span SGEs.

Every Send packet at ``e`` is checked against its receive WQE, whatever the open message's
state (resynchronizing included), so that nothing is written outside the receive buffer:

- a first or only packet with an offset other than 0 is refused with NAK invalid request
  (0x61); once its receive WQE is read, a payload or a message length above the buffer's size
  is the length error below;
- a middle or last packet must find a receive WQE bound to the open message, an offset equal to
  the bytes of the message placed so far, and its payload inside the buffer (offset plus
  payload at most the buffer's size); else it is refused with NAK invalid request (0x61), like
  the refusals above (Refused requests, step 4).

The placement walks SGEs 0 to ``nsge`` - 1 only: a packet whose bytes would not fit in the
rest of the buffer is discarded whole (these checks refuse it before, so this does not occur).

- No receive WQE (``rq_ci`` equals ``rq_pi``, context words 10 and 11), or a posted receive
  WQE the responder cannot take yet: no free receive-WQE slot (16 at enclosure-100g, 8 at
  boot-25g, held by open Send messages, messages waiting for their receive CQE and prefetches)
  or no room in the 4-entry receive-WQE fetch queue: RNR NAK with PSN ``e`` and the QP's
  ``min_rnr`` code (context word 0). Nothing is placed and ``e`` does not advance; the requester retries the packet after the
  RNR time.
- A Send whose message length (the header's ``length``, on every packet), or whose first or
  only packet's payload, is above the receive buffer's size: refused at its first or only
  packet with NAK invalid request (0x61), like the refusals above (nothing placed, ``e``
  unchanged, the refused flag set), and the receive WQE is consumed with a receive CQE of
  status 1 (local length error). The requester's QP goes to the
  error state.
- The receive CQE of a message (status 0) is written after every payload write of the message
  has its write response. Out of sequence, Send packets are not placed under selective repeat
  (the position in the receive buffer needs the packets in order); they are discarded and
  NAKed as in Go-Back-N, and resent.

Receive-WQE slots. The responder holds each receive WQE it consumed in one of its slots until
the message's receive CQE is written (or, for a slot that only served a WQE fetch, until it is
released). A slot bound to an open Send message is named in the QP's context (word 12); the
responder also records which QP owns it. While the QP is in the ready-to-send state the
message keeps its slot, however long it waits for its next packet: the requester's
retransmit timer and retry limit, not the responder, decide that a message has failed. The
slot is taken back only when the transport itself has ended the message:

- when its QP no longer names it (firmware created the QP again, which rewrites word 12, or a
  later first packet bound another slot): the slot is released without a CQE;
- when its QP is out of the ready-to-send state (the error state): its receive WQE completes
  with status 3 (WR flush error), byte count 0, and the slot is freed; the context is not
  changed.

The responder checks a slot when its QP's next packet is processed, and when a receive WQE
finds no free slot (the owned slots in turn, one per such RNR NAK). So a slot whose message the
transport ended is not lost, and a Send that found no free slot (RNR NAK) gets RNR NAKs until
a slot frees, then finds it when it is retried.

A receive WQE the responder read in a QP's earlier life (one it fetched ahead of the packet that
would consume it) is never used after the QP is created again: firmware may have rewritten that
ring entry and reused its buffer; the WQE is read again from the ring.

NAK episodes: a sequence-error NAK, a refusal and an RNR NAK each set the QP's ``nak_sent``:
until a packet at ``e`` is accepted, the out-of-sequence packets behind it are discarded without
another NAK (the requester replays from ``e`` anyway).

Scatter write errors. When a payload write of a QP gets SLVERR or DECERR, the responder:

- reports the QP on its QP error output (status 8, local DMA error);
- sends NAK remote operational error (0x63) with PSN ``e`` (as soon as its internal entry for
  the QP is processed, behind the packets already accepted), and from then on drops every packet
  of the QP without a response (counted as ``QP_STATE`` drops), until firmware re-creates the
  QP;
- writes every receive CQE of the QP that was still waiting for its writes' responses, and of
  the QP's packets already taken when the error response arrived, with status 8, and completes
  the receive WQE of a Send message left open with status 8; an error CQE has byte count 0,
  immediate 0 and flags 0x02 (receive side).

This holds for any number of QPs at once: the responder takes every write response as it
arrives (its error handling never holds the count of write responses that CQEs wait for), and
another QP's traffic is served meanwhile.

An ACK for packets of the failed message may already have been sent: an ACK means the writes
were issued in order (Acknowledgement, above), not that they were answered. The NAK then reaches
the requester after that ACK; no success CQE is written by the responder after the error.

Read-response gather errors. When a gather read of a Read response packet gets SLVERR or DECERR,
the TX frame builder (:doc:`units/txb`):

- drops the packet (nothing of it is sent; frame-dropped event);
- reports the QP on its QP error output (status 8, local DMA error): the completion unit moves
  the QP to the error state and writes the asynchronous event ``{4, 8, QPN}``; from then on the
  responder drops every packet of the QP without a response (``QP_STATE``), as after a scatter
  write error, until firmware re-creates the QP;
- sends NAK remote operational error (0x63) with the dropped packet's PSN and the Read's MSN,
  through its ACK path (ahead of the responder's ACK requests), so the requester moves its QP
  to the error state.

Each failed packet gives one report and one NAK. Response packets of the Read already handed to
the TX frame builder are still sent when their gathers succeed; the requester then sees a
response after the missing one (an implied NAK) before or after the NAK.
