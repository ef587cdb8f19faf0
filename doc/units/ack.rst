Requester ACK handling
======================

The requester ACK handling (``rtl/ack``, module ``omr_ack_handler``) keeps every QP's
outstanding WQEs, processes ACK and NAK headers from the RX parser, releases acknowledged WQEs,
asks the completion unit for send CQEs, keeps the acknowledgement state of the QP context
(words 9 and 15) and wakes the scheduler when a QP's window moved.

Parameters
----------

============== ================================================================================
Parameter      Meaning
============== ================================================================================
``CONFIG``     0 enclosure-100g, 1 boot-25g; sets the defaults below
``NUM_QP``     QPs, a power of two up to 16,384 (16,384; 64); ``QPN_W`` is its log2
``NUM_CELLS``  outstanding-WQE records shared by all QPs, at least ``2 * NJOBS`` (1,024; 128)
``NJOBS``      job slots, a power of two from 2 to 64 (8)
``WAKE_DEPTH`` wake FIFO entries, 1 to 16 (4)
============== ================================================================================

Ports
-----

All streams are valid/ready (:doc:`../architecture`, streams between units).

========================= ======================================================================
Port group                Use
========================= ======================================================================
``s_sent_*``              ``sent`` stream: ``qpn[QPN_W]``, ``last_psn[24]``, ``wqe_idx[16]``,
                          ``nseg[3]``, ``wr_id[64]``, ``opcode[8]``, ``signaled``,
                          ``byte_len[32]``. ``s_sent_ready`` is low during the init walk and
                          while no record is free.
``s_rxrsp_hdr_*``         ``rxrsp`` header: uses ``qpn``, ``opcode``, ``psn`` and ``synd[8]``.
``s_rxrsp_data_*``        ``valid``, ``ready`` (always 1), ``last``: beats are drained.
``m_ctx_req_*``,          context cache client port (client ``OMR_CTXC_ACK``): reads with
``s_ctx_rsp_*``           ``tag`` = job slot, writes of words 9 and 15 only; ``s_ctx_rsp_ready``
                          is always 1.
``m_scqe_*``              ``scqe`` stream to the completion unit.
``m_wake_valid``,         ``wake`` stream to the scheduler: ``qpn[QPN_W]``.
``m_wake_ready``,
``m_wake_qpn``
``m_qps_drop_valid``,     one pulse per response dropped because the QP is not in ready-to-send,
``m_qps_drop_qpn``        for the RX parser's drop record and ``QP_STATE`` counter.
``init_done``             the multi-queue's init walk is complete.
``evt[7:0]``              events, below.
========================= ======================================================================

In ``omr_top`` the wake stream drives the wires ``wake_valid`` and ``wake_qpn``; ``wake_ready``
is tied to 1 until the scheduler's wake input is connected, so every wake is taken and, for
now, ignored.

Outstanding WQE records
-----------------------

Each ``sent`` transfer (one per WQE) becomes a 148-bit record ``{byte_len, signaled, opcode,
wr_id, nseg, wqe_idx, last_psn + 1}`` appended to the QP's queue in ``omr_multi_queue``: one
queue per QP (``NUM_QUEUES = NUM_QP``), ``NUM_CELLS`` records shared by all QPs. The record is
written once into the multi-queue's cell RAM. The multi-queue is built with ``PEEK = 1``: a
request either looks at a queue's head without removing it or pops it
(:doc:`common_cells`, ``omr_multi_queue``), so a record that an ACK does not cover stays at the
head of its queue and no second (parking) queue per QP is needed.

Sent-record ordering. The segmenter releases a WQE's last packet command only after that WQE's
``sent`` record has been accepted here (:doc:`../architecture`, sent-record ordering), so an ACK
can never cover a WQE whose record is not yet held. This unit relies on it: it never looks for a
record that might still arrive. An ACK that covers only part of a WQE (a packet before its last)
releases nothing of that WQE and moves ``una_psn`` only.

Jobs and the merge rule
-----------------------

An ACK header with PSN ``p`` acknowledges every packet up to ``p``; a NAK (sequence error or any
other code) and an RNR NAK acknowledge the packets before ``p``: the boundary is ``p - 1``
(:doc:`../transport`, syndrome table). The unit keeps ``ub`` = boundary + 1 (the first PSN not
acknowledged). Each response is taken by a *job*; ``NJOBS`` job slots exist.

- A job *accepts merges* from its allocation until its write-back enters the context request
  register (or until it is dropped, below). At most one such job exists per QP.
- An ACK, NAK or RNR NAK for a QP with a job that accepts merges is merged into it in the cycle
  it reaches the job table: the job's ``ub`` becomes the later of the two (PSN order modulo
  2^24, half range), a NAK or RNR NAK adds one to the job's NAK count, and the job's response
  count grows by one. A merge that moves ``ub`` in any phase before the write-back makes the
  job look at its queue's head again, so no decision taken on the old boundary is kept.
- Otherwise the response takes a free slot (lowest index) as a new job.
- The input holds (``s_rxrsp_hdr_ready`` low for ACK/NAK headers) only when the response needs
  a new job and no slot is free, or when the QP's job already holds 255 responses (its response
  count is 8 bits). No ACK waits behind another QP's work.

Job processing
--------------

1. Context read: new jobs are loaded into the context request register one per cycle, after
   any write-back that is ready (write-backs first).
2. Context response (tag = slot): a QP not in ready-to-send turns the job into a drop: one
   ``m_qps_drop_valid`` pulse (and ``evt[3]``) per response in the job, one per cycle; nothing
   is written. Otherwise the job keeps ``una_psn``, ``sq_done`` and words 9 and 15 as read, the
   send CQ (word 4) and, as its una limit ``lim``, the context's ``next_psn`` (word 6). If the
   boundary is at or after ``una_psn`` the job starts releasing, else (a stale or duplicate
   response) it goes to its write-back.
3. Release: the job looks at its queue's head. A head whose ``last_psn`` is at or before the
   boundary (``last_psn + 1`` at or before ``ub``) is *covered*: it is released at once (a send
   CQE is requested if it is signaled, ``sq_done`` becomes ``wqe_idx + nseg``, ``lim`` becomes
   ``last_psn + 1`` if that is later), the job pops it and looks at the next head. An empty
   queue or a head not covered ends the releases. An ACK releasing ``k`` WQEs costs ``2k + 1``
   multi-queue requests.
4. Write-back: word 9 is written when the job acknowledged new packets or released a WQE, with
   ``una_psn`` = ``ub`` if ``ub`` is at or before ``lim``, else ``lim`` (only when the boundary
   is at or after the old ``una_psn``; else ``una_psn`` is unchanged), and the new ``sq_done``;
   the retry and RNR counts, the timer flag and the other bits are written back as read. Word
   15 is written when the job holds a NAK: ``nak_count`` plus the job's NAK count,
   ``retx_count`` as read. The mask has exactly the words written; a job that changed nothing
   writes nothing and sends no wake. The slot is freed when the write-back enters the request
   register.

Ordering:

- Per QP, a job's context read is issued after the previous job's write-back, through the one
  request register, and the context cache keeps a client's requests for one QP in order, so
  each QP's read-modify-write of words 9 and 15 sees the previous one.
- Send CQEs of one QP are requested in WQE order: only one job per QP releases at a time, and the
  multi-queue returns results in request order.
- The multi-queue requests of all jobs are served oldest job first (allocation order): the oldest
  job finishes and frees its slot, and the next ACK's context read overlaps the releases of the
  others. (Round robin would move all jobs in step and leave the context port idle while they
  release.)

ACK past every record (a peer's protocol error)
-----------------------------------------------

An ACK whose boundary is past every record held for the QP and past every PSN the QP has sent
cannot be told apart, when it arrives, from a legal ACK of packets of a WQE whose last packet is
still to be sent. The unit releases every record it covers (all of them) and limits ``una_psn``
to ``lim``: the later of the context's ``next_psn`` and the end of the last WQE it released. So
``una_psn`` never passes a PSN the context or a record accounts for as sent, the send window
never sees ``una_psn`` after ``next_psn``, and later ACKs are compared with the true state. A
legal ACK that arrives while the segmenter's turn has not yet written back ``next_psn`` is
limited the same way; a later ACK moves ``una_psn`` on. The limit is not counted as an error.

Wakes
-----

A wake carries the QP of a write-back of word 9 (``una_psn`` moved or a WQE released; a
response merged into a job gives one wake for the job) and is pushed into the wake FIFO in the
cycle the context cache accepts that write-back, so the segmenter's next context read sees the
new ``una_psn`` and ``sq_done``. A wake for the QP at the FIFO's tail, when that entry stays in
the FIFO after the cycle, is merged into it. A write-back of word 9 enters the request register
only when the FIFO has room for its wake and for the one of the write-back already there, so a
wake is never dropped; a full FIFO (``m_wake_ready`` low) holds write-backs only.

Stalls
------

Exhaustive list of what holds what:

- ``s_rxrsp_hdr_ready``: low for an ACK/NAK header when the input register is full and the job
  table cannot take its response (no free slot, or the matched job holds 255 responses).
  Other headers are always taken.
- ``s_sent_ready``: low during the init walk and while no record is free.
- Write-back of word 9: waits for wake FIFO room (only while ``m_wake_ready`` is low).
- Context request register: one request per cycle; holds while ``m_ctx_req_ready`` is low.
- Head look-ups wait for a send CQE credit (the 4-entry CQE queue; a credit is taken per
  look-up and returned when it requests no CQE or when the CQE leaves), so the release result
  never stalls; only ``m_scqe_ready`` low for long holds them.
- Multi-queue requests: one per cycle for all jobs, none during the init walk.

Throughput and latency
----------------------

Measured with a private smoke bench (below), one-packet WQEs on different QPs, each ACK
covering one new WQE, every ACK presented back to back, context latency ``L`` (request accepted
to response), all readys high:

==================== ============================== ===============================
Context latency L    boot-25g, 63 QPs, 126 ACKs     enclosure-100g, 255 QPs, 765 ACKs
==================== ============================== ===============================
8 (a hit)            2.90 cycles per ACK            2.98 cycles per ACK
12                   3.06                           3.11
16                   3.42                           3.49
==================== ============================== ===============================

The limit is the multi-queue port: three requests per one-WQE ACK (look-up, pop, look-up).
Before this design the same case took about 4.2 cycles per ACK and a second ACK for a QP with a
job held every later ACK. Latency of one ACK on an idle unit: header accepted to context read
accepted 3 cycles, send CQE valid ``L + 7``, write-back accepted ``L + 12``, wake valid
``L + 13``.

Per-QP on-chip state
--------------------

The QPN-indexed state of this unit is the multi-queue's per-queue state: tail and enqueue epoch
(``CELL_W + 1`` bits) and its copy for the dequeue side (``CELL_W + 1``), first cell
(``CELL_W``), head, dequeue epoch and emptied flag (``CELL_W + 2``), dequeue epoch copy (1),
with ``CELL_W = log2(NUM_CELLS)``:

================ ========= ============ ============================ ==============
Configuration    QPs       bits per QP  total                        init walk
================ ========= ============ ============================ ==============
enclosure-100g   16,384    45           737,280 bits (5 RAMs)        16,384 cycles
boot-25g         64        33           2,112 bits                   64 cycles
================ ========= ============ ============================ ==============

(Before: two queues per QP, 90 bits per QP and a 32,768-cycle init walk at enclosure-100g.)
Known weakness: the specification's budget is at most 32 on-chip bits per QP in QPN-indexed
arrays for the whole block, and this unit alone keeps 45 at enclosure-100g. The direction that
removes them: keep the position of the oldest outstanding WQE in the QP context, take the number
of WQEs to release from the ACK's MSN, and re-read the released WQEs from the send queue for
their CQE fields (as replay re-fetches them), so that no record and no queue is held per QP.
Not built.

Events
------

``evt[7:0]`` (registered, index 72 + bit):

=== =============================================================================================
Bit Counts
=== =============================================================================================
0   ACK accepted (taken by the job table, merged or new)
1   NAK accepted (sequence error, invalid request, remote access or operational error)
2   RNR NAK accepted
3   response dropped: QP not in ready-to-send (the ``QP_STATE`` drop of this unit)
4   WQE released
5   send CQE requested
6   response header other than ACK/NAK dropped (Read responses are not built)
7   cycle with an ACK held at the input (no free job slot, or its job holds 255 responses)
=== =============================================================================================

Not built
---------

- Retransmission: NAKs are counted and recorded in the context, the NAKed WQE stays
  outstanding; the timer flag and the retry and RNR counts are kept as read. NAK codes 1 to 3
  will move the QP to the error state when the requester retransmission unit is built.
- Read responses (opcodes 0x11 to 0x14) and headers with a reserved syndrome kind are dropped
  and counted; ``rxrsp_data`` beats are drained.
- The MSN of the ACK is not used (see per-QP on-chip state).

Verification status
-------------------

The unit testbench ``dv/tests/unit/ack_handler`` (written from this document and
:doc:`../architecture` by someone other than the designer; :doc:`../test_plan`, requester ACK
handling) has eleven runs over both configurations, all passing: random traffic, merges and
the 255-response limit, the record pool filling and draining, wake merging, and the throughput
(3.15 cycles per ACK at enclosure-100g, 3.25 at boot-25g). Also run:

- Verilator ``--lint-only -Wall`` and slang ``-Werror`` of the unit alone and of ``omr_top``
  (``make lint``), both configurations; Yosys elaboration (``make elab``), both.
- A private smoke simulation (not part of ``dv/``), both configurations, from
  random initial state, with the bound checkers ``omr_ack_handler_chk``,
  ``omr_multi_queue_chk``, ``omr_fifo_sync_chk``, ``omr_skid_buffer_chk``,
  ``omr_prio_enc_chk``, ``omr_ram_1r1w_chk``: up to 200 QPs with PSNs and SQ indices starting
  just below their wrap, WQEs of 1 to 4 packets and 1 to 3 segments with random signaling and
  opcodes, cumulative, partial, stale and duplicate ACKs, NAKs and RNR NAKs, ACKs past every
  sent PSN (one in 50), read response headers, one QP not in ready-to-send, four QPs with about
  12,000 responses (heavy merging), one QP with a 600-cycle context latency (its job reaches
  255 responses and the input holds), random context latency (up to 200 extra cycles) and ready
  (50 %), CQE and wake backpressure (30 % and 20 % ready). Checked against a queue model: CQE
  order and fields, CQEs only for covered WQEs, ``una_psn`` never backwards and never past the
  PSNs sent, final ``una_psn``, ``sq_done`` and NAK count, the kept fields of words 9 and 15, a
  wake after each QP's last word-9 write-back and none before its first, one drop report per
  response to the QP not in ready-to-send, no record left in the multi-queue. Throughput as
  above. A planted fault (merges refused while the context read is in flight) fired
  ``a_one_job_per_qp``.
- Yosys census of the unit alone (``read_slang``; ``synth -run :fine -flatten``; ``techmap``;
  ``stat``: generic cells with flops counted, the RAM wrappers' arrays kept as memories):

  ============== ============= ========== ====================================================
  Configuration  Cells         Flop bits  Memories
  ============== ============= ========== ====================================================
  enclosure-100g 12,584        3,066      8 arrays, 909,312 bits (five 16,384-deep per-queue
                                          arrays of 45 bits in all, cell data 148 x 1,024, next
                                          pointers and free list 10 x 1,024 each)
  boot-25g       11,510        2,830      8 arrays, 22,848 bits
  ============== ============= ========== ====================================================

  The design with parking queues measured 11,171 cells, 3,913 flop bits and 1,646,592 memory
  bits (enclosure-100g), 10,141 cells, 3,722 flop bits and 24,960 memory bits (boot-25g). The
  layout flow and timing were not run on this unit.
- Top-level runs (both configurations where listed): ``top/write_basic*``,
  ``top/write_random*``, ``top/write_imm_enc``, ``top/write_imm_boot``, ``top/write_reset*``,
  ``top/lat_ack_enc`` (55.0 cycles), ``top/tput_64b_256qp_enc`` (3.93 cycles per packet, 2,304
  ACKs taken, no BUF_FULL drop) and, by hand, ``+qps=256 +wqes=1`` (5.99 cycles per packet, a
  segmenter limit); all passed.
