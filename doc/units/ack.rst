Requester ACK handling
======================

The requester ACK handling (``rtl/ack``, top module ``omr_ack_handler``) takes the ACK and NAK
headers from the RX parser, the timer fires of the retransmit timer and the flush requests of
the completion unit's error path. It keeps the requester's acknowledgement position of each QP
in the QP context (words 9 and 15, its only writes), releases acknowledged WQEs in send-queue
order by re-reading them from the send queue in DRAM through its own DMA read client, asks the
completion unit for a send CQE per signaled WQE, and takes the retransmission decisions (sequence
NAK, timeout, RNR NAK, retry and RNR counts and limits), which it passes on as a wake with
``kick`` to the scheduler, a command to the timer and a QP error to the completion unit. It holds
no state per QP and no record per WQE: its state is a table of ``NJOBS`` jobs, one per QP being
worked on.

Files
-----

=============================== ===============================================================
File                            Function
=============================== ===============================================================
``omr_ack_handler.v``           top: input classification and arbitration, the submodules, the
                                send CQE queue, events
``omr_ack_jobs.v``              job table: merge and allocation, phases, the context response,
                                the release step (one WQE control segment per cycle), picks for
                                the context port, the WQE read and the write-back
``omr_ack_wqe_parse.v``         WQE re-read data: segment position, control-segment fields, the
                                WQE's PSN span from its length and the QP's MTU
``omr_ack_rd_req.v``            WQE re-read requests: segment count and address, two stages
``omr_ack_decide.v``            write-back decision (words 9 and 15, timer command, wake, QP
                                error), the context request register and the output queues for
                                wakes, timer commands and QP errors
``omr_ack_sel.v``               select of one job's fields by a binary index (a mux tree)
``omr_ack_outq.v``              output queue (send CQEs, wakes, timer commands, QP errors) that
                                drops the entries a QP notice ends ("QP notice" below)
``omr_ack_rsp.v``               Read response classification (two stages after the stop of a
                                response job's walk or the pick of a merged response, or a pick
                                in the write-back phase), the stop WQE kept per job, and the
                                decision register to the placement unit
=============================== ===============================================================

Parameters
----------

============== ================================================================================
Parameter      Meaning
============== ================================================================================
``CONFIG``     0 enclosure-100g, 1 boot-25g; sets the defaults below
``NUM_QP``     QPs, a power of two up to 16,384 (16,384; 64); ``QPN_W`` is its log2
``DATA_W``     DMA read data width, 128, 256 or 512 (512; 128)
``NJOBS``      job slots, a power of two from 2 to 32 (32; 4): at enclosure-100g a job takes
               a context read and a memory read (about 70 cycles at 40 cycles of memory
               latency), so 32 jobs keep up with an ACK every few cycles across QPs
``MAX_MTU``    largest MTU in bytes, the segmenter's (4,096; 1,024)
``READ_SEGS``  most 64-byte segments in one WQE re-read request, 1 to 16 (8)
``OUT_DEPTH``  entries of each output queue (wake, timer command, QP error), 2 to 16 (4)
``READ_RESP``  1: Read responses are events (Read responses, below), with the placement unit;
               0: Read response headers are taken and dropped at once, as before the Read
               requester was built (0; ``omr_top`` sets 1). The unit testbench runs with 0.
``RDQ_SLOTS``  placement slots of the placement unit, a power of two, 2 to 64 (16; 8)
``TMR_LINK_K`` the timer wheel's longest link, ``2^TMR_LINK_K`` ticks (its ``LINK_K``), 2 to 10
               (8; 4): timers of ``2^k`` ticks with ``k`` above it are checked at that interval
               and timed by their round group
============== ================================================================================

Ports
-----

All streams are valid/ready (:doc:`../architecture`, streams between units). ``QPN_W`` is log2
of ``NUM_QP``.

=========================== ====================================================================
Port                        Use
=========================== ====================================================================
``clk``, ``rst``            core clock, synchronous reset
``s_rxrsp_hdr_valid``,      ``rxrsp`` header from the RX parser: ``qpn[QPN_W]``, ``opcode[8]``,
``s_rxrsp_hdr_ready``,      ``psn[24]``, ``synd[8]``, ``msn[24]``, ``payload_len[13]``. ACK/NAK
``s_rxrsp_hdr_*``           headers (opcode ``ACK`` with syndrome kind ACK, RNR NAK or NAK) and
                            Read responses (0x11 to 0x14) are events; other headers are taken and
                            dropped at once. The payload beats go to the placement unit.
``rdq_free_valid``,         placement unit: a free placement slot and its index; ``m_rdq_alloc``
``rdq_free_idx``,           pulses (with ``m_rdq_alloc_plen[13]``, the payload length) when a
``m_rdq_alloc``,            response enters the job table and takes that slot.
``m_rdq_alloc_plen``
``m_rdq_dec_*``             decision per response (no ready: always accepted): ``valid``,
                            ``slot``, ``place``, ``reason[3]``, ``qpn[QPN_W]``, ``last``,
                            ``sq_base[42]`` (address / 64), ``sq_log[4]``, ``sq_idx[16]``,
                            ``nseg[3]``, ``off[32]`` (byte offset in the Read's local buffer).
``s_rdq_done_*``            placement report: ``valid``, ``ready``, ``slot``, ``qpn[QPN_W]``,
                            ``last``, ``err``.
``s_tmr_fire_valid``,       ``tmr_fire`` from the timer wheel: ``qpn[QPN_W]``, a timer check of
``s_tmr_fire_ready``,       the QP (its slot was visited; "Timer" below). ``tmr_now[32]``: the
``s_tmr_fire_qpn``,         wheel's tick position, for the round groups.
``tmr_now``
``s_flush_valid``,          ``flush`` from the completion unit's error path: ``qpn[QPN_W]``,
``s_flush_ready``,          ``status[8]`` (the cause, written into the first error CQE).
``s_flush_qpn``,
``s_flush_status``
``m_ctx_req_*``,            context cache client port (client ``OMR_CTXC_ACK``): ``valid``,
``s_ctx_rsp_*``             ``ready``, ``qpn[QPN_W]``, ``write``, ``wmask[16]``,
                            ``wdata[1024]``, ``tag[8]``; response ``valid``, ``ready`` (always
                            1), ``tag[8]``, ``data[1024]``. Reads with ``tag`` = job slot;
                            writes of words 9 and 15 only (both in every write).
``m_rd_req_*``,             DMA read client ``OMR_DMA_RD_ACK`` (3): request ``valid``,
``s_rd_data_*``             ``ready``, ``addr[48]``, ``len[13]``, ``tag[8]`` (= job slot); data
                            ``valid``, ``ready``, ``data[DATA_W]``, ``last``, ``tag[8]``,
                            ``err``. The client is shared with the placement unit's WQE reads
                            (``omr_rdq_rd_share``: tags below 128 are this unit's).
``m_scqe_*``                ``scqe`` stream to the completion unit, unchanged: ``cqn[16]``,
                            ``qpn[QPN_W]``, ``wr_id[64]``, ``byte_len[32]``, ``imm[32]`` (0),
                            ``op[8]``, ``status[8]``, ``flags[8]`` (0), ``wqe_idx[16]``,
                            ``wait_seq[16]`` (0).
``m_wake_valid``,           ``wake`` to the scheduler: ``qpn[QPN_W]``, ``kick`` (1: queue the QP
``m_wake_ready``,           even when it is idle, for a replay).
``m_wake_qpn``,
``m_wake_kick``
``m_tmr_cmd_valid``,        ``tmr_cmd`` to the timer wheel: ``qpn[QPN_W]``, ``k[5]``: link the
``m_tmr_cmd_ready``,        QP for ``2^k`` ticks (at most ``2^TMR_LINK_K``); only as the
``m_tmr_cmd_qpn``,          result of a timer check.
``m_tmr_cmd_k``
``m_qperr_valid``,          ``qperr`` to the completion unit: ``qpn[QPN_W]``, ``status[8]``
``m_qperr_ready``,          (6 retry count exceeded, 7 RNR retry count exceeded, 9, 4, 5 for
``m_qperr_qpn``,            the remote NAKs invalid request, remote access, remote operational,
``m_qperr_status``          8 for an AXI error on the WQE re-read).
``m_qps_drop_valid``,       one pulse per response dropped because its QP is not in
``m_qps_drop_qpn``          ready-to-send or its job was ended by a QP notice (the RX parser's
                            drop record, ``QP_STATE``).
``s_qpcfg_valid``,          QP notice (observed, no ready): one cycle per notice taken on the
``s_qpcfg_qpn``,            ``qpcfg`` stream (``omr_top`` passes ``qpcfg_valid && qpcfg_ready``),
``s_qpcfg_state``           ``qpn[QPN_W]``, ``state[3]`` (``OMR_QPS_*``); "QP notice" below.
``evt[7:0]``                events, below.
=========================== ====================================================================

There is no ``sent`` input and no ``init_done`` output (no state to initialize).

Context fields
--------------

Read from the line: word 0 (state, MTU code, retry limit, RNR limit, timeout code), word 3
(``sq_base``, ``sq_log``), word 4 (send CQ), word 6 (``next_psn``), word 8 (``replay_seen``,
bits 49:48, the segmenter's copy of ``replay_seq``), word 9, word 11 (``sq_pi``, bits 31:16,
written by the register file on each SQ doorbell) and word 15. Written (this unit is
their one writer):

- Word 9: ``una_psn`` [23:0] (oldest unacknowledged PSN), ``una_wqe_psn`` [47:24] (first PSN of
  the WQE at ``sq_done``), ``sq_done`` [63:48] (SQ index of the oldest unreleased WQE).
- Word 15: ``msn_done`` [23:0] (WQEs released, modulo 2^24), ``retry_cnt`` [26:24],
  ``rnr_cnt`` [29:27], ``replay_seq`` [31:30], ``retx_count`` [43:32] (replay decisions,
  saturating at 4,095), ``nak_count`` [55:44] (NAKs and RNR NAKs received, saturating at
  4,095), and the timer fields: ``tmr_st`` [57:56] (0 idle, 1 running, 2 touched), ``tmr_kind``
  [58] (0 timeout, 1 RNR wait), ``tmr_grp`` [60:59] (round group: bits ``k+1:k`` of the tick
  position when the timer started), ``tmr_rnr`` [63:61] (the RNR wait's exponent less 2: bits
  4:2 of the RNR NAK's timer code).

Firmware creates the QP with ``una_psn``, ``una_wqe_psn`` and ``next_psn`` equal to the initial
PSN and the other fields of words 9 and 15 zero.

Events: inputs and jobs
-----------------------

Each input becomes an *event* for one QP:

- ACK with PSN ``p``: acknowledges every PSN up to ``p``; its boundary is ``ub = p + 1`` (the
  first PSN not acknowledged).
- NAK (sequence error code 0; invalid request 1, remote access 2, remote operational 3) and
  RNR NAK with PSN ``p``: acknowledge the PSNs before ``p``, ``ub = p``. A NAK with a code above
  3 is taken as a sequence error.
- Timer check (``tmr_fire``): no boundary; whether it is a timeout, the end of an RNR wait or
  neither is decided from word 15 ("Timer" below).
- Flush: status.

A response (ACK or NAK) carries its MSN: the responder's count of completed messages.

ACK/NAK headers and timer fires share one input buffer (a two-entry skid buffer, so its ready
is a register); when both are valid, a header and a fire for the same QP take the header first;
otherwise they alternate. The buffer is offered an event only in a cycle its (registered)
ready is high, so the pick is made in the cycle of the transfer and the buffer's input never
waits with valid high (a header that arrives while a fire of its QP waits still goes first).
Flush requests have their own two-entry buffer.

A *job* holds one QP's events from allocation to its write-back. A job accepts merges from its
allocation until its write-back enters the context request register, or until a newer job of its
QP is allocated (below); at most one such job exists per QP. An ACK or NAK for a QP with a job
that accepts merges is merged into it: the boundary becomes the later of the two (PSN order
modulo 2^24, half range; the merged response's MSN goes with the later boundary), a NAK adds to
the job's NAK count and sets the job's NAK kind. A timer check merges (it sets the job's check
flag) only into a job whose context read has not been issued yet (allocation phase); when the
QP's job has issued its read, the check takes a new job, as a Read response that does not merge
does ("Jobs of one QP" in "Read responses" below): the older job accepts no more merges, and the
check's job reads the context only after every older job of its QP is freed (Timer, "A check's
context read").
Otherwise the event takes a free slot.

One slot is kept for flush requests: an event takes a slot only while at least two are free.
The input buffer's head waits only when the event needs a new job and fewer than two slots are
free (a Read response: or no placement slot is free), or when its QP's job already holds 255
responses. No ACK waits behind another QP's work.

A flush never merges and takes a slot as soon as one is free (events leave it the last one).
When jobs of its QP exist, they accept no more merges and the flush's job reads the context only
after every one of them is freed (the mask of older jobs, as for a Read response), so the flush
walk starts from the ``sq_done`` their write-backs left. An ACK or fire for the QP that arrives
after the flush takes a job of its own, which finds the QP in the error state (the completion
unit writes it before it sends the flush) and is dropped.

Job processing
--------------

1. Context read (one request register, write-backs first).
2. Context response. A flush job of a QP in the error state goes to the flush walk (below);
   one that finds another state is dropped, nothing written: the completion unit sends a flush
   only after it set the error state, so the QP was created again (or taken out of the error
   state) since, and the flush is of its earlier life (a flush held at the completion unit's
   output across the re-creation). A QP not in ready-to-send turns any other job into a drop:
   one ``m_qps_drop`` pulse (and ``evt[3]``) per response in the job, nothing written, fires
   forgotten. Otherwise the job keeps words 9 and 15 and the
   fields above; a job without a response takes ``una_psn`` as its boundary.
3. Capped boundary ``ubx``: the boundary if it is at or before ``next_psn``, else ``next_psn``
   (the cap, below), set one cycle after the context response and at once by a merge that moves
   the boundary.
4. Release walk. While ``una_wqe_psn`` is before ``ubx`` the job reads the send queue from
   ``sq_done`` (one request of ``n`` segments at a time: ``n`` the least of ``READ_SEGS``, the
   PSNs ``ubx - una_wqe_psn`` and the segments to the ring's end; a WQE has at least one
   segment and one PSN, so the request reaches the control segment of every WQE it can
   release when each has one segment). Each control segment (the segment at ``sq_done``) gives
   the WQE's PSN span: 1 for a length of 0, else ``ceil(length / MTU)`` (a Read's span is its
   response count, the same figure), with the QP's MTU clamped to 256 bytes .. ``MAX_MTU``
   exactly as the segmenter clamps it. The WQE is *covered* when its span is at most the PSNs
   left, as counted at the request's pick and lowered by each release: ``ubx - una_wqe_psn``
   when ``ubx`` is after ``una_wqe_psn``, else 0 (a boundary at or before the first PSN of the
   WQE at ``sq_done``, such as a duplicate Read response's after the Read's release, covers
   nothing). The comparison is unsigned, so a segment never written, read as a WQE with a huge
   length, is never covered. A covered WQE is released (``sq_done += nseg``, ``una_wqe_psn += span``, ``msn_done +=
   1``, a success send CQE if it is signaled) and the walk looks at the next control segment;
   extension segments are skipped. A WQE not covered stops the walk; the rest of the request's
   data is drained. When a request's data ends and the walk has not stopped, the next request
   starts at the new ``sq_done``. A merge that moves the boundary takes effect at the job's next
   request: the job walks again (a new pick) once its current request's data has ended, whether
   or not the walk had stopped. ``nseg`` 0 is taken as 1.
5. Decision and write-back (below), then the job's slot is free.

Flush walk: the job completes every WQE from ``sq_done`` up to ``sq_pi`` (word 11) in order with
an error CQE, signaled or not: the first with the flush's status, the rest with status 3
(``WR_FLUSH_ERR``); reads as in step 4 with ``n`` bounded by ``sq_pi - sq_done``; each CQE
advances ``sq_done`` and ``msn_done``. The producer index comes from the context, not from the
flush request, so a doorbell posted after the error (whose flush follows as another request)
is flushed by its own job. Then words 9 and 15 are written (``una_psn`` and ``una_wqe_psn``
unchanged) and the timer is disarmed (op 1); no wake.

An AXI error on a re-read (``err`` on a beat) stops the walk of that job: nothing is released
from that beat on, and the decision is a QP error with status 8. In a flush job the first such
beat also completes every WQE left, from ``sq_done`` up to ``sq_pi``, with one error CQE (the
WQEs cannot be read, so neither their count nor their ``wr_id`` is known): ``wqe_idx`` =
``sq_pi``, flags bit 2 (``OMR_CQE_FLAG_UNREAD``), opcode 0xFF (``OMR_CQE_OP_UNREAD``), ``wr_id``
and ``byte_len`` 0, status the flush's status if no CQE of the job came before it, else 3; the
job's ``sq_done`` becomes ``sq_pi`` and ``msn_done`` is unchanged; none when ``sq_done`` already
equals ``sq_pi``. The flush decision then applies (a flush job's decision is the flush's, not a
QP error). Completion unit document, "Flush outcomes".

Decision
--------

With ``prog``: ``ubx`` is after the ``una_psn`` read; ``una'`` = ``ubx`` if ``prog``, else the
old ``una_psn``; ``out``: ``una'`` differs from ``next_psn`` (packets outstanding after the job).
``retry_cnt`` and ``rnr_cnt`` are first cleared when ``prog``. The first case that applies:

================================ ==================================================================
Case                             Result
================================ ==================================================================
re-read AXI error                ``qperr`` status 8
NAK invalid request, remote      ``qperr`` status 9, 4 or 5
access, remote operational
RNR NAK                          ``rnr_cnt + 1`` (saturating at 7); beyond ``rnr_limit`` (unless the
                                 limit is 7, infinite): ``qperr`` status 7; else an RNR wait (the
                                 timer touched with kind 1 and the NAK's exponent)
sequence NAK, implied NAK        ``retry_cnt + 1``; beyond ``retry_limit``: ``qperr`` status 6;
opening an episode, or timeout   else ``replay_seq + 1``, ``retx_count + 1``, wake with ``kick``
without ``prog`` with the last
replay taken, with ``out``
RNR wait over, with ``out``      ``replay_seq + 1``, ``retx_count + 1``, wake with ``kick`` (the
                                 counts unchanged)
timeout without ``prog``, the    replay pending: wake with ``kick`` again, the timer touched;
last replay not yet taken, with  ``retry_cnt``, ``replay_seq`` and ``retx_count`` unchanged
``out``
``prog``                         wake (``kick`` 0)
a WQE released                   wake (``kick`` 0)
================================ ==================================================================

A timeout or an RNR wait over is a timer check found due ("Timer" below); one with ``prog`` or
without ``out`` is dropped (no replay). An implied NAK (a Read response past its expected PSN,
"Read responses" below) *opens an episode* when ``retry_cnt`` is 0 after the job's ``prog``
clearing (no replay has been decided since ``una_psn`` last moved), or when its PSN is ``e + 1``
(the response after the lost one, which comes once per pass of the Read's responses: with
``retry_cnt`` above 0 it is a replay's pass that lost its first response; Transport document,
"RDMA Read, requester", step 3). Otherwise the implied NAK changes no count and decides
nothing: the replay decided earlier in the episode starts at the same ``una_psn`` (no progress
since) and so resends the lost response; a replay's pass that loses both ``e`` and ``e + 1`` is
left to the retransmit timer. So the responses in flight behind one lost response give one
replay, not one each. A job holding several implied NAKs decides at most one replay; the
episode rule is formed per job before the write-back pick (``fin_impl``), from the job's
``prog``, the ``retry_cnt`` read and a flag set by any of its implied NAKs at ``e + 1``.
The last replay is *taken* when word 8's ``replay_seen``
equals ``replay_seq`` in the line the job read ("Replay pending" in "Timer" below).
Only the first case's wake is sent: a job whose case is an RNR NAK or a QP error sends no wake
even when it released WQEs (so no new packet leaves before the RNR wait ends; the released
WQEs' CQEs still go out), and a replay sends its one wake with ``kick``.
Every NAK and RNR NAK adds one to ``nak_count``. Words 9 and 15 are written (both, in one
masked write) when anything above happened, a NAK was counted, a WQE was released or the job
holds a timer check; a job that changed nothing writes nothing and sends nothing. The wake, timer command and QP error of a
write-back are pushed into their output queues in the cycle the context cache accepts the
write, so the segmenter's next context read sees the new ``replay_seq``, ``una_psn`` and
``sq_done``; the write-back enters the request register only when each queue it needs has room
(counting the entry of the write-back already in the register), so none is ever dropped. A
wake for the QP at the wake queue's tail is merged into it (``kick`` ORed).

Read responses
--------------

The requester rules are the Transport document's, "RDMA Read, requester"; this section says how
the unit applies them. The placement itself is the Read response placement unit's
(:doc:`rdq`).

Input. A header with opcode ``READ_RESP_FIRST``, ``MIDDLE``, ``LAST`` or ``ONLY`` becomes an
event of kind *response* with the header's PSN ``q`` as its boundary (``ub = q``: it
acknowledges the PSNs before ``q``), its position (first and last bits from the opcode: ONLY is
both), its payload length and, once it enters the job table, a placement slot of the placement
unit (``rdq_slot``). A response merges into its QP's job when it is that job's *next response*
(below); otherwise it takes a new job. Either needs a free placement slot, and a new job a job
slot as well (the input buffer's head waits otherwise); the placement unit is told in the cycle
the response enters the job table (``m_rdq_alloc``, with the payload length), so placement slots
are taken in header order, the order of the payloads. The payload beats (``s_rxrsp_data_*``) go
to the placement unit, not to this unit.

Placement reports (``s_rdq_done_*`` from the placement unit: slot, QPN, last, err) are taken at
once when they name the last response of a Read (its job waits for it, below); a report with
``err`` for a response that is not the last becomes an event of kind *placement error* for the
QP, offered to the input buffer ahead of a header (the header's ``ready`` is low in that cycle):
it merges into the QP's job or takes a new one, and its decision is the QP error with status 8,
like an AXI error on a re-read.

Jobs of one QP. At most one job per QP accepts merges: the newest. A response that does not
merge takes a job while older jobs of its QP may still run; those stop accepting merges, and the
new job reads the context only when every older job of its QP has been freed (a mask of those
jobs per job, cleared as they free), so its read follows their write-backs and it sees
``una_psn`` after the earlier responses. ACKs, NAKs and timer checks that arrive meanwhile merge
into the response's job (a timer check only while that job's read is still to be issued, else
it takes a job of its own the same way); they never wait behind it.

Merged responses. A job allocated by a response is a *response job*; the response it holds is
its *head*. A response is the job's next response when the job accepts merges, its PSN is the
PSN after the job's last response (the head's, or that of the last one merged), that last
response's opcode is neither ``READ_RESP_LAST`` nor ``ONLY`` (a Read's last response ends the
merges: its job completes the Read), the job holds no placement or re-read error and fewer than
255 responses. The comparison of the PSN with a register of the job runs beside the QPN match,
so a response merge adds no logic depth to the merge select. A merged response takes only a
placement slot: no job slot, no context read and no re-read. It waits behind the head in PSN
order (a count per job, the first and the last waiting placement slot per job, and per placement
slot the slot of the response merged behind it, with its opcode bits and payload length); when
the head's classification has its result, the first waiting response becomes the head (its PSN
the old head's + 1; one job per cycle), and it is classified against the stop WQE the job's walk
kept (below), with ``una_psn`` as the job's earlier results left it. So a job classifies its
merged responses one every 4 cycles after the head's (Latency, below), faster than a line
delivers them, and a QP's responses keep the order and the rules of "one at a time per QP"
(Transport document, "RDMA Read, requester"): each is classified against the state the one
before it left, as a job of its own reading the context after it would. The job writes back
once all its responses are classified; a response that arrives after that takes a new job,
which merges the ones behind it in turn.

A merged response moves no boundary of the job: a Read response releases no WQE past
the Read, and the job's walk has already stopped there. (When the job's walk stopped at a WQE
that is not a Read, or saw none, its responses are all peer protocol errors, ``UNEXPECTED`` or
``DUP``, and a merged one's boundary releases nothing; the next ACK does.) A merged response is
checked against the context the job read: a QP error set after that read stops the merges when
its flush request is taken (the flush closes the job), as a job allocated before the error
completes with that read too.

Walk. Two rules for every job: a Read WQE's control segment is never covered by a boundary
(the walk stops there, so a Read is released only by its completion, below), except in the
completing job; and when the walk stops at a Read WQE with first PSN ``w``, the capped boundary
becomes ``min(ubx, e)`` with ``e = una_psn`` of the context if it is at or after ``w``, else
``w`` (so ``una_psn`` never passes the Read's expected response PSN). A response job re-reads
until it has seen the control segment where its walk stops, even when no PSN is left
(``una_wqe_psn`` equal to ``ubx``): its first request reads one segment. At the stop the job
keeps: Read or not, the WQE's first PSN ``w``, span ``n``, length ``L``, ``nseg`` and SQ index
(``sq_done`` there; ``w`` and the SQ index are the job's ``una_wqe_psn`` and ``sq_done``,
which a stop leaves and a walk again leaves too, until the Read completes). A walk that ends
with no WQE left before ``ubx`` and no control segment seen has no stop WQE.

Classification. A response job's head is classified at the stop beat of its walk, or, for a
head advanced from the merged responses, from the kept stop WQE (one job per cycle, lowest slot
first, after the stop beats); a head of a job without a stop WQE (a drop job because the QP is
not in ready-to-send, a re-read error, no WQE outstanding) is classified once the job's walk has
ended (one per cycle when the two stages are idle). The classification is the Transport
document's, with ``next_psn`` from the job's context read and ``una_psn`` as the job's results
left it (the context's, or the last forced boundary below), and its decision is sent to the
placement unit (``m_rdq_dec_*``, always accepted):

=============== ==============================================================================
Result          Job effect; decision to the placement unit
=============== ==============================================================================
QP_STATE        (drop job) nothing written; discard, reason 5
DUP             ``ubx`` as the walk left it; discard, reason 1
UNEXPECTED      the same; discard, reason 2
MALFORMED       the same; discard, reason 3
IMPLIED_NAK     ``ubx := e`` and the implied-NAK flag set, and a second flag when ``q = e + 1``
                (the decision table: a replay, or the QP error with status 6 past
                ``retry_limit``, when it opens an episode; else no decision); no NAK counted;
                discard, reason 4
accepted        ``ubx := q + 1``; place: QPN, SQ base and ``sq_log``, the Read WQE's SQ index and
                ``nseg``, byte offset ``(q - w) x MTU``, last (``q = w + n - 1``)
=============== ==============================================================================

``ubx :=`` is the job's forced boundary: a DUP, UNEXPECTED or MALFORMED result leaves the
forced boundary of an earlier result of the job. When its last response is classified, the job
goes to its write-back as any other, except an accepted last response: its job waits for the
placement unit's report of that slot. With ``err`` 0 the job is marked
*completing* and walks again from ``sq_done``: the Read WQE at ``w`` is covered (its span ends at
``q + 1``) and released with its send CQE (opcode 4, ``byte_len`` its length), then the walk goes
on as usual up to ``ubx`` (nothing more, by the Read fence); with ``err`` 1 the job takes the
re-read AXI error case (QP error status 8, no release). The MSN check is not made for a job that
holds a response (a Read response's MSN counts the Read, which is not yet released).

The response job's other effects are those of its boundary: releases of the WQEs before the Read,
``una_psn`` (the progress case: timer touch and wake), and merged ACKs, NAKs and timer checks as
usual.

Timer
-----

The retransmit timer wheel keeps only an armed bit and a slot-list link per QP
(:doc:`retx`); the timer's fields are in word 15 (``tmr_st``, ``tmr_kind``, ``tmr_grp``,
``tmr_rnr``), written only by this unit, and every visit of a QP's slot hands the QP here as a
timer check. The timer's exponent ``k`` is ``timeout code - 1`` (word 0) for kind 0 and
``2 + tmr_rnr`` for kind 1; kind 0 with timeout code 0 is no timer. ``stamp`` is bits ``k+1:k``
of ``tmr_now``; a timer is *long* when ``k > TMR_LINK_K`` (the wheel links it for ``2^TMR_LINK_K`` ticks).

Touch (lazy re-arm). A job whose case is an RNR wait, a replay, a timeout with the replay
pending, or that has ``prog`` (whether or not the window is then empty) *touches* the timer: ``tmr_kind`` 1 with ``tmr_rnr`` from the
RNR NAK's code for an RNR wait, else 0; ``tmr_grp`` = ``stamp`` with the new ``k``; ``tmr_st``
touched. For a replay or progress no command goes to the wheel: the QP is linked (or its check
is on its way, or the segmenter's arm that follows its packets links it), and its next check
applies the touch. An RNR wait also sends a link command with the RNR exponent: a QP whose
timeout code is 0 is never armed by the segmenter, and the wheel drops the command for a QP
that is armed (whose next check then applies the touch). When that command links the QP, its
first check finds the timer touched and links it again, so such an RNR wait takes up to twice
its time (late, never early).

Due. A job with a check and the state read (before the job's own touch) is due when a timer is
set and ``tmr_st`` is not touched and either the timer is not long (its link reaches its check
after its full time, from the segmenter's arm or from the last check) or ``tmr_st`` is running
and ``(stamp - tmr_grp) mod 4`` is 2 or 3. Due with ``tmr_kind`` 0 is a timeout, with 1 the end
of an RNR wait (the decision table above).

Replay pending. A timeout is counted (``retry_cnt + 1``, ``replay_seq + 1``) only when the
segmenter has taken the last replay decision: ``replay_seen`` (word 8, the segmenter's copy,
written at the end of the turn that takes the replay, :doc:`seg`, "Replay") equals
``replay_seq`` in the line the job read. When the QP's turns come later than its timeout (other
QPs' long messages ahead of it), a second timeout would otherwise step ``replay_seq`` before the
segmenter reads it, and the segmenter would replay once for two counted timeouts. A timeout with
the replay pending changes no count; it touches the timer (the check links the QP again for a
full timeout from here) and sends the wake with ``kick`` again. The repeated kick is needed: a
kick that reaches the scheduler while the QP is in a turn which read the context before the
replay decision is only recorded for the turn (:doc:`sched`, "Rules per event"), and a turn
that then ends with no work left leaves the QP idle; the next check's kick queues it. So the wait
for the segmenter is woken by events only: the QP's turn that takes the replay, or the next check
of its timer, which re-links itself while the replay is pending. After the replay is taken, the
next timeout is counted at the QP's next due check, which comes at most one timeout after the
last pending check (the time from the replay itself to that timeout may be shorter). A sequence
NAK and the end of an RNR wait step ``replay_seq`` as before, whether or not a replay is
pending (a NAK comes from the peer for a packet it received; the segmenter replays once for
both).

Result of a check, after the decision: when the QP is not flushed or in a QP error, packets are
outstanding (``out``) and a timer is set (with the job's touch applied), ``tmr_st`` becomes
running and the job sends a link command with the (new) ``k``; ``tmr_grp`` becomes ``stamp`` when
the job touched the timer or the state read was idle (a fresh arm: a long timer starts here),
else it is kept (a running long timer not yet due, or a touched one keeps the stamp of its
touch). Otherwise ``tmr_st`` becomes idle and nothing is sent: the timer stops, the QP is not
armed in the wheel, and the segmenter's next arm starts it again. A flush sets ``tmr_st`` idle.
A check whose QP is not in ready-to-send is dropped like any job of such a QP (nothing written,
no link): the QP's timer stops.

A check's context read. The decision of a check reads ``next_psn`` (word 6) from its job's
context read, and that read is always issued after the check left the wheel: a check merges
only into a job that has not issued its read, else it takes a job of its own that reads after
the QP's older jobs are freed. This is what makes the stop (no packets outstanding: idle, no
link) safe while the segmenter has planned packets past the ``next_psn`` the job read. The
segmenter arms the QP at the end of every turn that sent packets, after the context cache has
accepted the turn's write of words 6 to 8 (:doc:`seg`, "Timer arm"). Either that arm reaches
the wheel after the visit that made this check (the visit unarmed the QP): it links the QP,
and its check reads the turn's packets later; or it reached the wheel before the visit and was
dropped (the QP was armed): the visit, and so the check's context read, comes after the turn's
write of word 6, and the job sees every packet of that turn. A turn still running at the
check's read ends with an arm that comes after the visit. So a packet the segmenter hands out
is always either seen by the check that stops the timer, or followed by an arm that links the
QP again.

An ACK and a check of one QP. The ACK is taken first (input rule above) and the check merges
into its job (while its context read is still to be issued) or takes a later one. In one job,
the ACK's ``prog`` touches the timer, so the check is not due (``prog`` drops a timeout) and
links the QP again for a full timeout from the check. In a later job the check reads the
context the ACK's job wrote: touched, so again not due. A check can only cause one replay (one ``replay_seq`` step per job); the ACK's boundary
is applied before any decision; so no replay is doubled and no ACK lost. The wheel's side holds
nothing that could disagree: while a check is here the QP is not armed, and a segmenter arm
meanwhile links it, which makes the check's own link command a drop (armed already).

Send CQEs
---------

One per released signaled WQE (status 0) and one per flushed WQE: ``cqn`` the send CQ (word 4),
``wr_id`` and ``byte_len`` (the WQE's length) from the control segment, ``op`` 2 for Send and
Send with immediate, 4 for Read, else 0, ``wqe_idx`` the WQE's SQ index, ``imm``, ``flags``
and ``wait_seq`` 0. One QP's CQEs leave in SQ order (one job per QP, and the walk takes the
WQEs in order); the queue holds 4 and the parse pipeline never overfills it.

ACK and timer fire of one QP
----------------------------

Presented in the same cycle, the ACK is taken first and the timer check in a later cycle; the
result is the one of "An ACK and a check of one QP" in "Timer" above: the check merged into the
ACK's job (when that job's context read is still to be issued), or read after it, finds the
timer touched and links it again for a full timeout; no replay follows from it, and the ACK is
applied.

The cap at ``next_psn``
-----------------------

``una_psn`` never passes the ``next_psn`` of the line the job read. The segmenter writes word 6
(posted) before it releases any packet command with ``ack_req`` set, and the context cache keeps
all requests for one QP in order, so the ACK of an ack-request packet always finds ``next_psn``
at or after its PSN and is never capped. Only a coalesced ACK (by count or timer) of a packet
without ``ack_req`` can arrive before the segmenter's write of word 6: it is capped, and the ACK
of the turn's ack-request packet (every message's last packet has one) moves ``una_psn`` on. An
ACK past every PSN sent (a peer's protocol error) is capped the same way and never moves
``una_psn`` past ``next_psn``. The cap is not counted.

MSN check
---------

After a job's walk, when the job's boundary came from a response, was not capped, is at or
after the ``una_psn`` read and the walk ended without an AXI error, ``msn_done`` must equal that
response's MSN (the responder counts the messages whose last PSN is before the boundary, which
are exactly the WQEs released). A difference is counted (``evt[5]``) and changes nothing: the
PSN spans decide the releases.

QP notice
---------

Firmware creates a QP again by writing word 0 with the reset state, then the whole line, then
word 0 ready-to-send (Data structures document, QP context); the new life starts from the line
firmware wrote, so no job of the earlier life may write words 9 and 15, complete a WQE or send
a wake, timer command or QP error after that. Each write of word 0 is a QP notice
(:doc:`../architecture`, QP notice). The unit registers the notice (``omr_qp_notice``) and
serves it the cycle after; a notice whose state is reset or init *ends* every job of its QPN,
every event and flush request of its QPN in the two input buffers and every entry of its QPN in
the output queues. A ready-to-send notice (a class change, or the last step of a creation) or an
error one ends nothing.

Marking. Each job has an *ended* bit, set in the cycle after the notice is served from the
comparison of the notice register's QPN with the job's QPN register; the picks read it as a
register, so the comparison is not on the input-to-write-back path (Synthesis, below). Beside each
input buffer (events, flush requests; two entries each) a copy of each entry's QPN and an ended bit
are kept, with pointers that move with the buffer's push and pop (the buffer keeps its entries in
order); an entry pushed in the cycle a notice of its QPN is served is pushed ended. The head passes
its ended bit, or a notice of its QPN served in the cycle it is taken, to its job: an ended event
or flush is taken into a job as usual (a Read response must take its placement slot and get its
decision), and that job is ended from its allocation. An ended event or flush changes nothing in
the other jobs of its QP (no closing, no mark of a later flush).

An ended job:

- accepts no merges; an event of its QP that arrives later takes a job of its own, which reads
  the context afresh (it then finds the reset state and is dropped, or the new life's line);
- issues no context read, no WQE re-read and no write-back it had not issued; a context read in
  flight is answered and its response taken, a re-read in flight is drained (its beats release
  no WQE, form no CQE and stop at no control segment);
- then, at its next boundary (the context response, the re-read's last beat, the walk pick or
  the write-back phase), goes to the drop phase of a job whose QP is not in ready-to-send: it
  reports one ``QP_STATE`` drop per response it holds (ACK, NAK, Read response; evt bit 3 and
  ``m_qps_drop``), gives each of its Read responses not yet decided the decision discard with
  reason ``QP_STATE``, and frees its slot. A Read response whose classification is under way
  when the job is ended gets the same decision (no place decision leaves for a job after its
  ended bit is set). A timer check or a flush holds no response: its job is freed without a
  record and sends no link command.
- A job waiting for the placement report of its last response is freed without it. The Read
  response placement unit ends its placements of the QP at the same notice and reports them
  with ``err``: a report that no job waits for is taken and has no effect, and an error report
  of a slot taken by a response that was ended (per placement slot a copy of the response's
  QPN and an ended bit, set like a job's and rewritten when the slot is taken) enters the input
  buffer ended, so it ends in a dropped job, not in a QP error of the new life.

Hazards. A job picked for a context read, a re-read or a write-back in the cycle the notice is
served (its ended bit is set the cycle after) issues it: the read's response and the re-read's
beats are taken as above. A write-back in the context request register when the notice is
served (its valid raised) or loaded in that cycle is sent: it is accepted ahead of firmware's
next write of the line, which follows the notice firmware waits for, and that write replaces
words 9 and 15; the register's ended bit (set from the same comparison, or from the picked job's
at its load) keeps its wake, timer command and QP error out of their queues.

Output queues. The send CQE queue and the wake, timer-command and QP-error queues
(``omr_ack_outq``) keep beside each entry a copy of its QPN and an ended bit, set by a served
notice of that QPN (an entry pushed in that cycle included). An ended entry at a queue's head is
dropped without being offered, unless its valid was raised already (it is then taken as the
handshake requires). So neither a CQE nor a wake, timer command or QP error of the earlier life
leaves after the notice, whether its job had finished before the notice or not; a wake is never
merged into an ended entry at the wake queue's tail. These drops are not counted (the queues
have no event). A notice costs no cycle of any other QP's work (a dropped head takes one cycle
of its queue).

Stalls
------

- ``s_rxrsp_hdr_ready`` and ``s_tmr_fire_ready``: low while the shared input buffer is full
  (its head can neither merge nor take a slot, as fewer than two are free, or its QP's job
  holds 255 responses; a Read response also while no placement slot is free).
- ``s_flush_ready``: low while the flush buffer is full (its head finds no free slot).
- Write-back: the pick is the lowest job in the write-back phase, except that a job whose
  decision may be a QP error (it holds a NAK, a timer check, an implied NAK or a re-read error)
  is passed over while the QP-error queue has no room; the picked write-back waits for room in
  the output queues it needs.
- Context requests: one per cycle; hold while ``m_ctx_req_ready`` is low.
- WQE re-read: one request in flight per job; ``s_rd_data_ready`` is low while the send CQE
  queue lacks room for the beats in the parse pipeline.

Waits between units
-------------------

A job holds its slot from allocation to its write-back; what it waits for on the way, and why
none of it can close a cycle with the units that drain this one:

- Context port, DMA read client, send CQE queue: the context cache, the DMA engine and the
  completion unit's CQE path (``omr_completion_cq``) take requests and CQEs without waiting for
  this unit's outputs.
- Wake and timer-command queues: the scheduler's wake input and the timer wheel's command input
  are grants of their arbiters, which wait for nothing of this unit (:doc:`sched`,
  :doc:`retx`).
- QP-error queue: the completion unit's QP error path takes a report only when it can queue that
  report's flush request, and its flush queue drains only as this unit takes flush requests, each
  into a free job slot (:doc:`cmpl`, "QP error path"). Four rules keep that loop open. (1) An
  event never takes the last free slot, so a slot that frees while a flush request waits goes
  to it. (2) A flush is taken into a free slot at once, even while jobs of its QP exist: its
  context read waits for them, not its acceptance. (3) A job that exists when a flush of its QP
  is taken reports no QP error (its decision and its write of words 9 and 15 are otherwise
  unchanged): the completion unit sends a flush only after it has set the QP's error state, so
  such a report would only be absorbed into the open episode (or repeat a flush that completes
  nothing twice). So the jobs a flush waits for never need room in the QP-error queue. (4) The
  write-back pick passes over the jobs whose decision may be a QP error while the QP-error queue
  has no room, so a job that needs none (a flush job, an ACK job, a job of (3)) is never held
  behind them.

  Hence a flush job always ends: it needs no output queue, and the older jobs of its QP it
  waits for need only the context port, the DMA read client, the send CQE queue and the wake
  and timer-command queues, all drained without waiting for this unit, and by (4) their
  write-backs and its own are never held behind a QP error. While the completion unit waits on
  a flush request, either a slot is free and the flush is taken, or every slot is held; events
  hold at most ``NJOBS - 1`` of them, so a flush job holds one, and when it ends its slot goes
  to the waiting flush by (1). So the completion unit's flush queue always drains, its QP error
  path takes every report in turn, and the QP-error queue drains: a job holding a QP error
  waits for a bounded time, and ACKs of other QPs wait only for a free slot.

Latency
-------

(Figures by construction, counted from the RTL; not measured.) ACK header accepted to context
read request valid: 3 cycles. Context response to the WQE re-read request valid: 4 cycles
(settle, walk pick, two request stages). First data beat to send CQE valid: 3 cycles. Last beat
of the walk to the write-back request valid: 3 cycles; wake, timer command and QP error valid
one cycle after the write is accepted. Read responses: stop beat to the decision to the placement
unit valid 3 cycles; a merged response's classification starts 2 cycles after the result of the
one before it in its job (advance, then the pick), and its decision is valid 3 cycles after that,
so a job classifies one merged response every 4 cycles.

Pipelining (400 MHz)
--------------------

No RAM is used: the job table is flops. The release step keeps the loop to one stage: the job's
``una_wqe_psn``, ``ubx`` and ``sq_done`` selected by the beat's tag, the sum ``una_wqe_psn +
span`` and the three-operand comparison with ``ubx`` in parallel; the span (length minus one,
shifted by the MTU, plus one) is computed one stage earlier. ``ubx`` is a register per job. The
re-read's segment count and its address are two separate stages.

Per-QP on-chip state
--------------------

None: zero bits per QP in both configurations, no array indexed by QPN and no init walk. All
per-QP state is in context words 9 and 15; the job table holds ``NJOBS`` QPs being worked on.
With 8 jobs at enclosure-100g the unit measured 20,649 cells and 4,666 flop bits (before the
two flags per job of the implied NAK and of a later flush; not measured since). The QP notice
adds no per-QP state: an ended bit per job, and a copy of the QPN with an ended bit per entry of
the two input buffers, the four output queues and (``READ_RESP`` 1) per placement slot.

Events
------

``evt[7:0]`` (registered, index 72 + bit):

=== =============================================================================================
Bit Counts
=== =============================================================================================
0   ACK accepted (merged or new job)
1   NAK accepted (sequence error, invalid request, remote access or operational error)
2   RNR NAK accepted
3   response dropped: QP not in ready-to-send, or its job ended by a QP notice (the
    ``QP_STATE`` drop of this unit)
4   WQE released (success or flushed)
5   MSN check failed (above)
6   replay decided (``replay_seq`` stepped)
7   timer fire accepted
=== =============================================================================================

Synthesis (unit alone)
----------------------

Yosys ``read_slang`` of the unit's files with ``-G CONFIG=n``; ``synth -run :fine -flatten``;
``techmap``; ``opt -fast``; ``stat`` (generic cells, flops counted among them; TMPDIR=/tmp):

============== =========== ========= =========================================================
Configuration  Cells       Flop bits Memories
============== =========== ========= =========================================================
enclosure-100g 67,524      14,850    none (32 jobs in flops; the 4-entry queues in flops)
boot-25g       13,015      3,046     none (4 jobs)
============== =========== ========= =========================================================

The enclosure-100g figures are from before the fixes of the input pick, the wake rule and the
flush's ``una_wqe_psn`` (boot-25g then measured 12,985 cells); boot-25g was measured again after
them (``synth -flatten -run :fine; techmap; opt -fast; stat``). With ``NJOBS`` 8 at boot-25g the
unit measured 20,511 cells and 4,682 flop bits, and a private copy of the unit bench's
``tput_boot`` with 8 slots 5.86 cycles per ACK (4 slots: 11.06; target at most 5): still a miss,
and about 43,000 ASAP7 cells, past one 40,000-cell layout run, so the unit's boot-25g default
stays 4 jobs. ``omr_top`` sets 16 at boot-25g (measured on this tree's unit: 8 jobs 21,464
cells and 4,660 flop bits, 16 jobs 36,980 and 7,912, about 78,000 ASAP7 cells; a private copy
of the bench's ``tput_boot`` with 16 slots took 4.63 cycles per ACK, within the 5; the bench's
``tput_boot16`` runs that configuration: 4.63). With 48 QPs
of one-packet 64-byte Writes (``top/sched_drr_boot``) ACKs arrive about every 59 cycles, so 8
jobs keep up only while a job takes at most about 470 cycles; a job's context read misses the
16-entry context cache most of the time and its WQE re-read shares the 8 outstanding DMA reads
with the context fills and the gathers (per-job latency not measured). With 8 jobs the run was
at the edge: it passed on a tree without the later DMA engine, timer and completion changes,
and failed after them with 71 ACKs dropped as ``BUF_FULL`` (the response queue's 64 headers
full), although the DMA engine's read throughput in the run was unchanged (13,167 read bursts
and 97,727 beats against 13,267 and 98,471; A's TX 7.37 against 7.49 Gb/s). With 16 jobs it
drops none.

With the parameters ``make synth`` uses (``READ_RESP`` 1, and ``NJOBS`` 16 at boot-25g as
``omr_top`` sets it; ``syn/units.txt``), the flow above measures 128,063 cells and 22,466 flop
bits at enclosure-100g and 65,109 cells and 11,594 flop bits at boot-25g; the merged Read
responses account for about 2,900 and 1,400 of those flop bits (the stop WQE kept per job, the
waiting responses per job, the slot table). The longest path of the boot-25g netlist after
``abc`` to generic gates (``ltp -noff``) runs from the input register through the job table's
merge select and write-back pick to the decision's request register: 102 gates.

At about 2.1 ASAP7 cells per generic cell (the Synthesis document's rule of thumb) boot-25g
comes to about 27,300 cells, within the 40,000 of one layout run. The design before this one
(per-QP multi-queue) measured 12,584 cells, 3,066 flop bits and 909,312 memory bits at
enclosure-100g. Not run: the layout flow. The path most at risk at 400 MHz is the
write-back pick: input register, QPN match (a job merged into in the cycle is not picked),
priority encoder, the job's fields, the decision (``una_psn`` comparison, ``next_psn``
comparison, the case priority), the queue room checks and the request register's load; a
register stage after the pick would cut it (not built).

``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1 build/syn ack``; ``NJOBS``
16, ``READ_RESP`` 1, as ``syn/units.txt`` gives), with the QP notice: 106,967 cells, 11,889
flip-flops, no macros, 13,102 um\ :sup:`2`; worst setup slack on core_clk -1,433.5 ps at the
slow corner before placement, 203 failing endpoints, the worst path from the input
``rdq_free_valid`` through the job table ``u_jobs`` to the decision register
``u_decide.creq_w15_reg`` (logic depth); combinational input-to-output paths -737.8 ps
(``rdq_free_valid`` to ``m_rdq_alloc``, 4 failing endpoints). The tree before the QP notice,
synthesized again on the same machine, gave its figures unchanged: 106,579 cells, 11,643
flip-flops, 12,995 um\ :sup:`2`, -1,353.5 ps on the same path, -734.0 ps through. The notice's
logic is not on that path (its only term there is the job's ended bit, a register, in the
write-back request): the slack of that endpoint moved with changes elsewhere in the unit, -1,285.8
ps and -1,351.1 ps for two earlier states of this change and -1,433.5 ps for this one, whose
differences from them are off the path (the write-back free applied as a mask of the phase, the
request register's ended bit loaded without the write-back decision). The phase registers'
worst path (the same start, through ``omr_ack_decide``'s load back to ``u_jobs.ph_reg``): -1,327.7
ps before, -1,333.0 ps now; the request register's ended bit +184.0 ps, the input buffers' ended
bits +465.2 ps (endpoint slacks read with a timing script outside the repository). Enclosure-100g
was not run through the flow.

Not built
---------

- Selective-repeat NAK bitmaps: a sequence NAK names only its PSN; the replay rule (Go-Back-N or
  selective repeat) is the segmenter's.

Verification status
-------------------

QP notice ("QP notice" above), on the current RTL: ``top/ack_recreate_flush_boot`` passes, also
with seeds 2 and 3 run by hand (an
ACK job re-reading the send queue and a flush waiting behind it when the QP is created again:
words 9 and 15 keep firmware's line, no CQE of the new life's WQEs); before the rule it failed
(``RECREATE_FLUSH``: the ACK job's write-back replaced the new line's words 9 and 15 and the
flush completed a WQE of the new life with status 8). With the rule these pass as well:
``top/retx_gbn_boot``, ``top/retx_sr_boot``, ``top/retx_exhaust_boot``,
``top/retx_exhaust_many_boot``, ``top/retx_arm_lost_boot``, ``top/read_resp_boot``,
``top/read_dup_boot``, ``top/read_dup_release_boot``, ``top/read_dup_release_sr_boot``,
``top/read_req_directed_boot``, ``top/read_req_random_boot``, ``top/read_req_lossy_boot``,
``top/read_long_loss_boot``, ``top/read_long_loss2_boot``, ``top/read_long_linerate_loss_boot``,
``top/read_fence_sr_boot``, ``top/read_after_write_boot``, ``top/read_gather_err_boot``,
``top/read_recreate_boot``, ``top/read_recreate_wrap_boot``, ``top/read_recreate_old_boot``,
``top/read_recreate_live_boot``, ``top/read_recreate_stop_boot``, ``top/read_reset_stop_boot``,
``top/read_recreate_race_boot``, ``top/read_recreate_race_fifo_boot``,
``top/read_recreate_race_early_boot``, ``top/write_basic_boot``, ``top/write_random_boot``,
``top/rdsmoke_boot`` and ``top/rdsmoke_mix_boot``; the unit bench's runs (the notice held idle)
pass as before, ``tput_boot`` still missing its target (14.48 cycles per ACK). No run yet
reaches an ended response job, an ended placement slot's report, an ended input-buffer entry or
an ended output-queue entry, nor a notice in the cycle of a write-back load; the bound checkers
``omr_ack_jobs_chk`` (no read, re-read, write-back, CQE or merge for an ended job) and
``omr_ack_outq_chk`` (an offered entry is never dropped) run in every run above.

Read responses (``READ_RESP`` 1) are reached only by the top-level runs. On the current RTL (merged
Read responses, the implied NAK at ``e + 1``) these pass: ``top/read_long_linerate_enc`` (a 256 KB
Read at MTU 1,024 delivered at 100 Gb/s with 20-cycle DRAM: 256 responses accepted, none dropped as
``BUF_FULL``), ``top/read_long_loss_boot`` (one lost response of 30: 11 implied NAKs, one shortened
``READ_REQ``), ``top/read_req_directed_boot``, ``top/read_req_random_boot``,
``top/read_req_random_enc``, ``top/read_req_lossy_boot``, ``top/read_resp_boot``,
``top/read_dup_boot``, ``top/read_dup_release_boot``, ``top/read_dup_release_sr_boot``,
``top/read_fence_sr_boot``, ``top/read_after_write_boot``, ``top/read_resp_enc``,
``top/read_gather_err_boot``, ``top/rdsmoke_boot``, ``top/rdsmoke_enc``, ``top/rdsmoke_mix_boot``,
``top/retx_gbn_boot`` and ``top/tput_64b_256qp_enc`` (4.28 cycles per packet);
``top/rdsmoke_loss_boot`` still ends on its cycle limit (a known failure, not analysed). No run
reaches an implied NAK at ``e + 1`` with ``retry_cnt`` above 0 (a replay's pass that loses its
first response), a response merged into a job that then finds its QP not in ready-to-send, or a
merge in the cycle the job's only waiting response becomes its head.

The unit testbench ``dv/tests/unit/ack_handler`` is written from this document, independently of
the RTL. Its 24 runs (26 with ``chk_read_enc`` and ``chk_read_boot``, which pass), both configurations, on the current RTL (the slot kept for flushes, the
check's merge rule, the walk's PSN count at a boundary behind ``una_wqe_psn``, the implied-NAK
episode): 23 pass; ``tput_boot`` misses its target (14.48 cycles per ACK against at most 5,
listed as a known failure; 11.06 before one of its 4 slots was kept for flushes; ``tput_enc``
2.47). The bench runs with ``READ_RESP`` 0 and sends a flush only to a quiet QP, so it reaches
neither the implied-NAK rule nor a flush taken while jobs of its QP exist. The rule "Replay pending"
("Timer") was added to the bench's model from this document together with the RTL change,
so that part of the model is not independent of the RTL: the bench plays the segmenter by setting ``replay_seen`` to ``replay_seq``
at a wake with ``kick`` (at ``+take_pct`` of them; 100 unless set), and the runs ``pending_enc``
and ``pending_boot`` (timeouts only, 30 %) reach a timeout with the replay pending; with the
rule removed in a copy of the RTL (every due timeout counted), ``pending_boot`` fails on
``ACK_WRITE`` (``replay_seq`` stepped by a timeout the model does not count). Before the
last three fixes
it found: the input changing its pick while its skid buffer waited; a wake sent by a job whose
case is an RNR NAK, a replay or a QP error when it had released WQEs; the flush job advancing
``una_wqe_psn``. After those fixes ``make lint`` and ``make elab`` are clean, and the top-level
runs ``top/write_basic_boot``, ``top/write_imm_boot`` and ``top/write_random_boot`` pass;
``top/tput_64b_256qp_enc`` ends on its progress watchdog with the last Write of 69 QPs without a
send CQE, the same way at the merged commit before the fixes (listed as a known failure; cause
not found). Earlier runs, before that testbench:

- Verilator ``--lint-only -Wall`` of the unit alone and ``make lint`` (whole design), both
  configurations; Yosys figures above.
- A private smoke bench (outside the repository), both configurations, with the bound checkers
  ``omr_ack_handler_chk``, ``omr_ack_jobs_chk``, ``omr_ack_decide_chk``, ``omr_fifo_sync_chk``
  and ``omr_skid_buffer_chk``: eight QPs with 40 WQEs each (1 to 3 segments, 0 to 3 MTUs,
  random signaling; one QP with an MTU code above ``MAX_MTU``; a PSN start just below the wrap
  and an SQ index just below its wrap, WQEs across the ring's end), a context model with random
  latency and ready, a DMA model with random ready; random cumulative ACKs back to back across
  QPs (merges); then a sequence NAK, two timeouts (the second past the retry limit: ``qperr`` 6),
  a timeout with nothing outstanding (dropped), an RNR NAK, its RNR fire (replay with kick), a
  second RNR NAK past the limit (``qperr`` 7), a remote access NAK (``qperr`` 4), flushes of two
  QPs (error CQEs of every WQE up to ``sq_pi``, the first with the cause), an ACK to an errored
  QP (dropped), an AXI error on a re-read (``qperr`` 8, nothing released), an ACK and a timeout
  fire of one QP presented in the same cycle (no replay), an ACK with a wrong MSN (counted once).
  Checked: every CQE's QP, wr_id, index, length and status in order, no CQE missing or extra,
  the final ``una_psn``, ``una_wqe_psn``, ``sq_done``, ``msn_done``, retry counts and
  ``replay_seq`` in the context model, the QP error statuses, the MSN event count.
- ``make lint`` and ``make elab``, both configurations: clean.
- ``unit/dma_engine`` (six runs, three read clients as written): pass.
- Top-level runs, all passing: ``top/write_basic_boot``, ``top/write_imm_boot``,
  ``top/write_random_boot`` (and seeds 3 and 4 by hand), ``top/write_random_long_boot``,
  ``top/write_basic_16sge_boot``, ``top/write_backpressure_boot``, ``top/write_basic_enc``,
  ``top/lat_ack_enc`` (55.04 cycles), ``top/tput_64b_256qp_enc`` (4.19 cycles per packet,
  2,048 packets). Two earlier states of this design failed them and were fixed: the span used
  the QP's MTU code without the segmenter's ``MAX_MTU`` clamp and the covered test was modular
  (a never-written segment read as a WQE with a huge length was released: a garbage CQE in
  ``top/write_random_boot``); with 8 jobs at enclosure-100g ``top/tput_64b_256qp_enc`` ended
  on its watchdog with the last WQE of 46 QPs uncompleted. Not run: the other top-level runs
  (error injection, resets, the remaining enclosure-100g runs).
