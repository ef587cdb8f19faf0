Completion unit
===============

The completion unit (``rtl/cmpl``, top module ``omr_completion``) owns the CQ contexts, writes
send and receive CQEs into the CQ rings through the DMA completion write client, moderates the
eight interrupt vectors, keeps the asynchronous error event queue (on chip, or a ring in DRAM)
and runs the QP error path: it merges the QP error reports of the other units, sets the QP's
error state in its context, writes one asynchronous event and sends one flush request to the
requester ACK handling per error episode.

Structure and pipeline
----------------------

::

   s_scqe --> [send queue, 4] ------+
                                    |  S0: arbitrate    S1: check and      S2: address,
   s_rcqe --> [receive queue, 16] --+---> read CQ ---->  update context --> CQE image --> [out 4]
              head waits for        |     context RAM    (RAM write,                        |
              scatter_done_seq      |                    bypass)                            v
   s_cqcmd -------------------------+                      |  |                omr_completion_wr
                                              m_cqrsp <----+  +--> event queue   | req, data beats
                                                                                 | outstanding [32]
                                                      irq[7:0] <-- moderation <--+ write responses
                                                                                 ^
   s_qperr[5] --> merge --> E1: episode table --> E2: m_ctx_req (set error state) |
                                                      then event --> event queue --+ (ring entries
                                                      and m_flush --> ACK handling    share the
                                                                                      write client)

=============================== ================================================================
Module                          Function
=============================== ================================================================
``omr_completion``              top: the output queue (4 entries) between S2 and the write-out,
                                the submodules, the event bits
``omr_completion_cq``           input queues, S0/S1/S2 pipeline, CQ context RAM, init walk, CQ
                                events (overflow, invalid CQ)
``omr_completion_qperr``        QP error path: report merge, episode table, error state write,
                                event, flush queue
``omr_completion_out``          write sharing (CQEs, event queue entries), and the three below
``omr_completion_wr``           write requests and data beats, outstanding-write queue
``omr_completion_irq``          per-vector moderation by count and timer, status, ``irq``
``omr_completion_aeq``          asynchronous error event queue (16 x 32 bit on chip, or the
                                ring in DRAM), write error event queue and its credit,
                                ``CQ_ERR`` status
=============================== ================================================================

- **S0** chooses one request per cycle: a CQ command first, otherwise the send or receive queue
  head in round robin. The receive head is eligible only when ``scatter_done_seq`` (registered)
  has reached its ``wait_seq``: ``(scatter_done_seq - wait_seq) mod 2^16 < 2^15``. A CQE is issued
  only with an output-queue credit and, with the event ring enabled, only while the event queue
  has two free entries (section "Asynchronous error event queue"). The CQ context is read from
  RAM.
- **S1** takes the context (from the RAM, or from the word written by the previous request when
  it was for the same CQ: the one-read-one-write RAM returns the old word in that cycle), checks
  the CQ and writes the updated context back. For a CQE: an out-of-range or disabled CQ drops it
  (invalid); a full CQ (``pi - ci >= 2^log_size``) or a CQ already marked overflowed drops it and
  sets the overflow flag; otherwise the producer index advances. Commands: create (base, size,
  vector, interrupt enable, enabled, indices and overflow cleared), destroy (enabled cleared),
  set consumer index, read (answer on ``cqrsp``, no write).
- **S2** adds the slot offset to the base (48-bit add) and builds the 32-byte CQE with the owner
  bit ``!pi[log_size]`` (1 on the first pass of the ring), then pushes it into the output queue.

The credit counter (the output queue's 4 entries) is taken at S0 and returned when the queue
pops or S1 drops the CQE, so S1 and S2 never stall and the RAM pipeline needs no hold logic.

CQ context
----------

``omr_ram_1r1w`` of ``NUM_CQ`` words of 85 bits: base[47:5] (43), log_size (4), vector (3),
irq_en, enabled, overflow, producer index (16), consumer index (16). After reset an init walk
writes zero to every word (``NUM_CQ`` cycles, 1,024 in enclosure-100g); ``init_done`` then rises
and requests are served. The specification's CQ context lists a 5-bit log_size; with 16-bit
indices and the full test ``pi - ci == 2^log_size`` the largest ring is 2^15 CQEs, so the field is
4 bits here (``CQ_LOG_SIZE`` 0 to 15).

CQE write-out and ordering
--------------------------

``omr_completion_wr`` issues one 32-byte write request per CQE and its data (one beat at
``DATA_W`` 512, two at 128; packed, CQE byte 0 first) on independent handshakes, and pops the
output queue when both are done. Each issued request records ``{cqn, irq_en, vector}`` in an
in-order queue of ``MAX_WR_OUT`` entries (32; 8 in boot-25g); a full queue holds new requests.
Each write response pops it. A CQE counts towards its vector's interrupt only when its write
response has arrived, so the CQE is in memory before the interrupt. An error response reports
the CQN (``CQ_ERR.write_err``, event queue code 3). The output queue's head is presented only
while the write error queue has a place for the event the CQE may raise (section
"Asynchronous error event queue", write error events).

A receive CQE is written only after its message's payload writes have their responses: the
responder numbers its scatter requests like the DMA engine's ``scatter_done_seq`` and gives the
count after the message's last write as ``wait_seq``. Receive CQEs wait in their own queue, in
order, so send CQEs (``wait_seq`` ignored) never wait behind them. CQEs of one CQ leave S0 in the
order of each queue.

Overflow
--------

A CQE for a full CQ is dropped, never written over an unconsumed entry. The CQ's overflow flag is
set (readable through ``CQ_CMD`` read in ``CQ_STATE.overflow``), the sticky ``CQ_ERR.overflow``
bit and its CQN are set for every drop, and one event-queue entry (code 1) is written on the
first overflow of the CQ; later CQEs for the CQ are dropped until it is created again. A CQE for a
disabled or out-of-range CQ is dropped and reported each time (``CQ_ERR.invalid``, code 2).

Interrupts
----------

Per vector: a pending count (saturating at 255) and a timer that counts units of the shared
moderation time base from the first pending CQE. The vector fires when the count reaches
``cfg_irq_mod_count`` (0 means 1) or the timer reaches ``cfg_irq_mod_timer`` (0: no timer);
firing sets the status bit and clears count and timer.

Time base: one counter for all vectors, a registered pulse every ``cfg_irq_mod_tick`` core_clk
cycles (``IRQ_MOD_TICK``, 16 bits; 0 and 1 mean every cycle, the reset value 1 keeps the timer in
cycles). A vector's timer advances on each pulse while CQEs are pending, so the first unit ends
at the next pulse: the timer fires between ``(timer - 1) * tick + 1`` and ``timer * tick``
cycles after the first pending CQE (plus the one-cycle compare). The longest hold is
65,535 x 65,535 cycles, 10.7 s at 400 MHz; ``tick`` 400 gives 1 us units and holds up to
65.5 ms, the millisecond-scale holds of the requirements (Completion unit). The time base costs
one 16-bit counter and compare; the per-vector timers stay 16 bits. ``irq[v]`` is the registered AND of status and ``cfg_irq_enable[v]``; status bits are
cleared by ``cfg_irq_clear`` (``IRQ_STATUS`` write 1 to clear; a fire in the same cycle wins).
CQs created with ``irq_en = 0`` are polled and do not count. There is no per-CQ arm or solicited
event filter.

Asynchronous error event queue
------------------------------

Events are ``{code[7:0], id[23:0]}``. Codes: 1 CQ overflow, 2 CQE for an invalid or disabled
CQ, 3 CQE write error (id = CQN), 4 QP error (``id[15:0]`` = QPN, ``id[23:16]`` = the CQE status
code of the report that opened the flush episode, 8 local DMA error for the reports built here),
5 QP context lost (the same id; the QP's context line cannot be read or written, so no CQE of
its WQEs follows: section "Flush outcomes").
Three sources: the context stage (codes 1 and 2, taken at once), the write
responses (code 3, in a write error queue of ``MAX_WR_OUT`` entries until a free cycle) and the
QP error path (a valid/ready stream, taken when neither of the others pushes). Every event
enters one 16-entry queue.

Two destinations, chosen by ``AEQ_CFG.enable``:

- **On chip** (enable 0, the state after reset): the 16-entry queue is the destination, read at
  ``AEQ_DATA``, popped by ``AEQ_CTRL.pop``. An event that finds it full is lost and sets
  ``AEQ_STATUS.lost``; this holds for a QP error event too, which the queue takes in the cycle
  it is offered, so a queue that firmware does not pop never holds the QP error path (the QP's
  state write and flush proceed, and the context cache's reports keep flowing).
- **Ring in DRAM** (enable 1): ``2^AEQ_CFG.log_size`` entries of 32 bytes at ``AEQ_BASE``, which
  must be aligned to the ring's size (the entry address is the base ORed with the slot, no
  adder). The 16-entry queue then only stages events for the ring write (``AEQ_DATA`` shows no
  entry and ``AEQ_STATUS.count`` reads 0): its head takes the slot of the producer index
  (``AEQ_PI``; set to 0 by every write of ``AEQ_CFG``) with the owner bit ``!pi[log_size]`` (1 on
  the first pass, as CQEs) into a one-entry write register (event word, owner bit and slot; the
  address is formed at the output) and is written through the DMA completion write client,
  taking turns
  with the CQE output queue at entry boundaries (``omr_completion_out``; a presented request
  never changes). When its write response arrives the entry raises the queue's own interrupt
  vector ``AEQ_CFG.vector``, moderated like the CQ vectors (firmware gives the queue a vector no
  CQ uses). Firmware consumes entries by the owner bit and writes its consumer index to
  ``AEQ_CI``. Overflow: a queue head that finds the ring full (``pi - AEQ_CI >= size``) is not
  written, so no unread entry is overwritten, and sets ``AEQ_PI.overflow`` (sticky); the entries
  already in the ring have raised the vector, so firmware is interrupted and finds the flag. An
  error response to an entry write sets ``AEQ_PI.write_err`` (no further event: it could fail the
  same way). ``AEQ_CTRL.clear_lost`` clears ``lost``, ``overflow`` and ``write_err``. No event is
  lost while the ring has room: a QP error event waits (its handshake) for room in the staging
  queue; a CQ event (codes 1 and 2) always finds room, because the context stage issues a CQE
  only while the queue has two free entries (the CQE raises its event at S1, the cycle after its
  issue, and one other event may enter first; the queue's level is a register, so the check is
  one compare); a write error event (code 3) always finds a place in the write error queue,
  where it waits for room in the staging queue (section "Write error events" below). The
  staging costs nothing while the ring keeps up: it holds the context stage only while 15 or
  more events wait for their ring writes.
- A change of ``AEQ_CFG.enable`` applies to the events still in the queue: firmware changes the
  destination while the queue is empty.

The entry format is in the Data structures document, "Asynchronous event queue entry".

Write error events. Each CQE write raises at most one event (code 3, its CQN) when its write
response is an error, and the responses are taken as they arrive (they are never held: the
DMA engine's records of the completion client retire only as its responses are taken, and the
ring's own entry writes go through the same client). The events wait in a first-in first-out
queue of ``MAX_WR_OUT`` entries (32; 8 at boot-25g) of ``CQN_W`` bits, which a credit keeps from
overflowing: a counter holds the CQE writes started and not yet answered plus the events in the
queue; a CQE head is presented to the write-out only while the counter is below
``MAX_WR_OUT``, and its place is taken when the head is written. An error response moves the
place from the write to its event (the counter is unchanged); a success response, or the
event's move into the staging queue (or its loss on chip), frees it. The counter is a register
compared with a constant, so the check adds nothing to the write-out's path. The queue drains
into the staging queue, which drains by ring writes; a CQE head without a place is not
presented, so the write selection turns to the ring's entry writes, which free places: no cycle
closes, and a held CQE waits only while events wait for the ring's writes. On chip the queue
drains at once (an event that finds the on-chip queue full is lost and counted, as any other).
In the usual case (no write errors) the counter follows the outstanding CQE writes, which the
outstanding-write queue bounds to the same ``MAX_WR_OUT``, so it holds no CQE.

QP error path
-------------

``omr_completion_qperr`` takes QP error reports ``{qpn, status[8]}`` on five valid/ready streams
(index ``OMR_QPERR_*``): 0 context cache (failed fill, write-back failed every retry; status 8),
1 segmenter (WQE load failed: descriptor refill error or a WQE failing its checks; status 8),
2 TX frame builder (a request or read-response frame's gather got SLVERR or DECERR; status 8),
3 responder (scatter write error on its own QP), 4 requester ACK handling (retry and RNR exhaustion, remote
error NAKs). Every source holds its report until the merge takes it, so no report is lost:

- Segmenter: a stopped WQE load (refill error, status 8; a WQE whose SGE sum is short of its
  length, status 1 local length error; any other failed check, status 8) marks a report pending
  in the turn's slot; the slot's turn done waits until the report has moved into the
  segmenter's output register, which holds it (valid/ready) until taken. At most one report per
  slot is pending, so a slow completion unit holds only the turns that stopped on an error.
- TX frame builder: each accepted command holds a word of its class's frame ring (request:
  ``REQ_FRAMES + 4``, 12 at boot-25g, 68 at enclosure-100g) until its frame has left and its
  report, if its gather got SLVERR or DECERR, has been taken; a command is accepted only with a
  word free, so no report is lost. Only a run of error reports that the completion unit has not
  taken holds the builder's input of that class.
- ``omr_top`` keeps a four-entry queue (``omr_fifo_end``: a reset notice drops the QP's reports
  held but the one presented) between each of these two sources and the completion
  unit; its ready goes back to the source (back-pressure), so the queue only decouples.

**Flush episode.** The first report of a QP that has no open episode opens one: it (1) sets the
QP's error state with one posted write of context word 0 through the completion unit's context
client port (``OMR_CTXC_CMPL``) with the context cache's set-bits operation (``3'b011`` ORed into
the state field gives the error state from reset, init and ready-to-send; a concurrent firmware
write of word 0 is not lost), (2) once the context cache has accepted that write, queues one
asynchronous event (code 4, the QPN, the cause) and one flush request ``{qpn, status}`` with the
report's status as the cause. Every later report of that QP while its episode is open is
absorbed (no write, no event, no flush), except status 3 (``WR_FLUSH``: work posted to an errored
QP, reported by the segmenter), which queues a flush with status 3 only. An episode is held in
an ``EPI_ENTRIES`` (8) table of QPNs in flops; it closes at a QP notice of its QP (firmware's
write of context word 0 through the register file, any state, observed on the ``qpcfg`` stream;
served the cycle after the notice, below) or when its entry is replaced by a ninth episode
(oldest first). A report of the context cache
(source 0: the context line could not be read, or its write-back failed every attempt) does not
enter the merge: it takes a register of its own and queues one event with code 5 (QP context
lost), nothing else (no state write, no flush, no episode): the QP's line is the cache's error
line (the error state, ``sq_done`` = ``sq_pi`` = 0), so the state write would be dropped and the
flush would complete nothing. Firmware learns that the hardware cannot complete the QP's WQEs.
This report never waits for the context cache or the ACK handling: were it to wait behind a
state write (which needs a cache credit) or a flush (whose context read needs a fill), the
cache's fills, whose error reports wait here, would close a cycle with them. E2's event goes
before it when both are ready. A report of another source opens an episode as above, also
after a context cache report: a state write (dropped on the error line), an event with code 4
and a flush that completes nothing, since the ACK handling's flush completes from the QP's
``sq_done``. Because the event and the flush wait for
the context cache to accept the state write, every context read of the QP issued after the flush
(the ACK handling's included) finds the error state.

**Flush stream** ``m_flush`` (valid, ready, qpn, status[8]) to the requester ACK handling (and,
as its flush notice, to the doorbell scheduler: ``omr_top`` forks the stream), from a
four-entry queue: the ACK handling completes the QP's WQEs from ``sq_done`` up to ``sq_pi``
(context word 11, written by the register file on every SQ doorbell) in order with error CQEs,
the first with the cause and the rest ``WR_FLUSH`` (3) (Requester ACK handling document; run by
``top/axi_err_gather_*`` and ``top/axi_err_scatter_*``, which pass). What the flush reports when
the WQEs or the context cannot be read is in "Flush outcomes" below.

**QP notice: reports of a QP's earlier life.** A QP created again shares nothing with its earlier
life (Architecture document, "QP notice"): an error report of the earlier life that the unit
still holds when firmware starts the re-creation must not open an episode on the new life (set
its error state, flush its WQEs, or absorb the new life's reports as part of an open episode).
The unit observes the notice with its ``state`` (``s_qpcfg_*``, one pulse per notice taken) in
the common notice register (``omr_qp_notice``): a notice taken in cycle ``T`` is served in
``T + 1``, where its QPN is compared with the QPNs the unit holds (registers only; none of these
compares is on the path of ``s_qperr_ready``). Any notice closes the QP's episode then. A notice
whose ``state`` is reset or init *ends* the QP's reports and flushes held in the unit:

- a report in E1 is dropped (where it waits, or as it moves to E2);
- a report a source offers in ``T + 1`` (raised before the notice, and held until taken by the
  valid/ready rule) is marked and dropped when the merge takes it; a report raised later is its
  source's own to end;
- a report in E2: its state write, if not yet accepted, is already raised on the context port
  and completes (valid/ready), then the report leaves E2 with no event, no flush and no episode.
  That write sets the error state in a line firmware writes again in the re-creation's next
  command (the whole line in the reset state, then word 0 ready-to-send). An event E2 pushes in
  ``T + 1`` itself goes out, and an event already in the event register goes out: the earlier
  life's error did happen and firmware may read it; neither changes the new life's state;
- a flush in the flush queue (four entries, each with a QPN copy and an *ended* bit): every
  queued flush of the QPN is marked ended, except the head when it is presented on ``m_flush``
  (valid raised: it completes, and the requester ACK handling's own ending covers it); a flush
  E2 pushes in ``T + 1`` enters ended. An ended flush is dropped when it reaches the head,
  without being presented.

A ready-to-send notice (the last step of a creation, or a class change) or an error one
ends nothing (a QP that firmware moves to the error state keeps its reports and flushes). A
context cache report (source 0, event code 5 only) is not ended: it changes no state.
The ended reports and flushes have no counter event (the unit's eight event bits are in use);
the bound checker counts each kind (``omr_completion_qperr_chk``, covers ``c_end_*``). A report
that a source sends after the notice is taken as usual: ending the reports still held in the
source units is theirs (Architecture document, "QP notice").

Flush outcomes
--------------

A flush reports every posted WQE of the errored QP exactly once, in send-queue order, as far as
the QP's state can be read. Three cases, by what can be read (the practice of commercial RDMA
NICs: an error completion carries the send-queue position, a WQE counter, so the driver
completes its own records when the hardware cannot read them; and a QP whose context is lost is
reported by an asynchronous event alone):

1. **WQEs readable** (the usual case: gather, scatter, remote and retry errors): one error CQE
   per WQE from ``sq_done`` to ``sq_pi``, signaled or not, in order: ``wr_id``, opcode and
   ``wqe_idx`` (the WQE's first segment) from the WQE, the first CQE with the cause, the rest
   status 3 (``WR_FLUSH``), flags 0.
2. **Send-queue ring unreadable** (the flush's re-read of the ring gets SLVERR or DECERR): the
   WQEs completed before the failing beat keep their CQEs (case 1); then *one* error CQE
   completes every WQE left, from ``sq_done`` up to ``sq_pi``: ``wqe_idx`` = ``sq_pi`` (the SQ
   index after the last WQE it completes), flags bit 2 (``WQE not read``, 0x04), opcode 0xFF,
   ``wr_id`` 0, ``byte_len`` 0, ``imm`` 0, the QPN, status = the cause if no CQE of the flush
   came before it, else 3. The driver completes every WQE it posted to the QP, not yet
   completed, whose first segment's SQ index lies before ``wqe_idx`` (modulo 2^16, half range):
   the first of them with the CQE's status, the rest with status 3. The QP's ``sq_done``
   becomes ``sq_pi``; ``msn_done`` is not advanced (the WQE count is not known; the QP is in the
   error state until firmware creates it again). A later flush (a doorbell after the error)
   reports its own WQEs the same way. No CQE is written when ``sq_done`` already equals
   ``sq_pi``.
3. **Context line unreadable** (the context cache's fill of the line got SLVERR or DECERR, or
   its write-back failed every attempt): the send CQ number, ``sq_done`` and ``sq_pi`` live in
   that line, so no CQE can be addressed. The report is the asynchronous event with code 5
   (``{0x05, cause, QPN}``), with no flush (a flush would find the context cache's error line,
   every word zero but the error state: ``sq_done`` = ``sq_pi`` = 0, and complete nothing). Firmware completes every WQE it posted to the
   QP with status 3 by itself after this event. The write-back is retried by the context cache
   (three attempts); the fill is not retried (Context cache document, "Errors": a DECERR is
   permanent, an SLVERR means the memory could not return the data, and the unit testbench of
   the context cache checks the error line after one failed fill).

Expected behaviour of the two top-level runs of these cases (checked by
``dv/tests/top/axi_err_test.sv``; both pass):

- ``top/axi_err_desc_boot`` (SLVERR on every read of the victim's send-queue ring, QP 8, two
  signaled one-segment Writes posted from SQ index 0, one doorbell with ``sq_pi`` 2): the
  segmenter's refill error opens the episode (state write, event ``{4, 8, 8}`` =
  ``0x04080008`` at ``AEQ_DATA``, flush with status 8); exactly one CQE in the victim's send CQ:
  status 8, flags 0x04, opcode 0xFF, ``wr_id`` 0, ``byte_len`` 0, QPN 8, ``wqe_idx`` 2,
  completing both WQEs; no success CQE; every other QP byte-exact.
- ``top/axi_err_ctx_boot`` (DECERR on every read and write of the victim's context line): no
  CQE of the victim's WQEs; at least one event ``{5, 8, 8}`` = ``0x05080008`` (one per context
  cache report of QP 8: its failed write-back and any failed fill), and no event with code 4 for
  QP 8 when the context cache's report is the first (the usual order: the line is evicted and
  its write-back fails before the victim's doorbell); no success CQE; every other QP
  byte-exact.

**An errored QP sends nothing more**: the segmenter reads word 0 at the start of each turn and
ends the turn (``STOPPED``) in any state other than ready-to-send, so the QP sends no packet in
any turn that starts after the state write; packets of a turn already running when the error is
reported (up to the turn's burst) are still sent.

Pipeline: round-robin merge of sources 1 to 4 into E1 (source 0 has its own register); E1
compares the QPN with the episode table (8 equality compares of ``QPN_W`` bits) and with E2 (an
episode opened there, and not ended by a notice, is not in the table yet), and drops an absorbed
report; E2 issues the context write and, when it is accepted and the event
register and flush queue have room, pushes them and updates the table. Three cycles from a
report to the flush plus the context cache's acceptance; one report per cycle when absorbed or
flush-only, one per two cycles when opening an episode.

Latency and throughput
----------------------

One CQE per cycle through S0 to S2 and, at ``DATA_W`` 512, through the write-out (one per two
cycles at 128). A send CQE request reaches ``m_wr_req`` 4 cycles after it is accepted when the
queues are empty. Timing per stage: S1 is RAM output, an 85-bit 2:1 bypass select, a 16-bit
subtract and compare, and the write-back select; S2 is one 48-bit add.

Events
------

``evt[7:0]`` (registered, index 80 + bit):

=== =============================================================================================
Bit Counts
=== =============================================================================================
0   send CQE written (issued to the write-out)
1   receive CQE written
2   CQE dropped, CQ full
3   CQE dropped, CQ invalid or disabled
4   CQE write error response
5   interrupt fired (any vector)
6   asynchronous event queued
7   cycle with the receive queue head waiting for ``scatter_done_seq``
=== =============================================================================================

Not built yet
-------------

- A retry of a failed context fill (see "Flush outcomes", case 3), and the CQN kept by an error
  report for a QP whose context is lost (only the event reports it).
- The shipped driver (``sw/omr_driver.c``) does not yet complete its records from a CQE with
  flags bit 2 or from an event with code 5.
- A WQE that fails a check other than the length (opcode, ``nsge``, ``nseg``) is reported with
  status 8.
- Counter events of the error path: the unit's eight event bits are all in use; event 6 counts
  every queued asynchronous event, QP errors included. Reports and flushes ended by a QP notice
  are not counted either (the bound checker covers them).
- Fatal DMA errors and context write-back poisoning as events of their own (a failed write-back
  is reported as a QP error of its QP by the context cache).

Verification status
-------------------

Run on the QP notice ending of the error path (this version): ``make lint`` and ``make elab``
clean on both configurations; boot-25g ``top/cq_overflow_boot``, the four ``top/aeq_full_*_boot``,
the seven ``top/axi_err_*_boot`` and the re-creation runs (``top/*recreate*``), enclosure-100g
``top/cq_overflow_enc``, ``top/axi_err_gather_enc`` and ``top/write_basic_enc`` pass (the three
listed re-creation runs fail with their known signatures). None of them is known to reach a
notice while the unit holds a report of the QP; the top-level tests of that case are written
separately from this design. A private smoke bench of ``omr_completion_qperr`` alone (outside the
repository, not part of ``dv/``; its bound checker on, with the flush queue shadow) ran the
cases of "QP notice" above: a queued flush of the QP behind the presented head dropped and never
presented, the head and the other QP's flushes delivered, the QP's event already pushed out; a
report in E2 with its state write raised: the write completes, no event, no flush, and the QP's
next report opens an episode; a report in E1 dropped; a report a source held offered at the
notice dropped when taken; a ready-to-send notice ending nothing: all as specified; on a copy
with the ending switched off, 8 of its checks fail. ``make
synth`` of the unit alone: boot-25g 46,675 cells (46,260 before), 8,833 flip-flops, no macros,
6,674 um\ :sup:`2`, worst setup slack on core_clk -22.1 ps (2 failing endpoints; -78.4 ps before),
still from ``u_cq/s1_idx_reg`` to the output ``s_qperr_ready`` (the notice's compares are not on
it), input-to-output -496.6 ps (``cfg_aeq_en`` to ``s_qperr_ready``, 55 endpoints); enclosure-100g
47,458 cells, 8,629 flip-flops, 16 macros, 11,087 um\ :sup:`2`, -59.7 ps (the CQ context RAM's
read register to ``s_qperr_ready``), input-to-output -528.4 ps (the same input and output). The
flush queue in flops replaces the four-entry FIFO, with a QPN compare per entry.

Run on the write error queue and its credit (this version): ``make lint-verilator
lint-slang`` and ``make elab`` pass on both configurations, and Verible's format check on the
changed files;
enclosure-100g ``top/write_basic_enc``, ``top/axi_err_gather_enc``, ``top/cq_overflow_enc``,
``top/irq_aeq_enc`` and boot-25g ``top/write_basic_boot``, ``top/write_basic_16sge_boot``, the
seven ``top/axi_err_*_boot`` runs, ``top/cq_overflow_boot``, ``top/irq_aeq_boot``,
``top/aeq_full_ctx_boot`` and ``top/aeq_full_ring_boot`` pass; ``top/aeq_full_qperr_boot``
fails with its listed signature (below). No top-level run gets a CQE write error with the ring
enabled. A private smoke bench of ``omr_completion_out`` alone (outside the repository, not
part of ``dv/``; boot-25g parameters, the FIFO and event queue checkers bound): the ring
enabled, write requests accepted on 15 % of cycles, 70 % of the CQE writes answered with an
error, CQ and QP error events besides, 400 CQEs; on four seeds every write error event (266 to
295 a run) reached the ring in response order, ``AEQ_STATUS.lost`` stayed 0 and every CQE was
written; the version before this change lost 60 and 66 of them on two seeds and set ``lost``.
Census (``synth -flatten -run :fine``), before and after: coarse cells 1,053 and 1,128 at
enclosure-100g, 1,029 and 1,081 at boot-25g; flip-flop bits 7,139 and 7,175, 6,961 and 6,993;
at enclosure-100g one more memory (the write error queue, 32 x 10, in the FIFO's RAM). The
new logic on a timing path: the credit's compare of a register with a constant, one AND into
the write selection, and the counter's update (a 4-input select of an add or subtract of 6
bits).

``top/aeq_full_qperr_boot`` traced from its waveform (boot-25g, before this change; the change
does not touch the on-chip path it runs): the unit took every send CQE request, QP error
report and flush in the cycle it was offered, and the three flushes completed 1,280 cycles
after the doorbells. The fourth QP's eight Writes (16,221 bytes, 28 frames) share the TX link
(1,102-byte frames, 87 core_clk cycles each) with the failed QPs' frames of the turns already
running (12 frames; the six whose gathers failed are dropped after their reads); its last
Write's last frame leaves the MAC at cycle 7,634 (doorbells at 4,225 to 4,242), its ACK reaches
the ACK handling 172 cycles later and its CQE request 46 cycles after that, taken at once. The
same run with no error injected (a private copy of the test) completes that Write 3,602 cycles
after the doorbells, against 3,622 with the errors: the run's bound of 2,048 cycles after the
flushes ends about 3,330 cycles after the doorbells.

Earlier, on the event queue as described above (QP error events taken at once on chip, the
queue staging ring events, the context stage's room check): ``make lint-verilator lint-slang
lint-format`` and Yosys elaboration of ``omr_completion`` alone pass on both configurations;
boot-25g ``top/write_basic_boot``, ``top/cq_overflow_boot``, ``top/irq_aeq_boot`` and the eight
``top/axi_err_*_boot`` runs pass, with the bound checker ``omr_completion_aeq_chk`` (no CQ event
meets a full staging queue and no QP error event is taken without room while the ring is
enabled), also after the context cache's reports got their own register (event only);
enclosure-100g ``top/write_basic_enc``, ``top/irq_aeq_enc``, ``top/cq_overflow_enc`` and
``top/axi_err_gather_enc`` passed before that last change and were not run again. The new top-level runs of a full on-chip queue and of a burst
into the ring are written separately from this design and were not part of this list. Census
(``synth -flatten -run :fine``, coarse cells) at boot-25g: 1,014 before, 1,023 after. Earlier
runs, on the version before this change (the unit has no testbench of its own; the top-level
runs below check it through the registers, the interrupt outputs and the memory model; the
expectations of ``top/axi_err_desc_boot``, ``_ctx_boot`` and ``top/irq_aeq_boot`` were written
from this document together with the RTL, not independently of it):

- ``make lint`` (Verilator ``-Wall``, slang, Verible format, register outputs) passes on both
  configurations.
- Top level, boot-25g: ``top/write_basic_boot``, ``top/regs_check_boot``,
  ``top/cq_overflow_boot``, ``top/axi_err_desc_boot``, ``_ctx_boot``, ``_gather_boot``,
  ``_scatter_boot``, ``_cmpl_boot`` and ``top/irq_aeq_boot`` pass. ``top/irq_aeq_boot``
  measured: count moderation (count 3) fires 7 cycles after the third CQE's write response at
  the memory; the timer (timer 4, tick 250) 946 cycles after the CQE (window 751 to 1,000 plus
  the response path), timer 2 at tick 1,000 after 1,542 cycles (window 1,001 to 2,000); each
  event ring entry (the CQ overflow event through the ring included) raises its vector 7
  cycles after its write response; the victim's events read at ``AEQ_DATA``: ``0x04080008``
  (descriptor client), ``0x05080008`` (context client). The requester ACK
  handling's unit runs (``unit/ack_handler/*``) pass, ``tput_boot`` as its known miss.
  Enclosure-100g: ``top/write_basic_enc``, ``top/axi_err_gather_enc``, ``top/cq_overflow_enc``
  and ``top/irq_aeq_enc`` pass (timer 4 at tick 250: 910 cycles; timer 2 at tick 1,000: 1,690).
- A private monitor bound into the top-level testbench (outside the repository, not part of
  ``dv/``) printed the error path's actions in the four boot-25g runs of the descriptor,
  context and gather clients: each victim (QP 8) got exactly one state write (word 0 went from
  ``...3002`` to ``...3003``, ready-to-send to error, by the set-bits write; for the context
  client the write met the error line and was dropped, the line already holding the error
  state), one flush request with status 8 and one event with cause 8, in that order; in the
  gather runs the victim's two further frame errors were absorbed by its episode. Those runs'
  scoreboards found every other QP's data and CQEs exact.
- A private smoke bench of ``omr_completion`` alone (boot-25g, with ``omr_completion_chk`` and
  ``omr_completion_qperr_chk`` bound): reports of one QP from three sources give one state
  write, one event and one flush; a ``WR_FLUSH`` report gives one more flush only; a QP
  configured again opens a new episode; the ring in DRAM gets entries at base + 32 x slot with
  the event word and owner bit, the third event of a two-entry ring sets ``AEQ_PI.overflow``
  and is not written, and the completed entry writes raise the queue's vector.

Census (Yosys ``read_slang``; ``synth -flatten -run :fine``: cells, flip-flop bits, ``$mem``
arrays; then ``opt -fast -full; techmap; opt -fast; abc; opt -fast``: generic gates),
``omr_completion`` alone, before (the unit without the error path and the ring) and after:

=================== ================== ================== ================== ==================
Figure              enclosure-100g     enclosure-100g     boot-25g           boot-25g
                    before             after              before             after
=================== ================== ================== ================== ==================
cells (coarse)      768                1,005              744                981
generic gates       17,950             20,566             18,122             19,762
flip-flop bits      6,825              7,093              6,705              6,923
memories            1024 x 85, 32 x 20 1024 x 85, 32 x    16 x 85            16 x 85, 8 x 6
                                       21, 8 x 14
=================== ================== ================== ================== ==================

The growth: the QP error path (about 780 gates at boot-25g: merge, episode table, E1/E2, flush
queue), the ring (producer index, full check, write register, about 1,000 more gates in
``omr_completion_aeq``) and the 256-bit write selection between CQEs and ring entries (about 550).
``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1``, the boot-25g half of ``make
synth SYN_UNITS=cmpl``, on the current unit): 46,260 cells, 8,810 flip-flops, no macros, 6,631
um\ :sup:`2`; worst setup slack on core_clk -78.4 ps at the slow corner before placement, 5 failing
endpoints, from the CQ stage register ``u_cq/s1_idx_reg`` to the output ``s_qperr_ready``;
combinational input-to-output paths -516.0 ps (``cfg_aeq_en`` to ``s_qperr_ready``, 55 failing
endpoints); enclosure-100g not run through the flow. Deepest new paths for 400 MHz: E1 (8 equality
compares of ``QPN_W`` bits and the E2 forward, then the decision register) and the ring's full check
(16-bit subtract and compare, then the push select and the producer index add).

Not run: a testbench of the unit against a model (the error path's episode rule under
concurrent reports, the event queue's interaction with CQ overflow events under load; the
ring's wrap and owner bit on the second pass are run by ``top/irq_aeq_boot`` with one event at
a time), a top-level run of CQE write errors while the ring's writes lag (write error events
waiting, CQEs held by the credit), the other enclosure-100g runs, and any test of the
two-entry pulse queues in ``omr_top`` filling up.
