Responder
=========

The responder (``rtl/resp``, top module ``omr_responder``) serves received request packets
(``rxreq`` from the RX parser) for RDMA Write and Write with immediate: it checks each packet's
PSN against the QP context, places the payload through the DMA scatter write client, acknowledges
with coalescing, sends sequence-error NAKs and RNR NAKs, consumes receive WQEs for Write with
immediate and asks the completion unit for receive CQEs.

======================== ======================================================================
Module                   Function
======================== ======================================================================
``omr_responder``        top: intake and slots, context request path, slot RAMs, output FIFOs
``omr_resp_psn``         processing pipeline P1 to P4: PSN check, next state, decisions
``omr_resp_fwd``         forwarding table of the responder's context words
``omr_resp_timer``       ACK coalescing timer queue
``omr_resp_place``       placement: action queue, DMA write requests and data, discards
======================== ======================================================================

Ports
-----

=================================== =============================================================
Group                               Ports
=================================== =============================================================
clock, reset                        ``clk``, ``rst``
configuration                       ``cfg_ack_coalesce_count[8]``, ``cfg_ack_coalesce_timer[16]``
received request header             ``s_rxreq_hdr_*`` (fields of :doc:`../architecture`)
received request payload            ``s_rxreq_data_valid/ready/data[DATA_W]/last``
context client                      ``m_ctx_req_valid/ready/qpn/write/wmask[16]/wdata[1024]/
                                    tag[8]``, ``s_ctx_rsp_valid/ready/tag/data[1024]``
DMA write client (scatter)          ``m_wr_req_valid/ready/addr[48]/len[13]/tag[8]``,
                                    ``m_wr_data_valid/ready/data[DATA_W]/last``,
                                    ``s_wr_rsp_valid/ready/tag/err``
ACK request (to the TX builder)     ``m_ackq_valid/ready/qpn/psn/msn/synd`` and the destination
                                    bundle ``dmac``, ``dip``, ``vlan_en``, ``vlan_tci``,
                                    ``rqpn``, ``sport``, ``dscp``
receive CQE request                 ``m_rcqe_valid/ready/cqn/qpn/wr_id/byte_len/imm/op/status/
                                    flags/wqe_idx/wait_seq``
drop report (QP state, refusal)     ``m_qps_drop_valid``, ``m_qps_drop_qpn``,
                                    ``m_qps_drop_reason[4]`` (``QP_STATE`` with ``evt[6]``,
                                    ``REFUSED`` with ``evt_ext[0]`` or ``[1]``; to the RX parser's
                                    drop record, one cycle after the event)
events                              ``evt[8]``, ``evt_ext[4]``
=================================== =============================================================

Parameters: ``DATA_W``, ``NUM_QP``, ``QPN_W``, ``SLOTS`` (entries in flight, power of two, 4 to
128; 16), checked at elaboration.

Pipeline
--------

::

   rxreq hdr --+                       ctx response (any order, tag = slot)
               +-> intake --> slot --> ctx read ---> cache ---+
   ACK timer --+    (tail)    header RAM                      v
                                          slot context RAM, ready bit
                                                    |
                              P0 (head slot ready) -+-> RAM read
                              P1  forwarding lookup, state select, same-QP hold
                              P2  PSN distance, class, window, bitmap bit, trailing ones
                              P3  next state, ACK/NAK, action, CQE decisions
                              P4  retire: write-back + table, ACK FIFO, action, CQE FIFO,
                                  timer push
                                    |            |              |
                          ctx write-back    omr_resp_place    m_ackq, m_rcqe
                          (ordered path)    -> m_wr_req/data

Intake and slots
----------------

A received header, or an expired ACK timer entry (which has priority), takes the slot at the
tail of a ring of ``SLOTS`` slots, writes its fields into the slot header RAM and issues the
QP's context read in the same cycle with tag = slot. Reads therefore run up to ``SLOTS``
packets ahead of processing: the RX parser hands out headers ahead of their payloads, so the
context of the next packets is read while the current one is processed, and a context miss
overlaps the processing of earlier packets. Context responses may return out of order across
QPs; each is written into its slot's context RAM entry (the 423 bits of words 0, 1, 2, 5, 10 to
14 the responder uses) and sets the slot's ready bit. ``s_ctx_rsp_ready`` is always high: every
response has its slot waiting.

Processing takes the slots in intake order (the head), so packets are processed in arrival
order: per-QP order is kept, and the payload stream, which follows header order, is consumed in
order. A packet whose context is late (a cache miss) holds the packets behind it; the slots
ahead keep their reads in flight meanwhile.

Context reads and write-backs
-----------------------------

Reads and write-backs share one ordered request path (``omr_skid_buffer``) to the context port;
a write-back goes first, and an intake waits in a cycle with a write-back. Write-backs carry the
responder's own words 10 (``epsn``, ``rmsn``, ``rq_ci``), 12 (``ack_pend``, ``nak_sent``,
``msg_state``, ``refused``, ``recv_off``), 13 and 14 (selective-repeat bitmap), with mask 0x7400;
other words are only read: word 0 (state, retransmission mode, VLAN, MTU code, ``min_rnr``), 1
(peer MAC, source port), 2 (peer IP,
remote QPN, DSCP), 5 (receive CQ), 11 (``rq_pi``).

A read issued early can be older than the write-back of an earlier packet of the same QP.
Rather than wait for a context round trip, the forwarding table (``omr_resp_fwd``) supplies the
newer words:

- Row ``k`` holds the state written back by the entry that last retired from slot ``k``: its
  QPN, the state, and a *stale mask* with a bit for every other slot occupied at that moment --
  exactly the slots whose reads were placed on the ordered path before this write-back.
- A write-back clears every older row of the same QPN, so at most one row holds a QP (checked
  by ``a_match_onehot``).
- When slot ``s`` retires, bit ``s`` is cleared in every row: the slot's next occupant reads
  after these write-backs and gets their data from the cache (a client's read after its own
  write returns the written data).
- P1 of slot ``s`` for QP ``q`` uses the row with ``q`` and stale bit ``s``, if any, else the
  context read. A row is overwritten only by the retire of the next occupant of its slot, which
  comes after every slot that could need the row has retired.

An entry also waits in P1 while P2, P3 or P4 holds an older entry of the same QP, so its lookup
sees that entry's write-back: four cycles per packet on one QP. Entries of different QPs pass
one per cycle.

PSN check
---------

With ``e`` = ``epsn`` and ``d = (psn - e) mod 2^24`` (:doc:`../transport`, PSN arithmetic):

- ``d = 0``, expected. A Write opcode is accepted (placed when it has payload): ``e`` advances
  past it and past every consecutive set bit of the bitmap (the count of trailing ones of the
  128-bit bitmap, a priority encoder; the bitmap shifts by that count plus one; in Go-Back-N the
  bitmap is always zero, so ``e`` advances by one); ``nak_sent`` clears (the episode ends);
  ``rmsn`` counts last and only packets; Write with immediate consumes a receive WQE (below).
- ``d >= 2^23`` (``e - psn`` in 1 .. 2^23), duplicate: not placed (the payload is discarded);
  an ACK with PSN ``e - 1`` is sent at once, so a lost ACK is recovered.
- otherwise out of sequence. Go-Back-N: discarded. Selective repeat: if ``1 <= d <= 128`` and bit
  ``d - 1`` is clear, the packet is placed at its own ``raddr`` and the bit set (PSN wrap inside
  the window is the 24-bit subtraction); beyond 128, or already received, discarded. In both
  modes a sequence-error NAK with PSN ``e`` is sent if ``nak_sent`` is clear, and ``nak_sent`` is
  set: one NAK per episode.

Under selective repeat an out-of-sequence ``WRITE_LAST_IMM`` or ``WRITE_ONLY_IMM`` is not placed
(it is discarded and NAKed like a packet beyond the window): its receive CQE must follow the
whole message's placement, and the bitmap cannot record a pending completion. The requester
resends it after the gap is repaired.

Send and Read request opcodes (not built) are subject to the same PSN classification; an
expected one is refused (below, step 1). Packets for a QP not in the ready-to-send state are
discarded without a response or context change and counted (``evt[6]``, the ``QP_STATE`` drop).

Refused requests
----------------

The checks of :doc:`../transport` (Refused requests) are built as specified there:

- P2 computes, from the slot header, the context's MTU code (word 0) and the responder state
  (``msg_state`` and ``recv_off`` of word 12), all in parallel with the PSN distance: the
  opcode-sequence check against ``msg_state`` (step 2); the MTU checks, with MTU = 128 << code
  (step 3); ``recv_off`` + payload (a 33-bit add) compared with the header's message length, and
  the 2^31 limit (step 4); the remote address check, bits 63:48 (one bit of the slot header,
  reduced at intake) and the carry of address + payload - 1 out of 48 bits (step 5). Steps 2 and
  4 are masked while ``msg_state`` is resynchronizing.
- P3 takes the registered check bits: an expected Write packet failing any of them, or an
  expected Send or Read request (step 1), is refused (``k_inv``): NAK with PSN ``e``, syndrome
  0x62 when only step 5 fails, else 0x61; ``ack_pend`` cleared; ``nak_sent`` and ``refused``
  set; ``msg_state`` and ``recv_off`` unchanged; no action is placed (the payload is discarded),
  no receive WQE consumed, no CQE. Refusal comes before the RNR check: an invalid Write with
  immediate is refused, not RNR-NAKed.
- An out-of-sequence packet failing step 3 or 5, or arriving while ``refused`` is set, is not
  placed under selective repeat and gives no sequence-error NAK while ``refused`` is set.
- An accepted packet clears ``refused`` and updates the open message: a filled selective-repeat
  gap (``e`` moved by more than one) sets resynchronizing; otherwise a first packet opens a Write
  message with ``recv_off`` = payload, a middle packet adds its payload, a last or only packet
  closes it (``recv_off`` 0).
- Each refusal pulses ``evt[4]`` (NAK sent, when the NAK leaves on ``m_ackq``), ``evt_ext[0]``
  (invalid request) or ``evt_ext[1]`` (remote access error) at retire, and one cycle later
  reports the QP on ``m_qps_drop_*`` with reason ``REFUSED`` to the RX parser's drop record.

Acknowledgement and coalescing
------------------------------

An accepted packet increments ``ack_pend`` (saturating at 255). An ACK with PSN ``e - 1`` (after
the update) and ``msn = rmsn`` is sent, and ``ack_pend`` cleared, when the packet has the
ack-request bit, when ``ack_pend`` reaches ``cfg_ack_coalesce_count`` (0 means 1), or when the
packet filled a selective-repeat gap (``e`` moved by more than one: the requester is waiting for
exactly this acknowledgement). NAKs and RNR NAKs also clear ``ack_pend``: they acknowledge the
packets before their PSN.

Timer: when a packet makes ``ack_pend`` nonzero without an ACK and ``cfg_ack_coalesce_timer`` is
nonzero, the QP is pushed into the timer queue (``omr_resp_timer``, 32 entries) with the current
cycle count. All QPs share the timer value, so the queue is in deadline order and only its head
is compared. An expired head enters the intake like a packet: its context is read and, if the QP
is ready-to-send and ``ack_pend`` is still nonzero, an ACK with PSN ``e - 1`` is sent and
``ack_pend`` cleared; otherwise nothing happens (an ACK went out meanwhile). If the timer queue is
full, the packet is acknowledged at once instead. An expired head stays offered until taken (the
16-bit elapsed time cannot hide it by wrapping). ``cfg_ack_coalesce_timer`` changed from 0 to
nonzero does not arm timers for packets already pending.

The ACK request carries the destination bundle from the context: ``dmac`` (word 1), ``dip``,
``rqpn``, ``dscp`` (word 2), ``vlan_en``, ``vlan_tci`` (word 0) and ``sport`` (word 1, or
0xC000 | ``qpn[13:0]`` when zero). Syndromes: ACK 0x00, sequence-error NAK 0x60, invalid request
0x61, RNR NAK 0x20 | ``min_rnr`` (word 0).

An ACK is handed to ``m_ackq`` after the write request of every packet it covers has entered the
responder's in-order write queue (the action queue of ``omr_resp_place``), from which requests
are issued to the DMA engine in order behind all earlier writes: the meaning of an ACK in
:doc:`../transport`.

Write with immediate
--------------------

An expected ``WRITE_LAST_IMM`` or ``WRITE_ONLY_IMM`` needs a receive WQE: if ``rq_ci == rq_pi``
(word 11, from the RQ doorbell) there is none, and an RNR NAK with PSN ``e`` is sent; the packet
is not placed and ``e`` does not advance (the requester retries it). Otherwise the packet is
placed, ``rq_ci`` advances by one segment, and a receive CQE request goes to the completion
unit: ``cqn`` = receive CQ (word 5), ``qpn``, ``wr_id`` 0, ``byte_len`` = the message length of
the packet header, ``imm``, ``op`` 10 (``RECV_WRITE_IMM``), ``status`` success, ``flags`` 0x03
(immediate valid, receive side), ``wqe_idx`` = the ``rq_ci`` consumed, ``wait_seq`` = the count
of scatter write requests up to and including this packet's (the completion unit writes the CQE
once ``scatter_done_seq`` reaches it, so after every payload write of the message).

Known gap: the receive WQE is not read, so ``wr_id`` is 0 and the WQE is assumed to be one
segment (``nseg`` = 1); firmware maps ``wqe_idx`` to its work request
(:doc:`../data_structures`, CQE).

Placement
---------

P4 queues one action per packet with payload, in packet order (8-entry queue): place (``raddr``,
``payload_len``: each packet carries its own address, so out-of-order packets are placed without
state) or discard. ``omr_resp_place`` starts an action when the previous one has taken its last
beat (in the same cycle): a place action queues its write request (tag = request count modulo
256, the count the DMA engine reports in ``scatter_done_seq``) and passes the payload beats to
``m_wr_data`` through a register slice; a discard action accepts and drops the beats. The data of
a request may be presented before the request is accepted; the DMA engine takes them
independently. Write responses are accepted at once; an error response pulses ``evt[7]`` (moving
the QP to the error state is not built). The key and translation unit is not built: ``raddr``
is used as a DRAM address and ``key`` is not checked (:doc:`../data_structures`, key table).

Events
------

====== ===================================================================================
Bit    Event (single-cycle pulse; counter index ``64 + bit``)
====== ===================================================================================
0      packet accepted in order (expected Write opcode, placed or empty)
1      duplicate packet
2      out-of-sequence packet (placed under selective repeat or discarded)
3      ACK sent (``m_ackq`` transfer with kind 000)
4      NAK sent (sequence error or invalid request, kind 011)
5      RNR NAK sent (kind 001)
6      packet dropped: QP not in the ready-to-send state (``QP_STATE``)
7      scatter write response with an error
====== ===================================================================================

``evt_ext`` (counter index ``100 + bit``): bit 0 request refused with NAK invalid request, bit 1
request refused with NAK remote access error, bits 2 and 3 zero.

Latency and throughput
----------------------

Header accepted to ACK request valid: 1 (request slice) + the context latency (request valid
to response valid) + 1 (slot RAM read, P0) + 4 (P1 to P4) + 1 (ACK FIFO) = context latency + 7
cycles. Throughput: a packet per cycle in processing for different
QPs; the context port carries a read and a write-back per packet, so a stream of packets on
different QPs sustains one packet per 2 cycles, and one QP one packet per 4 cycles (the P1 hold).
A development simulation of the responder alone with a fixed 8-cycle context model measured 2.0
cycles per 64-byte packet across 256 QPs and 4.0 on one QP; with the RX parser, 31 to 33 cycles
from the last RX beat to the ACK request. The top-level tests are the reference measurements of
the targets (a packet every 5 cycles; 60 cycles from the last RX beat to the ACK's first TX
beat).

Storage
-------

- Slot header RAM ``SLOTS`` x (160 + ``QPN_W``) bits (174 at enclosure-100g), slot context RAM
  ``SLOTS`` x 423 bits
  (``omr_ram_1r1w``).
- Forwarding table: ``SLOTS`` rows of QPN, 236 state bits and a ``SLOTS``-bit stale mask (flops;
  4.3 K bits at 16 slots).
- Timer queue 32 x (``QPN_W`` + 16) bits; ACK FIFO 4 x 213 bits; CQE FIFO 4 x 126 bits; action
  queue 8 x 62 bits.

What was run
------------

For the refused requests: the top-level runs ``top/write_basic``, ``top/write_random``,
``top/write_imm``, ``top/write_reset``, ``top/rx_malformed`` (both configurations),
``top/lat_ack_enc`` and ``top/tput_64b_256qp_enc`` pass with them built; a private
directed simulation (outside the repository) sent each refusal of :doc:`../transport` to the
responder alone at boot-25g sizes and saw the specified NAK, no write request, and the refusal
events and drop reports. ``unit/responder`` (all six runs) passes: each QP's context carries the MTU
code of its traffic (its timer phase changes the MTU of every QP between messages and writes the
code into the context), every packet of a message carries the message's whole length, and its
``refused`` phase sends directed refusals of steps 2 to 5 (opcode sequence with no message open and
with one open, payload over the MTU, a first packet short of one MTU, message length against the
payload, above 2^31 and against the bytes received, address bits 63:48 and past 2^48) on Go-Back-N
and selective-repeat QPs of both MTUs, with the NAK (PSN, syndrome, MSN) and no placement expected
from its model, the expected PSN and the open message (``msg_state``, ``refused``, ``recv_off``)
compared with the context, and an out-of-sequence packet while ``refused`` is set discarded without
a NAK. The refusal events (``evt_ext``) and the drop reports to the RX parser are not connected in
that testbench and are not checked there. The top-level tests of each refusal are not written yet.

Not built, simplified or open
-----------------------------

- Send (placement into receive WQE buffers) and Read requests (the 256-entry read-request
  table, read responses): answered with NAK invalid request.
- The receive WQE is not read for Write with immediate (``wr_id`` 0, one segment assumed).
- No key check. The address of a Write packet is not compared with the previous packet's of its
  message (:doc:`../transport`, Refused requests); the Send offset check of that section is not
  reachable, as every Send opcode is refused at step 1.
- After a refusal the responder's own QP stays in the ready-to-send state (the QP error path is
  not built).
- Remote access and operational errors, and AXI write errors, do not move the QP to the error
  state (an event only).
- Selective repeat: out-of-sequence packets that complete a message with immediate are not
  placed; ``rmsn`` counts last packets when they are placed, also out of order.
- A context miss holds later packets of other QPs (processing is in arrival order, as the
  payload stream is).
