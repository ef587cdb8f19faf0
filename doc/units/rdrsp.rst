RDMA Read responder
===================

The RDMA Read responder (``rtl/rdrsp``, top module ``omr_rdrsp``) holds the read-request table
and segments the read responses. The responder hands it every accepted and every duplicate
``READ_REQ`` on the ``rdreq`` stream; it records accepted Reads in the table, looks duplicates
up in it, and hands one packet command and one gather slice per response packet to the TX frame
builder's read-response input (``rdrsp``, ``rdrsp_slice``). The TX frame builder gathers the
payload through its own read-response gather port (DMA read client 5, ``OMR_DMA_RD_RDRSP``) into
the read-response ring of its packet buffer, so the data never passes through this unit. The
rules it implements are in :doc:`../transport` (RDMA Read).

The requester side of Read (the segmenter's ``READ_REQ``, the checks and scatter of the
responses, implied NAK detection, the Read's CQE) is specified in :doc:`../transport` (RDMA
Read, requester) and :doc:`rdq`.

Modules
-------

======================== ======================================================================
Module                   Function
======================== ======================================================================
``omr_rdrsp``            top: input FIFO, notice register, table control (allocation, duplicate
                         look-up, send queue), entry RAM, QPN tags, room signal, events
``omr_rdrsp_seg``        response segmentation: the entry being sent, packet commands and
                         slices to the TX frame builder, restarts, the end of an entry
======================== ======================================================================

Parameters
----------

``QPN_W`` (14 / 6), ``ENTRIES`` (``RRT_ENTRIES``: 256 / 16, enclosure-100g / boot-25g; the
requirements give 256; boot-25g's 16 is chosen, a quarter of its 64 QPs), ``MARGIN`` (6, the
room margin, below). ``ENTRIES`` is a power of two from 8 to 1,024 and at least
``2 x MARGIN``; checked at elaboration.

Ports
-----

=================================== =============================================================
Group                               Ports
=================================== =============================================================
clock, reset                        ``clk``, ``rst``
Read requests from the responder    ``s_rdreq_valid``, ``s_rdreq_ready``, ``s_rdreq_dup``
(``rdreq``)                         (1: duplicate), ``s_rdreq_qpn[QPN_W]``, ``s_rdreq_psn[24]``,
                                    ``s_rdreq_cnt[24]`` (response count ``n``),
                                    ``s_rdreq_addr[48]``, ``s_rdreq_len[32]``,
                                    ``s_rdreq_msn[24]``, ``s_rdreq_mtu[3]`` (MTU code), and the
                                    destination bundle ``s_rdreq_dmac[48]``, ``dip[32]``,
                                    ``vlan_en``, ``vlan_tci[16]``, ``rqpn[24]``, ``sport[16]``
                                    (the final source port), ``dscp[6]``
Read ordering counts (from the      ``s_act_in_cnt[40]`` (actions the placement has taken; read
responder's placement and the DMA   with each ``rdreq`` push), ``s_act_done_cnt[40]`` (actions
engine)                             whose requests are all queued), ``s_scatter_req_cnt[16]``
                                    (scatter write requests queued), ``s_scatter_done_seq[16]``
                                    (scatter write responses, the DMA engine's count)
QP notice (from the register file,  ``s_qpcfg_valid`` (one per notice taken on the ``qpcfg``
observed; no ready)                 stream: ``omr_top`` passes ``qpcfg_valid && qpcfg_ready``),
                                    ``s_qpcfg_qpn[QPN_W]``, ``s_qpcfg_state[3]`` (the state
                                    field of the context word 0 written, ``OMR_QPS_*``)
table room (to the responder)       ``rdreq_room``: level, registered; 1 when a new Read decided
                                    now is sure to find its entry
read-response commands (to the TX   ``m_rdrsp_valid``, ``ready``, ``qpn``, ``opcode[8]``,
frame builder, ``rdrsp``)           ``psn[24]``, ``ack_req``, ``solicited``, ``msn[24]``,
                                    ``raddr[64]``, ``rkey[32]``, ``msg_len[32]``, ``imm[32]``,
                                    ``payload_len[13]``, ``nslices[5]`` and the destination
                                    bundle (the ``pkt`` fields of :doc:`../architecture`)
read-response slices                ``m_rdrsp_slice_valid``, ``ready``, ``addr[48]``,
(``rdrsp_slice``)                   ``len[13]``, ``last``
events                              ``evt[4]``: 0 Read recorded, 1 duplicate answered (queued
                                    or restarted), 2 duplicate not found (dropped), 3 response
                                    packet handed out; counter event indices 108 to 111
                                    (``OMR_EVT_RDRSP_LSB``; 104 to 107 are the timer wheel's)
=================================== =============================================================

``rdreq`` is a push stream: ``s_rdreq_ready`` is the input FIFO's registered ready and does not
depend on ``s_rdreq_valid``; the responder raises valid only in the cycle it retires the packet
with ready high, so the transfer happens in that cycle.

``rdreq`` fields. New Read (``dup`` 0): everything as above; ``cnt`` is ``n`` (Transport, RDMA
Read), ``msn`` the responder's ``rmsn`` after the Read. Duplicate (``dup`` 1): ``qpn`` and
``psn`` (``q``) are used; the other fields are ignored.

Read-request table
------------------

* Entry RAM (``omr_ram_1r1w``, ``ENTRIES`` words): QPN, first PSN ``p``, ``n - 1``, start address,
  ``L``, MSN, MTU code, destination bundle (the record is written once, at allocation).
* Start RAM (``omr_ram_1r1w``, ``ENTRIES`` x 64): the packet index a queued entry starts at, and
  its wait count (Read ordering, below).
* QPN tags and a valid bit per entry in flops (the duplicate look-up compares all of them in one
  cycle), a queued bit per entry in flops.
* Send queue: ``omr_fifo_sync`` of entry indices, ``ENTRIES`` deep (each entry is queued at most
  once at a time).
* Notice register: ``valid`` and ``qpn`` of the last QP notice that ends entries (below).
* Beside the input FIFO (``omr_fifo_sync``, two entries), per FIFO entry in flops: a copy of the
  entry's QPN and an *ended* bit (below, Hazards), with their own write and read pointers that
  move with the FIFO's push and pop.

Entries are allocated at the allocation pointer in ring order. An entry is *busy* while it is
queued or being sent. A new Read takes the entry at the pointer, which is never busy: the room
signal is 1 only when none of the ``MARGIN`` entries from the pointer is busy, and a duplicate
that hits one of those ``MARGIN`` entries is dropped instead of making it busy again. The margin
covers the Reads decided with room 1 that are not yet allocated (the responder's P3 and P4, the
two-entry input FIFO, one cycle of the room register's lag). So a new Read never waits for the
TX side, and RX never waits on TX.

Table control
-------------

One operation at a time, from the input FIFO (priority) or the send queue:

* **New Read** (1 cycle): writes the entry, start 0 and the Read's wait count, sets the tag and
  the queued bit, pushes the index to the send queue, advances the pointer (a Read ended in the
  input FIFO: tag written, valid and queued bits 0, no push; below, Hazards).
* **Duplicate** (2 + 2 per candidate cycles; 1 cycle when ended in the input FIFO, below):
  compares the QPN with every valid tag (registered match vector); then for each candidate, lowest index first, reads the entry and the start RAM
  and checks ``(q - p) mod 2^24 <= n - 1``. On a hit with offset ``k = q - p``: the entry being
  sent gets a restart request at ``k`` when ``k`` is before its next packet; a queued entry gets
  start ``min(start, k)`` (its wait count stays); an idle entry gets start ``k``, the duplicate's
  wait count, its queued bit, and a send-queue push.
  A hit inside the margin, or no hit after the last candidate, drops the duplicate (event 2).
  A QP notice served during the look-up delays its match by a cycle, or ends the look-up when
  it names the duplicate's QPN (below, Hazards).
* **Start** (2 cycles, when the segmentation engine is idle and the send queue is not empty):
  pops an index, reads the entry and the start RAM, clears the queued bit and loads the engine;
  an entry ended by a QP notice (valid bit 0) is dropped instead (below).

Operations are serialized, so the start RAM is never read and written for one entry at the same
time by two operations, and a restart request always names the entry that the engine is
sending.

QP notice: ending the entries of a QP
-------------------------------------

A QP created again shares nothing with its earlier life (:doc:`../transport`, RDMA Read,
"Duplicate Read"): firmware starts a re-creation by writing context word 0 in the reset state,
and every context word 0 write sends a QP notice (:doc:`../architecture`, "QP notice"), which
this unit observes. A notice whose ``state`` is not ready-to-send (``OMR_QPS_RTS``: reset,
init or error) *ends* every entry of its QPN; a notice with ``state`` ready-to-send (the QP
entering ready-to-send, or a change of a live QP's class) ends nothing, so a live Read keeps
answering its duplicates.

Timing. A notice taken in cycle ``T`` is registered in the notice register (a ready-to-send
notice is not registered) and *served* in cycle ``T + 1``: its QPN is compared with every
valid tag by the tag comparator that the duplicate look-up uses (the notice has priority; a
duplicate look-up in its match stage in ``T + 1`` does its match in ``T + 2`` instead), and
with the QPN copies of the input FIFO's entries (below, Hazards). Every notice is served in the
cycle after it is taken, so none is lost and the register is free for the next one (notices
come at most one per cycle; in practice one per QP command write).

An entry ended by a notice served in cycle ``T + 1``:

* Tag: its valid bit is 0 from ``T + 2``. A duplicate never finds it as a candidate: a
  duplicate of that QPN whose look-up starts later finds no entry of the earlier life and is
  dropped (event 2), unless a Read recorded after the notice holds its PSN.
* Queued (in the send queue, not yet started): it stays in the send queue and busy (queued bit
  set) until the start pops it; the start then sees the valid bit 0, clears the queued bit and
  drops it (2 cycles, the engine is not loaded, nothing is sent).
* Being sent (loaded in the segmentation engine; the engine's recorded QPN equals the notice's
  in ``T + 1``): the engine ends the entry at its next packet boundary:

  - loading (the cycle after a start) or held by Read ordering (no packet of the entry has been
    offered): the engine goes idle in ``T + 2``; the Read-ordering wait ends with it;
  - sending: the packet the engine offers in ``T + 1`` (command valid, and slice valid for a
    packet with payload; a valid once high stays high until taken; one of the two may have been
    taken already) is completed, and the engine is idle from the cycle after that packet's last
    handshake, also when the entry has packets left. No other packet of the entry is handed
    out. A packet whose handshakes are done is sent by
    the TX frame builder as usual.

  A restart request pending for the entry (a duplicate answered before the notice) is
  discarded. The engine then starts the next entry of the send queue.
* Events: no event of its own; an ended entry's packets that are not handed out are not counted
  (event 3 counts handed-out packets only).

Ending changes no start RAM word, no entry RAM word, the allocation pointer or the room rule: an
ended entry is free again once it is neither queued nor being sent, like an entry whose
response is done, and is reused in ring order.

Segmentation
------------

``omr_rdrsp_seg`` holds the record of the entry being sent and the running values of the next
packet: index ``m``, PSN ``p + m``, DRAM address, byte offset and bytes left. Loading at packet
``s`` takes two cycles (offset ``s << (7 + mtu)``, then address and bytes left). Each packet is
one command on ``rdrsp`` and, when it has payload, one slice on ``rdrsp_slice`` (address, length
``min(MTU, bytes left)``, ``last`` 1): the two handshakes are independent and the packet is done
when both have happened. The running values then step by one MTU. A restart request is
registered (its index comes from the look-up's compare stage) and applied at the next packet
boundary (never between a packet's command and its slice): the engine loads at ``k`` instead of
stepping, also when the packet just handed out was the last one. A request registered in the
cycle a packet completes waits for the following packet, so the restart comes after the packet
being handed out or, at most, the one after it; of two waiting requests the lower index is
kept. A request registered in the cycle a waiting restart is applied was judged against the
packet index before that restart: it is kept (for the next boundary) only when its index is
below the applied restart's; otherwise the restarted run sends its packet in order and the
request is dropped. An entry ended by a QP notice stops at the next packet boundary (below, "QP notice"):
the packet being offered is completed, no later packet is handed out and a pending restart is
discarded.

Read ordering
-------------

A Read returns the data of the Writes before it (:doc:`../transport`, RDMA Read, "Writes before
the Read"), so the entry being sent hands out no command and no slice (the outputs' valid and
the engine's ready are gated) until the scatter writes of every request packet the responder
processed before the Read have their write responses:

* Wait count: the responder's placement counts the actions it takes (``s_act_in_cnt``, one per
  packet with payload or a CQE, in packet order) and those whose requests are all queued
  (``s_act_done_cnt``); the count taken into the input FIFO with a Read's ``rdreq`` push is the
  number of actions before the Read. A new Read records it; a duplicate queued again records its
  own.
* When the engine is loaded (start), wait 1 holds until ``s_act_done_cnt`` has reached the
  entry's wait count: every action before the Read has queued its requests, so the scatter
  request count ``s_scatter_req_cnt`` (registered in the same cycle as the done count, a
  consistent pair) bounds them; it is kept. Wait 2 holds until ``s_scatter_done_seq`` has reached
  it (16-bit modulo compare; the two are at most a few hundred apart). Then the entry goes.
* The counts are registered at the unit's inputs (one cycle); a restart (duplicate) of the entry
  being sent does not wait again.
* Bounded: both waits end once the placement and the DMA engine have served the packets before
  the Read. The 40-bit action counts wrap after 2^40 actions (more than an hour at one action
  per cycle), far beyond any wait of an entry in the table; the table control never waits, so RX
  still never waits on TX.
* The wait is for every earlier scatter write, of the Read's QP and of the others: no state per
  QP. It holds the entries queued behind, whose own waits include the same writes.

Latency and throughput
----------------------

* ``rdreq`` to the first response command: 2 cycles into the FIFO and table, 3 to start, 2 to
  load: about 7 cycles with the engine idle and no scatter write outstanding (the two waits of
  Read ordering take 2 cycles beside the load, at most one more); with writes before the Read,
  until their write responses have come.
* One response packet per cycle when the TX frame builder takes one per cycle (it takes about
  one per three cycles for small packets).
* New Reads: one per cycle; duplicates: 2 + 2 per candidate entry of the QP, plus one per QP
  notice served in the match stage.
* QP notice: served the cycle after it is taken; an ended entry being sent stops after at most
  the packet it offers then; an ended queued entry costs its start's 2 cycles.

Hazards
-------

* The entry RAM's same-address read and write cannot coincide: a new Read writes an entry that is
  not busy and not in the margin (no start or duplicate reads it usefully; a duplicate that
  reads it in the same cycle is dropped as in the margin).
* An entry reused by a later Read: its tag and record change at once; a duplicate of the old
  Read then misses (dropped).

A notice served in cycle ``N`` (QPN ``q``) against the operation of the table control in
``N``; each case is handled as stated:

* New Read of QPN ``q`` taken from the input FIFO in ``N``: its tag is written, its valid
  bit is 0 and it is not queued (the same as recorded and ended at once; event 0 still
  counts it). Its tag is not yet in the comparator in ``N``, hence the separate check (the
  Read's QPN against the notice's). A new Read of ``q`` taken in ``N - 1`` or earlier has its
  tag valid in ``N`` and is ended by the compare; one taken in ``N + 1`` or later was in the
  input FIFO in ``N`` (next item) or pushed after ``N``.
* Entries in the input FIFO in ``N`` (pushed in ``N - 1`` or earlier; the head is also the one
  taken in ``N``, above): the QPN copy of each is compared with the notice's, and each that
  matches gets its ended bit set at the end of ``N`` (a push in ``N`` writes its own entry's copy
  and clears its bit; the compare of the FIFO's two copies and of the head uses registers only).
  An entry popped with its ended bit set, or matching the notice served in the cycle it is
  popped, is *ended*: a new Read is recorded ended (tag written, valid bit 0, not queued, no
  send-queue push; event 0 counts it), a duplicate is dropped at once (event 2; no look-up, the
  table control stays idle, 1 cycle).
* A Read pushed into the input FIFO in ``N`` or later is not a Read of the QP's earlier life:
  the responder does not hand the table a Read whose slot held a packet of ``q`` when it served
  the same notice in ``N`` (:doc:`resp`, Packets of a QP's earlier life), and a Read it decides
  from a context read made after the write finds ``q`` out of the ready-to-send state and is
  dropped there (``QP_STATE``). So every Read decided from a context read made before the
  write is ended in the table, ended in the FIFO, or never pushed.
* New Read of another QPN in ``N``: recorded normally; the entry it overwrites, if it held a tag
  of ``q``, is replaced either way.
* Duplicate of another QPN taken from the input FIFO in ``N`` (idle state): its match is in
  ``N + 1``, with the ended entries' valid bits already 0. A duplicate of ``q`` taken in ``N``
  is ended (above) and dropped.
* Duplicate look-up in its match stage in ``N``: the comparator serves the notice; the match
  stage waits and matches in ``N + 1`` (ended entries already excluded). A look-up waits one
  cycle per notice served.
* Duplicate of QPN ``q`` in its candidate stage (reading the next candidate) in ``N``: the
  look-up ends, the duplicate is dropped (event 2), no candidate is read. Every candidate has
  tag ``q``, so comparing the duplicate's QPN with the notice's is the same as removing the
  notice's matches from the candidates.
* Duplicate of QPN ``q`` in its evaluation stage in ``N`` (the candidate's record and start
  arriving): the duplicate is dropped (event 2) even on a hit: no restart request, no start RAM
  write, no queued bit, no send-queue push.
* Duplicate of another QPN in its candidate or evaluation stage in ``N``: unaffected (its
  candidates carry its own QPN).
* Start popping an entry in ``N`` (the idle state): the entry's valid bit is 0 in ``N + 1`` if
  the notice ended it, and the start's second cycle drops it.
* Start in its second cycle in ``N`` (record and start arriving, the engine loaded at the end of
  ``N``): the record's QPN is compared with the notice's; if equal the engine is loaded with the
  entry marked ended: its load cycle is ``N + 1``, it is idle from ``N + 2`` and offers no
  packet.
  A start in its second cycle whose entry was ended earlier (valid bit 0) drops it.
* Engine sending an entry of ``q`` in ``N`` (its recorded QPN equal to the notice's): ended as
  in "QP notice" above. A restart request registered in ``N`` for that entry cannot come from a
  duplicate evaluated in ``N`` (dropped above); a pending one is discarded.
* Engine finishing the entry's last packet in ``N``: it goes idle, as without the notice.
* Two notices in ``N`` and ``N + 1``: each is served in its own cycle; the second overwrites the
  register after the first was served.

Not built and known weak
------------------------

* The responder's QP error path, keys and address bounds are not checked beyond the 48-bit
  address (as for Writes).
* A response packet whose gather read fails is handled by the TX frame builder (:doc:`txb`: QP
  error report and NAK remote operational error); the table does not learn of it and hands out
  the rest of the Read's packets.
* A duplicate's look-up walks the candidate entries of its QP one by one (2 cycles each); new
  Reads behind it in the input FIFO wait meanwhile (the responder's P4 then waits for
  ``s_rdreq_ready``): a wait on the table, not on TX.
* Selective repeat with Reads: packets placed out of order after a Read that was still missing
  are not absorbed when it arrives (Transport, RDMA Read).
* Read responses are gathered through a reorder-buffer share of 1/16 (1 KB at enclosure-100g,
  256 bytes at boot-25g; :doc:`dma`): at 200 cycles of memory latency that bounds the
  read-response bandwidth to about 2 GB/s at enclosure-100g.

Area
----

Yosys census of the unit alone (``read_slang``, ``synth -run :fine``, ``techmap``; generic
gates, not ASAP7 cells; RAMs left as memories), not the OpenROAD flow:

================ ============= ========== ===============================================
Configuration    Generic cells Flip-flops Memories
================ ============= ========== ===============================================
enclosure-100g   25,553        5,859      entry 256 x 312, start 256 x 64, send queue
                                          256 x 8
boot-25g         6,394         1,632      entry 16 x 304, start 16 x 64 (send queue in
                                          flops)
================ ============= ========== ===============================================

At enclosure-100g 3,584 of the flip-flops are the QPN tags and 768 the valid, queued and
candidate bits; the tag compare is most of the logic. Read ordering adds 248 flip-flops (the
wait count in the two input FIFO words, the duplicate's and the engine's wait counts, the
registered counts) and 40 bits per start RAM word.

The census is of the version before the QP notice, which adds ``QPN_W`` + 2 flip-flops (the
notice register and the engine's end flag), a 2:1 multiplexer in front of the tag comparator
and the QPN compares of the new Read, the duplicate and the engine's record with the notice's;
the input FIFO's QPN copies, ended bits and pointers add 2 x (``QPN_W`` + 1) + 2 flip-flops (32
at enclosure-100g) and the compares of the two copies with the notice's.

OpenROAD flow (``SYN_NUM_CORES=1 syn/synth_units.sh 1``, boot-25g, slow corner, before
placement), the present version: 16,143 cells, 2,748 flip-flops, 7 macros (the entry RAM, 16 x
304 bits, above the wrapper's 4,096-bit macro threshold), 2,785 um\ :sup:`2`, worst setup slack
+543.5 ps on core_clk at 400 MHz, no failing endpoint and no combinational input-to-output path;
the worst path runs from the engine's MTU code register to the output ``m_rdrsp_slice_len``
(its 1,250 ps output budget outside), logic that the QP notice does not touch. The version with
the notice but without the input FIFO's ended bits, run the same way: 15,617 cells, 2,731
flip-flops, 2,751 um\ :sup:`2`, +480.3 ps on the same path; the version before the QP notice:
15,726 cells, 2,723 flip-flops, 2,728 um\ :sup:`2`, +505.3 ps. enclosure-100g was not run
through the flow.

What was run
------------

* ``verilator --lint-only -Wall`` and ``slang`` on ``omr_rdrsp`` at both configurations' sizes;
  ``make lint`` and ``make elab`` on the whole design: clean.
* Top-level runs of request traffic with this unit in ``omr_top`` (idle): ``top/write_basic_boot``,
  ``top/write_random_boot``, ``top/tput_4k_64qp_enc``, ``top/lat_ack_enc`` on the final RTL;
  ``top/tput_64b_256qp_enc`` (3.90 cycles per packet), ``top/tput_ctx_miss_enc`` (100 %) and
  ``unit/responder`` (six runs) on the RTL before the restart register and the TX frame
  builder's per-class job credits: all passing.
* Private smoke bench of ``omr_rdrsp`` alone (boot-25g sizes, not in the repository, bound
  checker on): 40 random new Reads (lengths 0 to 5,000 bytes, MTU 256 to 1,024, PSN wrap) with
  random backpressure on both outputs, every command and slice compared with a model of the
  Transport rules; a duplicate of an idle entry from its middle packet; a duplicate at packet 2
  while packet 7 was being handed out (restart after packet 7, then 2 to the end, nothing
  lost); a duplicate with no entry (dropped, event 2); room falling after 12 Reads with the
  output blocked and coming back: 258 packets, no mismatch.
* Private smoke bench of ``omr_rdrsp`` feeding ``omr_tx_builder`` (boot-25g sizes, both gather
  clients modelled with random latency and backpressure, random ``tready`` on mac_clk, the
  TX frame builder's checkers bound): 30 Reads beside 150 request packets and 40 ACKs, every
  frame's opcode, PSN, offset, length, payload bytes and CRC-32 trailer checked, five seeds:
  344 to 433 frames each, no mismatch.
* The top-level Read tests ``top/read_resp_boot`` (Reads of 0 bytes to 64 KB + 7 on three QPs,
  MTU 256 to 1,024, PSN wrap, Writes between them, then a burst of 100 one-MTU Reads that fills
  the table) and ``top/read_dup_boot`` (a duplicate Read while its response is being sent, after
  1, 2 and 3 response packets; a duplicate of a completed Read), written from this document and
  the Transport rules by the top-level test author, were run privately against this unit's
  branch before the merge and in the test list of the merged tree after it: both pass (553 response frames checked; the table
  full after 14 Reads answered, RNR NAK 0x21 at the 15th; the duplicate-during-response corner
  case reached 3 times, each a restart at the duplicate's PSN), and ``top/read_resp_enc``
  (enclosure-100g, six Reads back to back per QP) passes too (479 response frames checked; on
  the merged tree with the receive-WQE path, the ACK handling and six DMA read clients, the
  three runs pass again).
* QP notice (ending entries): ``make lint-verilator lint-slang lint-format`` and ``make elab``
  (both configurations) clean; top-level runs ``top/read_resp_boot``, ``top/read_dup_boot``,
  ``top/read_req_random_boot``, ``top/read_long_loss_boot``, ``top/sched_cls_change_boot``,
  ``top/park_recreate_a_boot``, ``top/read_resp_enc`` and the 14 runs of
  ``unit/doorbell_sched``: all pass (their QP creations send reset-state notices). A private
  smoke bench of ``omr_rdrsp`` alone (boot-25g sizes, bound checker on; not in the repository):
  a Read, the QP's reset, init and ready-to-send notices, a Read at the same PSN with another
  address, and its duplicate (answered with the second Read's addresses); a duplicate after an
  error-state notice (dropped, event 2); a notice while a 10-packet response is handed out with
  TX always ready (2 packets after the notice was taken: the one handed out that cycle and the
  one offered when it was served) and with TX blocked (exactly the offered packet); a queued
  entry ended (its start drops it); a new Read pushed 4 cycles before to 4 cycles after a
  notice of its QPN (ended exactly when taken from the input FIFO in or before the serving
  cycle); a duplicate looked up over 6 candidates with a notice of its QPN 0 to 13 cycles after
  it (dropped, or answered when its look-up had ended before the notice was served), and with a
  notice of another QPN (answered); a ready-to-send notice (entries kept); then 3,000 random Reads and
  duplicates on 4 QPNs with 600 random notices and random backpressure, three seeds: no
  assertion failed. With the engine's stop disabled in a copy, ``a_end_last_packet`` fails.
* Input FIFO ended bits: ``make lint-verilator lint-slang lint-format`` and ``make elab``
  clean; ``top/read_resp_boot``, ``top/read_dup_boot``, ``top/read_req_random_boot`` pass. A
  private smoke bench of ``omr_rdrsp`` alone (boot-25g sizes; not in the repository): six
  one-packet Reads of a QPN, then a duplicate that misses (its look-up walks the six
  candidates), a new Read and a duplicate of the first Read of the same QPN pushed behind it,
  and a reset-state notice of the QPN while both are in the input FIFO: the new Read is
  recorded ended and sends nothing, both duplicates are dropped (event 2). On the version
  without the ended bits the new Read's response is sent.
* Not run: Read traffic beside request traffic in the same direction at the top level (no
  requester Read exists), so the wait of a read response behind request frames is not measured.
