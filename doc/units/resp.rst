Responder
=========

The responder (``rtl/resp``, top module ``omr_responder``) serves received request packets
(``rxreq`` from the RX parser) for RDMA Write, Write with immediate, Send and Send with
immediate: it checks each packet's PSN against the QP context, fetches receive WQEs through its
own DMA read client, places the payload through the DMA scatter write client (Writes at their
address, Sends along the receive WQE's SGEs), acknowledges with coalescing, sends
sequence-error, refusal and RNR NAKs, asks the completion unit for receive CQEs after the
message's write responses, and reports scatter write errors as QP errors.

======================== ======================================================================
Module                   Function
======================== ======================================================================
``omr_responder``        top: intake and slots, context request path, slot RAMs, output FIFOs
``omr_resp_psn``         processing pipeline P1 to P4: PSN check, next state, decisions
``omr_resp_fwd``         forwarding table of the responder's context words
``omr_resp_timer``       ACK coalescing timer queue
``omr_resp_place``       placement: action queue, SGE walk of Sends, DMA write requests, data
                         realignment for pieces that start inside a beat, discards
``omr_resp_rwqe``        receive-WQE slots (SGE and control RAMs, per-slot results and message
                         positions), request queue and fetch
``omr_resp_own``         owners of the slots bound to open Send messages, slot checks
``omr_resp_cmpl``        receive CQE records and wait sequences, write responses, scatter-error
                         log, QP error output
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
DMA read client (receive WQE)       ``m_rd_req_valid/ready/addr[48]/len[13]/tag[8]``,
                                    ``s_rd_data_valid/ready/data[DATA_W]/last/tag[8]/err``
                                    (client ``OMR_DMA_RD_RWQE``, 4)
QP error (completion unit)          ``m_qperr_valid/ready/qpn[QPN_W]/status[8]`` (status 8)
ACK request (to the TX builder)     ``m_ackq_valid/ready/qpn/psn/msn/synd`` and the destination
                                    bundle ``dmac``, ``dip``, ``vlan_en``, ``vlan_tci``,
                                    ``rqpn``, ``sport``, ``dscp``
receive CQE request                 ``m_rcqe_valid/ready/cqn/qpn/wr_id/byte_len/imm/op/status/
                                    flags/wqe_idx/wait_seq``
QP notice (from the register file,  ``s_qpcfg_valid`` (one per notice taken on the ``qpcfg``
observed; no ready)                 stream: ``omr_top`` passes ``qpcfg_valid && qpcfg_ready``),
                                    ``s_qpcfg_qpn[QPN_W]``, ``s_qpcfg_state[3]`` (the state
                                    field of the context word 0 written, ``OMR_QPS_*``);
                                    registered at the input (``omr_qp_notice``), no path to an
                                    output; the reset or init state ends the QPN's
                                    work (Packets of a QP's earlier life)
drop report (QP state, refusal)     ``m_qps_drop_valid``, ``m_qps_drop_qpn``,
                                    ``m_qps_drop_reason[4]`` (``QP_STATE`` with ``evt[6]``,
                                    ``REFUSED`` with ``evt_ext[0]`` or ``[1]``; to the RX parser's
                                    drop record, one cycle after the event)
events                              ``evt[8]``, ``evt_ext[4]`` (below)
=================================== =============================================================

Parameters: ``DATA_W``, ``NUM_QP``, ``QPN_W``, ``SLOTS`` (entries in flight, power of two, 4 to
128; 16), ``RWQE_SLOTS`` (receive-WQE slots, power of two, 2 to 16; 16, and 8 at boot-25g in
``omr_top``), ``ERR_LOG_DEPTH`` (scatter-error log entries, at least ``SLOTS`` + 48; 64; below,
Scatter write errors), checked at elaboration. The write records (64) and the ACK FIFO depth
(4) are fixed inside the unit.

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
- A retire without a write-back (a ``QP_STATE`` drop, and every retire of a QP's earlier life:
  below, Packets of a QP's earlier life) clears its own slot's row and its slot's bit in every
  row, and writes or clears no other row.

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

Send packets are classified the same way. Under selective repeat an out-of-sequence Send
packet is not placed (its position in the receive buffer needs the packets before it): it is
discarded and NAKed like a packet beyond the window. Read requests are classified too; an
accepted one and a duplicate are handed to the read-request table (``m_rdreq``,
:doc:`rdrsp`). Packets for a QP not in the ready-to-send state are
discarded without a response or context change and counted (``evt[6]``, the ``QP_STATE`` drop).

Refused requests
----------------

The checks of :doc:`../transport` (Refused requests) are built as specified there:

- P2 computes, from the slot header, the context's MTU code (word 0) and the responder state
  (``msg_state`` and ``recv_off`` of word 12), all in parallel with the PSN distance: the
  opcode-sequence check against ``msg_state`` (step 2); the MTU checks, with MTU = 128 << code
  (step 3); ``recv_off`` + payload (a 33-bit add) compared with the header's message length, and
  the 2^31 limit, for a Send the offset field against ``recv_off`` (step 4); for Write packets,
  the remote address check, bits 63:48 (one bit of the slot header, reduced at intake) and the
  carry of address + payload - 1 out of 48 bits (step 5). Steps 2 and 4 are masked while
  ``msg_state`` is resynchronizing. The checks of a Send packet against its receive WQE
  (:doc:`../transport`, Send and receive WQEs) apply in every state: a Send first or only
  packet with an offset other than 0 is refused; a Send middle or last packet is refused when
  no slot is bound (``rwqe_valid``), when its offset differs from the bound slot's message
  position (bytes of the message's accepted Send packets, a per-slot register of
  ``omr_resp_rwqe`` set by the first packet's action and advanced by each later one at
  retire), or when that position plus its payload (a 38-bit add) is above the slot's buffer
  size. The slot's position and size are read by the slot named in the P2 state (a register
  mux beside the add).
- P3 takes the registered check bits: an expected Write or Send packet failing any of them, an
  expected opcode not served (step 1), or an expected Read request failing its own checks (a
  payload, a message open, a length above 2^31, or the address range: 0x62), is refused
  (``k_inv``): NAK with PSN ``e``, syndrome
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
packets before their PSN. A duplicate's ACK also clears ``ack_pend``.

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

Receive WQEs
------------

A packet at ``e`` that consumes a receive WQE (a Send's first or only packet, a Write with
immediate's last or only packet; :doc:`../transport`, Send and receive WQEs) passes the request
checks first, then, in P3:

- ``rq_ci == rq_pi`` (context words 10 and 11), or no free receive-WQE slot: RNR NAK with PSN
  ``e`` and syndrome 0x20 | ``min_rnr`` (word 0); nothing placed, ``e`` unchanged;
  ``nak_sent`` set, so the RNR NAK starts a NAK episode: the packets behind it are discarded
  without a sequence-error NAK until the retried packet is accepted.
- else P3 takes the WQE at ``rq_ci`` from a prefetch (below) or asks ``omr_resp_rwqe`` for it,
  and waits until its slot is ready (P3 holds; the entries behind it wait, as behind a context
  miss). A request takes the lowest free slot at once and queues (4 entries); the fetches' read
  requests are issued one fetch after another, with up to 4 fetches in flight (the data returns
  in request order): the segments posted from the WQE's index, ``min(5, rq_pi - index)``
  (``rq_pi`` of the context the request was made from; a doorbell follows a whole WQE, so a
  posted WQE never extends past it), from ``rq_base + 64 * (index mod 2^rq_log)`` on DMA read
  client 4, in two requests when the ring wraps inside them: a WQE posted last is read without
  the segments after it, so a one-segment WQE is one 64-byte read. The beats go into the slot's
  rows of the SGE RAM, the control fields (``nsge``, ``nseg``, ``wr_id``) into registers, and
  the lengths of SGEs 0 to ``nsge`` - 1 are added as the beats land. Two cycles after the last
  beat the slot is ready, with ``nseg``, the buffer size and an error flag in per-slot
  registers: an error response on a beat, ``nseg`` 0, above 5 or above the segments read (the
  WQE extends past ``rq_pi``), or ``nsge`` above 16 or above the SGEs of the segments read (2 in
  the first, 4 in each further one), so the SGE walk never reads a row the fetch did not
  write; ``wr_id`` and the RQ index go into the slot's control RAM entry.
- Prefetches, so that the fetch overlaps earlier packets' processing: (a) when the context of
  a packet whose opcode consumes a WQE arrives (ready-to-send, ``rq_ci != rq_pi``), the request
  is registered and, the next cycle, a fetch of the WQE at the context's ``rq_ci`` starts,
  recorded with the packet's intake slot (slot and index, per intake slot; at least three
  cycles before the entry reaches P3); (b) when P3 consumes a WQE and another is posted, the
  WQE at the new ``rq_ci`` is fetched and recorded in a one-entry next-WQE register (QPN,
  index, slot; a newer one releases the older), and has priority over (a); no such fetch is
  made for index 0. P3 uses a prefetch whose index equals the QP's current ``rq_ci`` (the
  context read of a packet can be older than an earlier packet's consumption: then (a) names
  an old index and (b) the right one). A prefetch not used by its packet is released (freed at
  once, or when its fetch is done). Prefetches leave at least one slot free for P3's own
  requests.
- A prefetch serves only the life of its QP in which it was fetched (a QP created again has
  ``rq_ci`` 0 and may have rewritten its ring). Prefetch (a) is used only by its own packet,
  whose context it was fetched from, and released when that packet leaves P3. The next-WQE
  register is judged by every entry of its QP that reaches P3: an entry at another ``rq_ci``,
  or of a QP out of the ready-to-send state, marks it stale, and it is released when the
  release port is free. A QP created again starts at ``rq_ci`` 0, an index the register never
  holds, and its ``rq_ci`` moves only when one of its entries is processed in P3, so the
  first entry of the new life marks the register stale before any consumption of that life
  could reach its index; a fetch still in flight is judged the same way (the register is
  written when the fetch is requested). When a receive WQE finds no free slot, an unused
  next-WQE register is released too, so it never keeps a slot from a packet that needs one,
  also for a QP that errs and receives nothing more.
- Fetches run one after another on one DMA read client, so a needless fetch delays the one a
  packet waits for. A prefetch (a) is therefore not issued when its WQE was already fetched or
  consumed: when the newest consumption (a one-entry register: QPN and ``rq_ci`` after it) is
  of the same QP with another ``rq_ci`` and the context was read before that consumption's
  write-back (a mask of the intake slots whose reads precede it: all slots when the
  consumption is recorded, then each slot as the intake takes it, set while the write-back is
  still to come), when the next-WQE register holds that WQE, or when the last prefetch (a)
  issued (QPN, index and intake slot) was that WQE and its packet has not left P3 yet
  (packets of one QP whose contexts were read before either consumed). So no filter register
  applies to a context read after the life it was set in. The filter is a hint: a packet
  that finds no prefetch fetches its WQE itself.
- With the WQE: a Send whose first or only packet's payload is above the buffer size is a
  length error like the message length below. A read error is answered with NAK remote
  operational error (0x63) and a QP error (``m_qperr_*``, status 8), the QP marked
  (``rsp_err``, below) and the WQE completed with status 8; a Send whose message length
  (header ``length``) is above the buffer size is refused
  with NAK invalid request (0x61, ``refused`` and ``nak_sent`` set, ``e`` unchanged, the refusal
  event and drop report as for the other refusals) and the WQE is consumed with a receive CQE of
  status 1 (local length error); otherwise the packet is accepted and ``rq_ci`` moves by the
  WQE's ``nseg``.

A Send's first packet binds the slot to the open message in word 12 (``rwqe_valid``,
``rwqe_slot``); its middle and last packets use that slot (a Send middle or last packet with no
slot bound is refused, step 4); the last packet clears the binding. A Send only packet and a
Write with immediate use their slot for their CQE only. A slot is freed when its receive CQE
leaves the responder, or by a slot check (below).

Slot checks (``omr_resp_own``, :doc:`../transport`, Send and receive WQEs): a slot bound to an
open Send message is taken back only when the transport has ended the message: the QP was
created again, or is out of the ready-to-send state. A message of a ready-to-send QP keeps its
slot however long it waits for its next packet. For each slot bound to an open Send message
the module keeps the owner QPN (written at the retire of the binding first packet, cleared
when the binding ends: last packet, scatter error, check) and a check request. A check entry
(internal entry kind 2, the slot in its PSN field; after a scatter error entry, before an ACK
timer entry) enters the intake for a slot:

- requested by the P2 entry of the owner QP when its state does not name the slot (the QP was
  created again, or a newer first packet bound another slot), or names it while the QP is out
  of the ready-to-send state (compared over the slots in parallel): the binding is always
  visible to a later entry of the QP at P2, as the bind is written at retire and P1 holds the
  QP's next entry until then;
- under pressure: when P3 found no free slot for a receive WQE (its RNR NAK), the next owned
  slot after the last one checked, round robin.

P3 reads whether the checked slot is owned by the entry's QP (a mux by the slot). If it is and
the state does not name it, it is released: a mark action and a record without CQE, so the
slot is freed only after the writes of every earlier action (an action still queued for the
slot walks its SGEs before a new fetch can overwrite them). If the state names it and the QP is
out of the ready-to-send state, its receive WQE completes with status 3 (WR flush error, byte
count 0, opcode 8) through a mark action, freeing the slot; the context is not written (a QP
out of the ready-to-send state gets no context change). Otherwise nothing changes: a Send that
finds every slot held by live messages gets an RNR NAK each time it is tried, until one of them
completes. A block reset clears the owners with the slots; firmware creates QPs again after it
(words 6 to 15 zero).

Send placement
--------------

P4 queues one action per packet with payload, in packet order (8-entry queue), and a *mark*
action for a packet without payload that has a receive CQE: write (``raddr``, ``payload_len``:
each Write packet carries its own address), send (slot, ``payload_len``, first), discard, mark.
``omr_resp_place`` has a request side and a data side joined by a 4-entry job queue of pieces:

- Request side: a write action queues one request and one job; a discard action one discard
  job; a send action walks the slot's SGEs from the message position (SGE index and offset per
  slot, reset by the message's first packet): read the SGE (address, length), take
  ``min(SGE length - offset, bytes left of the packet)`` bytes (a zero-length SGE is skipped),
  queue a request at ``address + offset`` and a job, move the position; three cycles per piece.
  The request checks (a Send packet against its receive WQE, in every state) keep the walk
  inside SGEs 0 to ``nsge`` - 1; placement bounds it itself as well: it keeps the message's
  bytes per slot and, in the first SGE read of a send action, compares them plus the action's
  length with the slot's buffer size (the sum of SGEs 0 to ``nsge`` - 1); an action that does
  not fit is discarded whole (a discard job: nothing of the packet was consumed yet) and
  counted (``evt_ext[2]``). Requests are numbered in issue order (tag = count modulo 256, the
  count the DMA engine reports in ``scatter_done_seq``); each request's QPN goes into a write
  record (below, Scatter write errors), and a request waits while the 64 write records are in
  use (the DMA engine answers every write it took, so the wait always ends).
  After the last request of an action with a receive CQE, the request count is pushed as the
  CQE's wait sequence.
- Data side: each job's bytes are packed from byte 0 of its first beat (the DMA write client's
  rule). A piece that starts inside a payload beat (the second piece of a packet spanning SGEs)
  is built from the held rest of that beat and the next beat (two byte shifters); a piece that
  starts at a beat boundary passes through, so a Write packet or a one-piece Send packet moves
  at one beat per cycle. A discard job consumes the packet's beats up to ``last``. The data side
  is the common cell ``omr_place_align``, shared with the Read response placement.

Receive CQEs and write responses
--------------------------------

P4 pushes a CQE record (CQ from word 5, QPN, byte count, immediate, opcode, status, flags, slot,
and the scatter-error mark of its entry) into a 4-entry queue (flops, each entry with its mark);
``omr_resp_cmpl`` pairs it with the wait sequence of its action and takes it when the
responder's own count of write responses has reached that sequence, so every write of the
message is answered. The slot's ``wr_id`` and RQ index are read from the control RAM, and the
request leaves on ``m_rcqe_*`` the next cycle: ``op`` 8 RECV (Send), 9 RECV_IMM (Send with
immediate) or 10 RECV_WRITE_IMM, ``flags`` receive side and, when successful with an immediate,
immediate valid, ``wqe_idx`` the RQ index, ``byte_len`` the message length, ``wait_seq`` the
sequence (the completion unit also waits for ``scatter_done_seq``). A record marked by a scatter
error, or with an error status, leaves as an error CQE, set in the output stage: status 8 (or
its own error status), ``byte_len`` 0, ``imm`` 0, ``flags`` 0x02. A record of a slot check
without CQE only releases its slot.

Scatter write errors
--------------------

Write responses are taken every cycle (``s_wr_rsp_ready`` is high) and counted. The DMA engine
answers a client's writes in request order (:doc:`dma`, write path), so a write's record is
found by the low 6 bits of its tag: 64 write records in flops, each the request's QPN and an
earlier-life bit (below, Packets of a QP's earlier life), written when placement issues the
request and freed by its response. A request waits for a free record (a registered room flag,
one short of full); at most ``MAX_WR_OUT`` + 4 writes (32 + 4 at enclosure-100g) are between
the responder and the write response, so the records do not limit throughput. Nothing on this
path waits: the count that receive CQE records wait
for never stops, so no scatter error, however many QPs fail at once, holds the DMA engine's
write responses, its write requests or the records. An error response (SLVERR or DECERR) of
QP ``q``:

- marks every receive CQE record of ``q`` waiting in the record queue (a compare of the four
  entries' QPNs; also a record entering in that cycle);
- marks every entry of ``q`` in a slot (a compare of the slots' QPNs, kept in flops beside the
  header RAM; also an entry taken in that cycle), so the records those entries make at retire
  carry the mark;
- enters the error log (``ERR_LOG_DEPTH`` entries of a QPN and an earlier-life bit, in flops),
  unless ``q`` is the log's newest entry and no QP notice of ``q`` has ended that entry. The
  log's head is the internal entry offered to the intake, ahead of slot checks,
  ACK timer entries and headers; the intake takes no header while the log holds an entry, so
  every later packet of ``q`` follows its internal entry.

Log depth: the errors of one placement action are consecutive write responses, so the newest
entry compare keeps at most one entry per action; while the log holds an entry no header is
taken, so the actions whose writes can still fail are those taken before: at most ``SLOTS``
entries in the slots, 8 in the action queue, and the writes already issued (the request slice,
the DMA engine's request register and its 32 write records at enclosure-100g, the response
stage): ``SLOTS`` + 48 = 64 covers them, so the log never fills.

Processing the internal entry, P3 (if the QP has no ``rsp_err`` yet and is ready-to-send or
already in the error state; a QP created again meanwhile, in reset or init, is left alone, and
an entry whose log entry a QP notice ended retires with no output: below, Packets of a QP's
earlier life)
sends NAK remote operational error with PSN ``e``, sets ``rsp_err`` in word 12, completes a
receive WQE bound to an open Send with status 8, and at retire reports the QP on ``m_qperr_*``
(status 8, one report register shared with the receive-WQE fetch errors). The condition does
not read the state the report itself changes (the completion unit sets the error state in
answer to it). A QP with ``rsp_err`` is served like a QP out of the ready-to-send state: its
packets are discarded without a response and counted as ``QP_STATE`` drops, so no ACK and no
success CQE follow the internal entry. An ACK sent before the internal entry (its writes issued
but not yet answered) is not recalled (:doc:`../transport`, Send and receive WQEs).

Packets of a QP's earlier life
------------------------------

A QP created again shares nothing with its earlier life (:doc:`../transport`, RDMA Read,
"Duplicate Read"; :doc:`../data_structures`, QP context: firmware creates a QP again by writing
word 0 with the reset state, the whole line while the QP is in the reset state, then word 0
with the ready-to-send state). A packet whose context read the context cache took before
firmware's write of word 0 is processed with the earlier life's context, and may retire after
firmware has written the new life's line (a Send waiting in P3 for its receive-WQE fetch, for
one): its write-back of words 10 and 12 to 14 would overwrite the new life's ``epsn``,
``rq_ci`` and responder state, its Read would reach the read-request table, which has ended the
QP's entries (:doc:`rdrsp`, QP notice), its QP error report would put the new life in the
error state, its ACK or NAK would reach the peer at an earlier-life PSN (which the peer's new
life may use again), its placement would write into the earlier life's buffers and its receive
CQE would complete an earlier-life WQE on the CQ. Work the responder queued before the notice
(placement actions, ACK requests, CQE records, writes in flight, scatter-error log entries)
has the same effects. The responder observes the same QP notice (:doc:`../architecture`, "QP
notice") and ends all of it:

- Notice register: a notice whose ``state`` is reset or init taken in
  cycle ``T`` is registered (valid and QPN); another notice is not. It is *served* in
  ``T + 1``, once, and the register takes the next notice.
- Per slot, in flops beside the scatter-error marks: the slot's QPN (the copy written at intake,
  shared with the scatter-error compare) and an *earlier-life* bit. In ``T + 1`` the notice's
  QPN is compared with the QPN of every occupied slot; a match sets the slot's bit. Taking the
  slot at intake writes the bit: set when the intake in ``T + 1`` is of the notice's QPN (its
  read follows the word 0 write), or when the intake is a scatter-error internal entry whose log
  entry a notice ended (below); else clear.
- A *marked retire* is the retire (P4) of a slot whose bit is set, or of the QPN served in that
  cycle (the bit is only set at the end of ``T + 1``, so the retiring entry's QPN is compared
  with the notice register directly). A marked retire:

  - hands no Read request, new or duplicate, to the read-request table (no ``m_rdreq`` push);
  - makes no context write-back: the write-back valid is the retire's write flag gated by the
    slot's bit (a 16-to-1 selection of flops by the registered P4 slot) and the QPN compare of
    two registers, and an intake may take the cycle;
  - leaves the forwarding table's rows of its QPN alone: it writes no row and clears no older
    row of its QPN. Like every retire without a write-back, it clears its own slot's row and its
    slot's stale bit in every row;
  - reports no QP error on ``m_qperr_*`` (a scatter-error internal entry, a receive-WQE read
    error): the completion unit would set the error state of the QPN's new life and flush its
    send queue;
  - sends no ACK or NAK (nothing enters the ACK FIFO) and pushes no ACK timer entry;
  - places nothing: its write or send action enters the action queue as a discard, which
    consumes the packet's payload beats and issues no write request (a mark action stays a
    mark, so a receive CQE record keeps its wait sequence);
  - writes no receive CQE: its record enters the record queue without the CQE bit, so it only
    releases its receive-WQE slot, after the writes of every earlier action (a Send only packet,
    a Write with immediate, a Send last packet, an error or flush completion);
  - is counted as a ``QP_STATE`` drop (``evt[6]`` and the drop report to the RX parser's drop
    record, reason ``QP_STATE``) instead of its own PSN and refusal events (``evt[0]`` to
    ``evt[2]``, ``evt_ext[0]``, ``evt_ext[1]``): this is the record of what it kept back (its
    Read, write-back, QP error, ACK or NAK, placement and CQE).

  The retire condition is unchanged: a marked retire waits for ``m_rdreq_ready``, for room on
  the ordered request path, the ACK FIFO, the action and record queues, the timer queue and
  the QP error register as the same retire unmarked would (no notice input reaches the
  retire condition or any output combinationally).
  The receive-WQE prefetch filter's pending write-back of the newest consumption ends at the
  retire that would have made it, marked or not (the filter is a hint).

Work queued before the notice. The retire of an entry of the earlier life that retired by
``T`` queued its outputs; each queue keeps a copy of every entry's QPN and an earlier-life bit
in flops beside it (same push and pop), set in ``T + 1`` by the compare with the notice:

- Action queue (8 entries, ``omr_resp_place``): the head is also compared with the notice
  register directly, so no action of the QPN starts after ``T``. An ended write or send action
  that has not started is placed as a discard (its beats consumed, no request), a mark action
  pushes its wait sequence as before; ``evt_ext[3]``. A send action whose SGE walk began
  before the notice finishes its pieces (at most one per SGE of the packet; the data side
  needs each piece's job): their requests carry the earlier-life bit into their write records.
- ACK FIFO (4 entries): an ended request at the head is popped without being offered
  (``evt_ext[3]``); one already offered on ``m_ackq`` (valid raised in an earlier cycle)
  stays until the TX frame builder takes it (:doc:`../architecture`, valid stays high until
  accepted).
- CQE record queue (4 entries, ``omr_resp_cmpl``): an ended record (marked, or of the QPN of
  the notice served in the cycle it is taken) leaves without CQE and releases its slot as a
  record without CQE does (``evt_ext[3]``). A CQE request already in the output register
  (``m_rcqe_valid`` raised) goes out.
- Write records (64, ``omr_resp_cmpl``): a request's record takes the bit at the request (a
  piece of an ended send action, or a request in ``T + 1`` of the QPN) or from the notice
  while the write is in flight, and the response stage compares the notice register once more.
  A write already requested completes and its response is drained as usual (counted, so the
  CQE wait sequences and ``scatter_done_seq`` move on); an error response of a marked record
  is counted (``evt[7]``) and goes no further: it marks no slot and no record, and enters no
  log entry. So an earlier life's failed write, answered after firmware created the QP again,
  neither NAKs nor moves the new life to the error state.
- Scatter-error log (``ERR_LOG_DEPTH`` entries): a log entry of the QPN (its write failed before
  the notice) gets the bit; the newest entry no longer absorbs later errors of its QPN once
  ended (an error of the new life takes its own entry). The intake gives the bit to the
  internal entry's slot, so that entry's retire is marked: no NAK 0x63, no ``rsp_err``
  write-back, no QP error report, no error CQE; it is counted as a ``QP_STATE`` drop.

``evt_ext[3]`` pulses once per cycle in which an action, an ACK request or a CQE record is
ended (ends in one cycle count once).

Which slots are marked. Let the context cache accept firmware's word 0 write (not
ready-to-send) in ``A``. The register file raises the notice in the cycle after the acceptance
(:doc:`regs`), so ``T > A``. A context read made before the write was issued at an intake
before ``T``; its slot is occupied in ``T + 1`` unless it retired by ``T``. The slots marked in
``T + 1`` are the slots of the QPN occupied then: those whose reads the cache took before ``A``
(the earlier life) and those taken up to ``T`` whose reads it took after ``A``. A read taken
after ``A`` returns the written word 0, not ready-to-send; word 0 is never forwarded (the
forwarding table holds words 10 and 12 to 14), so its packet is a ``QP_STATE`` drop, which makes
no write-back, hands no Read over and reports no QP error: marking it changes nothing. (When
firmware wrote the error state rather than the reset state, a scatter-error internal entry
among them is served from the error state, and being marked it writes no ``rsp_err`` and makes
no report: the QP is in the error state already.) A slot of the QPN taken in ``T + 1`` is
marked at its intake, one taken later is not; the reads of both follow the write and return
the written state (a packet of the QP is then dropped as ``QP_STATE`` until firmware writes
word 0 ready-to-send).

Why no write-back of the earlier life reaches the new life. An entry whose read returned the
earlier life's context and that writes back:

- retires in ``T + 1``: the direct compare; later: its bit, set in ``T + 1`` and kept until the
  slot is taken again. Neither writes back.
- retires by ``T``: its write-back entered the ordered request path by ``T``. Firmware's next
  command for the QP (the whole-line write) follows the notice: the command engine finishes a
  command only after its ``qpcfg`` transfer, and firmware then writes the staging window and
  the command register (:doc:`regs`, QP command engine), while the write-back waits at the
  context port only for its round-robin grant and a reorder-buffer credit. It therefore takes
  effect before the whole line, which writes every word. The whole-line write is a word 0 write
  in the reset state too: its own notice marks every slot of the QPN still occupied; an
  earlier-life entry among them was marked by the first already, the others read the reset
  state.

An entry whose read returned the reset state makes no write-back (a ``QP_STATE`` drop; a
scatter-error internal entry leaves a QP in reset alone). After firmware's ready-to-send write
the QP's packets read the new life's line.

Why no packet of the new life takes an earlier life's words from the forwarding table. Slot
``s`` takes row ``k`` only while stale bit ``s`` of the row is set: the bit is set when the row
is written, for the slots occupied then (their reads are on the ordered path before that
write-back), and cleared when that occupant of ``s`` retires. So a row serves only entries
that were in their slots when it was written.

- A row written by an unmarked retire of the earlier life (by ``T``) serves entries that were
  in their slots by ``T``: entries of the earlier life, all marked if they retire after ``T``
  (their outputs take the row's earlier-life words, consistent with their own reads), and
  entries whose reads returned the reset state, ``QP_STATE`` drops whatever words the row gives
  them. Entries of the new life (intakes after firmware's ready-to-send write, so after ``T``)
  are not among them.
- A marked retire writes no row, so no slot ever takes its words. It clears no older row of its
  QPN either: such a row serves only the entries in their slots when it was written (above).
  At most one row holds a QPN still: only a write-back adds a row, and it clears the others of
  its QPN (``a_match_onehot``).
- A slot taken after ``T`` holds no stale bit of any row written before its intake. The rows of
  the QPN written after its intake are those of unmarked retires of the QPN, which are packets
  whose reads were made after ``A``: ``QP_STATE`` drops (no row) until the ready-to-send write,
  and packets of the new life after it.

What remains of a packet of the earlier life processed after firmware's write: the PSN check
and its decision against the earlier life's state (without output), its receive-WQE slot use,
and the ACK timer entry it may have pushed before the notice. These do not reach the new life:

- A receive-WQE slot bound by a marked Send first packet is recorded in ``omr_resp_own`` (owner
  QPN) although no word 12 names it: the first entry of the QPN at P2 whose state does not name
  the slot (the new life's ``rwqe_valid`` is 0) requests its check, which releases it, and so
  does a check under pressure. A slot used by a Send only packet or a Write with immediate is
  freed when its record (without CQE) leaves.
- The next-WQE register, if a marked consumption wrote it, holds an index of the earlier life
  and is marked stale by the first entry of the new life at P3 (Receive WQEs, above).
- An ACK timer entry pushed before the notice reads the context when it expires and sends an
  ACK only when the new life's ``ack_pend`` is nonzero (then of the new life's own packets).

A Read kept from the table is covered by the requester's retransmit timer and retry limit, as
for a duplicate the table does not find.

Hazards:

- Notice served in ``T + 1`` against an intake in ``T + 1`` into slot ``s``: the intake writes
  the slot's QPN and its bit (set when the QPNs match); the compare skips ``s`` (not occupied
  in ``T + 1``).
- Against a retire of slot ``s`` in ``T + 1``: the slot is occupied and its bit is set at the
  end of ``T + 1``, after the retire; the retire is marked by the direct compare of its QPN.
  The slot is then free and its bit is cleared when it is taken again.
- A slot marked while its entry waits in P4 (for ``m_rdreq_ready``, the request path, the QP
  error register or another output): the retire reads the bit in the cycle it happens, so a
  slot marked at any time up to its retire is covered.
- A marked retire and an intake in one cycle: no write-back holds the intake, which takes the
  request path; the new slot is in no row's stale mask, and the retire writes no row.
- Against a queue entry pushed in ``T + 1`` (action, ACK request, CQE record, write record):
  it comes from a retire in ``T + 1``, which is marked by the direct compare, so it carries
  nothing of the earlier life (a write record pushed in ``T + 1`` of the QPN takes the bit);
  against a pop in ``T + 1``: the action queue's head, the CQE record taken and the write
  response read are compared with the notice register directly.
- An error response of a write of the QPN in ``T + 1`` (response stage): compared directly, so
  it marks nothing and enters no log entry.
- Two notices in ``T`` and ``T + 1``: each is registered and served in its own cycle.
- Residual: a write-back of an earlier-life entry that retired by ``T`` and that the context
  port holds (all reorder-buffer credits in use) for longer than firmware takes from the notice
  to its next command of the QP takes effect after that command. It cannot be ended in the
  unit: by ``T + 1`` the write-back was placed on the ordered request path, whose output
  register offers it to the context port with valid raised, and a request once offered stays,
  unchanged, until accepted (:doc:`../architecture`, handshakes); a write-back still in the
  path's second register in ``T + 1`` waits behind a request already offered, so ending it
  would not end the one offered. Only a unit that orders firmware's command after the
  responder's offered requests (the context cache, or the QP command engine) can close it. Not
  reached by a test.
- Residual: an ACK request or CQE request already offered (valid raised) when the notice is
  served goes out, for the same handshake reason.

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
6      packet dropped: QP not in the ready-to-send state, or a retire of a QP's earlier
       life (``QP_STATE``; Packets of a QP's earlier life)
7      scatter write response with an error
====== ===================================================================================

``evt_ext`` (counter index ``100 + bit``): bit 0 request refused with NAK invalid request, bit 1
request refused with NAK remote access error, bit 2 a Send packet discarded by placement's
receive-buffer bound (the request checks refuse such packets first), bit 3 queued work of a QP's
earlier life ended by a QP notice after its retire: a placement action, an ACK request or a
receive CQE record (one pulse per cycle with an end; it reaches the counters as index 103, as
the other bits do).

Latency and throughput
----------------------

Header accepted to ACK request valid: 1 (request slice) + the context latency (request valid
to response valid) + 1 (slot RAM read, P0) + 4 (P1 to P4) + 1 (ACK FIFO) = context latency + 7
cycles. A packet that consumes a receive WQE adds, in P3, the part of its fetch that
its prefetch did not cover (a whole fetch: about 3 cycles to the read request, the DMA read
latency, the beats of its segments, 2 cycles; its CQE also waits for its writes' responses).
At boot-25g the read client's reorder-buffer share is 512 bytes, so a fetch of five segments
(320 bytes) fits it and is issued at once (as two 256-byte-bounded bursts back to back when it
crosses a 256-byte boundary). Throughput: a packet per
cycle in processing for different QPs; the context port carries a read and a write-back per
packet, so a stream of packets on different QPs sustains one packet per 2 cycles, and one QP
one packet per 4 cycles (the P1 hold).
A development simulation of the responder alone with a fixed 8-cycle context model measured 2.0
cycles per 64-byte packet across 256 QPs and 4.0 on one QP; with the RX parser, 31 to 33 cycles
from the last RX beat to the ACK request. The top-level tests are the reference measurements of
the targets (a packet every 5 cycles; 60 cycles from the last RX beat to the ACK's first TX
beat).

Storage
-------

- Slot header RAM ``SLOTS`` x (160 + ``QPN_W``) bits (174 at enclosure-100g), slot context RAM
  ``SLOTS`` x 481 bits (``omr_ram_1r1w``).
- Forwarding table: ``SLOTS`` rows of QPN, 242 state bits and a ``SLOTS``-bit stale mask (flops;
  4.4 K bits at 16 slots).
- Receive-WQE slots (``omr_ram_1r1w``): SGE RAM ``RWQE_SLOTS`` x 8 rows x 512 bits at
  enclosure-100g (16 slots, 64 Kbit), ``RWQE_SLOTS`` x 32 rows x 128 bits at boot-25g (8 slots,
  20 of the 32 rows used, 32 Kbit); control RAM ``RWQE_SLOTS`` x 80 bits (wr_id, RQ index).
  Send positions in flops: ``RWQE_SLOTS`` x 37 bits.
- Write records 64 x (``QPN_W`` + 2) flops (QPN, earlier-life and valid bits); scatter-error
  log ``ERR_LOG_DEPTH`` x (``QPN_W`` + 2) flops; slot QPNs, scatter-error marks and
  earlier-life bits ``SLOTS`` x (``QPN_W`` + 2) flops; notice register ``QPN_W`` + 1 flops;
  side copies of the action queue (8 x (``QPN_W`` + 2)) and ACK FIFO (4 x (``QPN_W`` + 2))
  and an earlier-life bit per CQE record (4), flops.
- Slot owners ``RWQE_SLOTS`` x (``QPN_W`` + 2) flops; message positions ``RWQE_SLOTS`` x 32
  (``omr_resp_rwqe``) and ``RWQE_SLOTS`` x 33 (placement) flops.
- Prefetch request register and its filter (flops): request (slot, QPN, ring base and size,
  ``rq_ci``, ``rq_pi``: 120 bits at enclosure-100g), newest consumption (QPN and index, and a
  ``SLOTS``-bit mask of the intake slots read before its write-back) and last prefetch (QPN,
  index and intake slot).
- Timer queue 32 x (``QPN_W`` + 16) bits; ACK FIFO 4 x 213 bits; CQE record queue 4 x
  (112 + ``QPN_W``) flops; wait sequences 8 x 16; action queue 8 x (118 + ``QPN_W``) bits; job
  queue 4 x 15 bits.

What was run
------------

Runs of this branch (the testbench of the main line unless said otherwise):

- The RTL as described here (a QP notice ends the QPN's slots, queued actions, ACK requests,
  CQE records, write records and scatter-error log entries; the write records in place of the
  tag map): ``make lint`` and ``make elab`` clean; ``unit/responder``, all six runs: pass (its
  bench ties the notice input to 0); top level, boot-25g: ``resp_recreate_serr_boot`` (an
  earlier life's SLVERR write response at cycle 3,579, after the re-creation ended at 3,109:
  the QP stays ready-to-send with ``rsp_err`` 0, no NAK, the new life's Write acknowledged at
  PSN 0x001000), ``resp_recreate_psn_boot``, ``resp_recreate_rwqe_boot``,
  ``resp_recreate_wb_boot``, ``read_recreate_boot``, ``read_recreate_wrap_boot``,
  ``read_recreate_old_boot``, ``read_recreate_live_boot``, ``read_recreate_stop_boot``,
  ``read_recreate_race_boot``, ``read_recreate_race_fifo_boot``,
  ``read_recreate_race_early_boot``, ``resp_err_cqe_boot``, ``write_random_boot``,
  ``write_basic_boot``, ``write_imm_boot``, ``write_loss_boot``, ``write_dup_reorder_boot``,
  ``write_reset_core_b_boot``, ``write_reset_cut_core_a_boot``, ``send_basic_boot``,
  ``send_random_boot``, ``send_rnr_boot``, ``send_sr_resync_boot``, ``sr_rnr_resend_boot``,
  ``rwqe_slot_leak_boot``, ``park_recreate_a_boot``, ``park_recreate_b_boot``,
  ``read_resp_boot``, ``rdsmoke_mix_boot``; enclosure-100g: ``resp_serr_multi_enc``,
  ``resp_serr_multi_mix_enc``, ``resp_recreate_rwqe_enc``, ``resp_recreate_wb_enc``,
  ``read_recreate_enc``, ``read_recreate_race_enc``, ``read_recreate_race_fifo_enc``,
  ``write_random_enc``, ``write_reset_core_a_enc``, ``send_random_enc``, ``read_resp_enc``,
  ``rwqe_slot_live_enc``, ``lat_ack_enc`` (56.32 cycles against at most 60),
  ``tput_64b_256qp_enc`` (4.14 cycles per packet against at most 5): pass, with the bound
  checker's assertions of a marked retire (``a_life_no_ack``, ``a_life_no_place``,
  ``a_life_no_cqe``, ``a_life_counted``) and of the write records (``a_wr_records``) on. No
  test checks that a marked retire's ACK, placement or CQE, or a queued action, ACK request or
  CQE record of the QPN, is ended: the top-level tests of a QP created again check the new
  life's context and first answer only. ``make synth`` of the unit alone at boot-25g
  (``SYN_NUM_CORES=1 syn/synth_units.sh 1 <build>/syn resp``): 119,179 cells, 20,538
  flip-flops, 19 macros, 19,503 um\ :sup:`2`; worst setup slack on core_clk +114.0 ps (from
  ``m_qperr_ready`` into ``u_psn/m_lk_slot``); combinational input-to-output paths -488.2 ps
  (``m_qperr_ready`` to ``s_rxreq_hdr_ready``, 3 failing endpoints). The unit without these
  changes, synthesized on the same day: 123,227 cells, 21,333 flip-flops, +173.8 ps, -520.6 ps.
- Verilator ``-Wall`` and slang on ``omr_responder`` alone with the parameters of both
  configurations and on ``omr_top`` (``make lint-verilator lint-slang``), Verible's format
  check (``make lint-format``) and ``make elab``: clean.
- ``unit/responder``, all six runs (``enc_s1`` to ``enc_s3``, ``boot_s1`` to ``boot_s3``): pass.
  Its receive-WQE read model answers one request at a time, so back-to-back one-beat fetches
  are reached only at the top level (``top/write_random_enc``).
- Top level, boot-25g: ``write_random_boot``, ``write_random_long_boot``, ``send_random_boot``,
  ``send_rnr_boot``, ``write_basic_boot``, ``write_basic_16sge_boot``, ``write_imm_boot``,
  ``write_imm_s1_boot``, ``rdsmoke_mix_boot``, ``read_resp_boot``, ``rwqe_slot_leak_boot``,
  ``send_sr_resync_boot``, ``resp_err_cqe_boot``, ``read_after_write_boot``,
  ``resp_recreate_psn_boot``, ``park_recreate_a_boot``, ``park_recreate_b_boot``,
  ``sr_rnr_resend_boot``: pass; ``send_basic_boot`` passes since the receive-WQE client's
  512-byte share at boot-25g (run with ``write_random_boot``, ``send_random_boot``,
  ``write_random_long_boot``, ``write_imm_boot``, ``rdsmoke_mix_boot`` and
  ``read_req_directed_boot``, all passing). Enclosure-100g: ``write_random_enc``,
  ``write_basic_enc``,
  ``send_random_enc``, ``write_imm_multiseg_enc``, ``resp_serr_multi_enc``,
  ``resp_serr_multi_mix_enc``, ``read_resp_enc``, ``lat_ack_enc`` (56.32 cycles against at
  most 60), ``tput_64b_256qp_enc`` (4.20 cycles per packet against at most 5): pass.
- ``resp_recreate_rwqe_boot``, ``resp_recreate_rwqe_enc`` (a QP created again after a receive
  WQE of its earlier life was fetched ahead) and ``rwqe_slot_live_enc`` (Send messages holding
  every slot while their requesters wait, one of them for its retransmit timeout): pass.
- Yosys census of ``omr_responder`` alone with the ``syn/units.txt`` parameters (generic cells
  and flip-flops, not the flow; ``proc``, ``flatten``, ``opt``, ``memory -nomap``,
  ``techmap``, ``abc``, RAMs kept as memories): boot-25g 45,221 cells and 11,081 flip-flops,
  enclosure-100g 58,695 and 12,681.
- ``make synth`` of the unit alone at boot-25g (``SYN_NUM_CORES=1 syn/synth_units.sh 1
  <build>/syn resp``), with the QP notice input and the gates of a marked retire: 123,399
  cells, 21,333 flip-flops, 19 macros, 20,022 um\ :sup:`2`; worst setup slack on core_clk
  +216.3 ps at the slow corner before placement, from the input ``m_qperr_ready`` into
  ``u_psn`` (``u_psn/m_lk_slot``); combinational input-to-output paths -553.8 ps
  (``m_qperr_ready`` to ``s_rxreq_hdr_ready``, 3 failing endpoints; none from the notice
  input). With the gate of the Read hand-off only: 121,884 cells, 21,333 flip-flops, +206.5
  ps, -576.8 ps; without the notice input: 121,356 cells, 21,310 flip-flops, +196.3 ps,
  -544.3 ps.
- The Read hand-off of a QP's earlier life, before the gates of the write-back and the QP
  error report (the notice input, earlier-life bits, no push of a marked slot; the read-request
  table's input FIFO ended bits): ``make lint-verilator lint-slang
  lint-format`` and ``make elab`` clean; ``unit/responder`` (all six runs; its bench ties the
  notice input to 0), ``top/read_resp_boot``, ``top/read_dup_boot``,
  ``top/read_req_random_boot``, ``top/write_random_boot``, ``top/send_basic_boot``,
  ``top/resp_recreate_rwqe_boot``, ``top/tput_64b_256qp_enc`` (4.14 cycles per packet),
  ``top/read_resp_enc``, ``top/resp_recreate_psn_boot``, ``top/park_recreate_a_boot``,
  ``top/rdsmoke_mix_boot`` and ``top/lat_ack_enc`` (56.32 cycles): pass, with the bound checker's ``a_life_kept`` and ``a_life_no_rdreq`` on. None of these
  runs has a Read in a slot when a notice of its QP is served (the case is not reached).
  A private smoke bench of ``omr_responder`` alone (boot-25g sizes, a context model with a
  12-cycle read latency; not in the repository): one ``READ_REQ`` per run, a reset-state notice
  of its QPN taken from 1 cycle before its intake to 11 cycles after its retire (35 runs), and
  one of another QPN: the Read was handed to the table exactly when the notice was taken before
  the intake cycle or in or after the retire cycle (taken in the intake cycle: marked, as
  stated above; taken the cycle before the retire: kept back by the direct compare), and with
  the other QPN's notice. With the gate of the push removed in a copy, 19 of the 36 runs fail.
- Packets of a QP's earlier life (no write-back, forwarding-table row or QP error report of a
  marked retire; bound checker assertions ``a_life_no_wb`` and ``a_life_no_qperr``): ``make
  lint-verilator lint-slang lint-format`` and ``make elab`` clean; ``unit/responder`` (all six
  runs), ``top/write_random_boot``, ``top/send_basic_boot``, ``top/send_random_boot``,
  ``top/resp_recreate_rwqe_boot``, ``top/resp_recreate_psn_boot``,
  ``top/rwqe_slot_leak_boot``, ``top/read_reset_stop_boot``, ``top/tput_64b_256qp_enc`` (4.14
  cycles per packet) and ``top/lat_ack_enc`` (56.32 cycles): pass. On a scratch tree with two
  top-level tests not in this repository: ``read_recreate_boot`` (a duplicate Read after the QP
  was created again) passes; ``audit_wb_race_boot`` (a ``SEND_ONLY`` of the earlier life waits
  in P3 for its receive-WQE fetch, 300-cycle memory read latency, while firmware creates the
  QP again at ``epsn`` 0x1000, at 12 delays from 0 to 440 cycles after the frame) passes: the
  new life's line keeps ``epsn`` 0x1000 and ``rq_ci`` 0 and its first Write is acknowledged at
  every delay. Without the gates (the RTL before them) 7 of the 12 delays leave ``epsn``
  0x000101 and ``rq_ci`` 1, and the new life's first Write gets NAK 0x60.
- Not run: the rest of the suite, the OpenROAD flow at enclosure-100g, and layout.

Not built, simplified or open
-----------------------------

- No key check. The address of a Write packet is not compared with the previous packet's of its
  message (:doc:`../transport`, Refused requests).
- After a refusal the responder's own QP stays in the ready-to-send state; after a scatter
  error it drops the QP's packets (``rsp_err``), and the QP's error state itself is set by the
  completion unit's QP error path from ``m_qperr_*``.
- An ACK sent before a failed write's error response is not recalled (the ACK means the write
  was issued): the requester can complete that message with success before the NAK arrives.
- Selective repeat: out-of-sequence packets that complete a message with immediate, and
  out-of-sequence Send packets, are not placed; ``rmsn`` counts last packets when they are
  placed, also out of order.
- A context miss, and a receive-WQE fetch that no prefetch covered, hold later packets of other
  QPs (processing is in arrival order, as the payload stream is; a packet waiting for its WQE
  is not parked). The first WQE of a QP, and a WQE posted after the consumption of the one
  before it, are fetched from the context of the packet that needs them (the RQ doorbell
  reaches the context only): that fetch overlaps the packets before it, not the packet's own
  processing. A WQE that extends past ``rq_pi`` (a doorbell in the middle of a WQE) is treated
  as a read error. When the slots are all taken (open Send messages and prefetches), a packet
  that needs a WQE gets an RNR NAK.
- A fetch reads ``min(5, rq_pi - index)`` segments, not the WQE's own ``nseg`` (unknown until
  its control segment arrives): with more WQEs posted behind it, a WQE of one to four segments
  is read as five (20 beats at 128 bits, all issued at once at boot-25g).
- A packet's payload stays in the RX request partition until placed, and processing is in
  arrival order, so the wait of a packet for its context (a context-cache miss) or for its
  fetch holds the partition. At boot-25g the partition holds three 1 KB-MTU frames; a context
  miss of the receiving QP under two-way traffic was seen to take 150 to 170 cycles from header
  to context in ``top/write_random_boot`` (memory latency, about 55 cycles in the context cache
  and the fill's wait for the R channel behind other clients' bursts), close to the 180 cycles
  after which back-to-back MTU-size Writes at the testbench's link rate no longer fit.
- Open Send messages of ready-to-send QPs can hold every receive-WQE slot for as long as their
  requesters wait (up to their retransmit timeouts and retry limits; a message its peer
  abandoned, until firmware moves its QP to the error state or creates it again); Sends of
  other QPs that need a slot meanwhile get RNR NAKs.
- Modules: ``omr_resp_psn`` (1,039 lines, about 140 of them ports) and ``omr_responder``
  (1,335, about 190 of them ports and most of the rest instance connections) are past the 600-line
  guideline and are to be split. The unit grew in flip-flops: per-stage copies of the
  receive-queue fields, FIFOs in flops, the realignment register, the per-slot message
  positions, owners and marks.
