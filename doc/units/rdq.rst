Read response placement
=======================

The Read response placement unit (``rtl/rdq``, top module ``omr_rdq``) writes the payload of
every accepted RDMA Read response packet into the Read WQE's local buffer through DMA write
client ``OMR_DMA_WR_RDPLACE`` (3), discards the payload of every dropped one, and reports to the
requester ACK handling when the placement of a Read's last response, and so of the whole Read,
has all its write responses. The rules are the Transport document's, "RDMA Read, requester";
the checks and decisions are the requester ACK handling's (:doc:`ack`, Read responses). The unit
holds no state per QP: its state is a table of ``SLOTS`` placement slots, one per response
packet between its header's acceptance and the end of its placement, and ``SLOTS`` Read
records, each the SGE list of one Read read once from its WQE and the walk position of the
Read's next response.

Modules
-------

======================== ======================================================================
Module                   Function
======================== ======================================================================
``omr_rdq``              top: slot table (allocation, decision, phases), Read records,
                         arrival-order queue, WQE read requests, write-response accounting,
                         reports, events
``omr_rdq_sge``          WQE loader: the Read WQE's non-empty SGEs into the record's SGE RAM
                         entries, their sum and the walk position of the loading response's
                         byte offset
``omr_rdq_place``        placement in arrival order: write requests along the record's SGEs from
                         its walk position, payload packing and realignment, discards
``omr_rdq_rd_share``     DMA read client ``OMR_DMA_RD_ACK`` shared by the ACK handling's WQE
                         re-reads and this unit's WQE reads
======================== ======================================================================

Parameters
----------

=========== ====================================================================================
Parameter   Meaning
=========== ====================================================================================
``CONFIG``  0 enclosure-100g, 1 boot-25g; sets the defaults below
``QPN_W``   QP number width (14; 6)
``DATA_W``  payload and DMA data width, 128, 256 or 512 (512; 128)
``SLOTS``   placement slots and Read records, a power of two, 2 to 64 (16; 8): at most
            ``SLOTS`` responses are between header acceptance and the end of their placement
=========== ====================================================================================

Ports
-----

=========================== ====================================================================
Port                        Use
=========================== ====================================================================
``clk``, ``rst``            core clock, synchronous reset
``free_valid``,             a free slot exists; the index of the lowest free slot (registered)
``free_idx``
``alloc``, ``alloc_plen``   the ACK handling took slot ``free_idx`` for a response header with
                            this payload length (bytes, 0 to ``MAX_MTU``)
``s_dec_*``                 decision for a slot (no ready): ``valid``, ``slot``, ``place``,
                            ``reason[3]``, ``qpn``, ``last``, ``sq_base[42]``, ``sq_log[4]``,
                            ``sq_idx[16]``, ``nseg[3]``, ``off[32]``
``s_qpcfg_*``               QP notice (observed, no ready): ``valid`` (one per notice taken on
                            the ``qpcfg`` stream), ``qpn``, ``state[3]`` (``OMR_QPS_*``)
``s_data_*``                response payload beats from the RX parser: ``valid``, ``ready``,
                            ``data[DATA_W]``, ``last`` (byte 0 of the payload at byte 0 of the
                            first beat; a response without payload has no beat)
``m_rd_req_*``,             WQE reads (to ``omr_rdq_rd_share``): ``addr``, ``len``, ``tag`` =
``s_rd_data_*``             128 + record; data ``tag``, ``err``, ``last``
``m_wr_req_*``,             DMA write client 3: request ``addr[48]``, ``len[13]``, ``tag`` =
``m_wr_data_*``,            slot; data beats packed from byte 0; response ``tag``, ``err`` (in
``s_wr_rsp_*``              request order, the DMA engine's rule)
``m_done_*``                report: ``valid``, ``ready``, ``slot``, ``qpn``, ``last``, ``err``
``evt[7:0]``                counter events (below)
=========================== ====================================================================

Slot life
---------

1. *Allocated* (``alloc``): the slot enters the arrival-order queue (``SLOTS`` entries of the slot
   index) with its payload length. Slots are allocated in header order, which is the payload
   order of ``s_data``.
2. *Decided* (``s_dec``): a discard (``place`` 0) is ready for placement at once; a place
   decision names a Read record (below): the record of its Read when the packet continues it,
   else a new record, whose WQE read it queues. The slot is ready for placement when its record
   is loaded.
3. *WQE read* (new records only): ``nseg`` segments from SQ index ``sq_idx`` (one request, or two
   when the WQE wraps at the ring's end: segments to the end, then from the ring's start), in
   decision order, one request per cycle at most. The loader takes the beats (any record, in
   request order; a beat of ``DATA_W / 128`` SGE-sized quads is taken one quad per cycle), reads
   ``nsge`` from the control segment, writes the non-empty SGEs in order into the record's 16 SGE
   RAM entries and records their sum and the walk position of byte ``off`` of the loading
   decision (the entry holding it and the offset inside that entry). An ``err`` on any beat marks
   the record failed.
4. *Placement*, in arrival order: the slot at the head of the queue starts when it is ready. A
   slot whose record failed, or whose ``off + plen`` is beyond the record's SGE sum, is a failed
   placement: its payload is discarded and it is reported with ``err`` 1. A discard, or a failed
   placement, consumes the payload beats (none when the length is 0). A placement starts at the
   record's walk position and issues one write request per piece, ``min(bytes left in the
   payload, bytes left in the SGE entry)``, at the entry's address plus the offset inside it
   (pieces go through the DMA engine's 1 KB burst split), and packs the payload into each piece
   from byte 0 (a piece that starts inside a beat is realigned from that beat and the next; the
   common cell ``omr_place_align``, shared with the responder's placement); after its last piece
   it writes the position where it ended back into the record. A payload of length 0 issues
   nothing.
5. *Write responses*: each response (``tag`` = slot) counts down the slot's requests; an ``err``
   marks the slot failed. When all its requests are issued and answered the slot ends.
6. *End*: a slot that was placed and is the Read's last response, or that failed, is reported on
   ``m_done`` (slot, QPN, last, err); then, and at once for the others, the slot is free. A
   discard is never reported. A slot ended by a QP notice (below) is reported only if it is a
   Read's last response, and then with ``err`` 1.

Because the DMA engine returns one client's write responses in request order and a QP's
responses are placed in PSN order, the report of a Read's last response comes after every write
response of that Read.

Read records
------------

A record holds, in flops, the Read's QPN and SQ index (its tag), a valid bit, the number of
place decisions that reference it, ``nseg`` and the loading decision's offset, a loaded and a
failed bit, the SGE sum (33 bits), the walk position (entry, offset inside it) and the offset at
which the Read's last place decision ended (``off + plen``); its SGEs are the SGE RAM entries
``{record, 0 .. 15}`` (``SLOTS x 16`` entries of 80 bits).

* Continue: a place decision whose QPN and SQ index match a valid record, with ``off`` equal to
  that record's end offset and not 0, names that record (no WQE read). The ACK handling places a
  Read's responses in PSN order without gaps (a lost response is replayed before the ones after
  it are accepted), so every response after a Read's first continues its record.
* New: any other place decision takes an unreferenced record (one without a valid tag first),
  sets its tag, clears its loaded bit, queues its WQE read, and clears the valid bit of the older
  record of the same Read, if any (its referencing slots still use it). The decision of a Read's
  last response clears its record's valid bit too (nothing continues it). A Read's first response
  (``off`` 0) always takes a new record, so a WQE written since into the same SQ entry, of a
  later Read or of a QP created again, is never taken for the old one's.
* References: a place decision adds one; its job's requests (or its discard) being queued
  removes it. A slot references at most one record, and the deciding slot none yet, so at most
  ``SLOTS - 1`` records are referenced at a decision and a new record is always free (a bound
  checker asserts it). A record is loaded only while unreferenced by a job, so the loader and the
  placement never write one walk position at once.
* The walk position is read by the placement when it starts a job and written after the job's
  last piece; jobs are taken one at a time in arrival order, so a Read's next response starts
  where the previous one ended.

A Read's WQE is so read once per Read. It is read again only when its record was taken by a new
record while unreferenced between two of the Read's responses, which needs every record to be
referenced or valid, that is about ``SLOTS`` Reads in progress at once; the Read then goes on
from the loading response's offset.

QP notice: ending a QP's records and slots
------------------------------------------

A QP created again shares nothing with its earlier life (Architecture document, "QP notice"). A
Read record holds the QPN and SQ index of a Read of the earlier life and the SGE list read from
its WQE, so a response of the new life with the same QPN and SQ index and the record's end
offset would continue into the earlier life's buffer. The unit observes the QP notice with its
``state`` (``s_qpcfg_*``) in the common notice register (``omr_qp_notice``): a notice taken in
cycle ``T`` whose ``state`` is reset or init is served in ``T + 1`` by compares of registers
(the QPN copies of the records and slots, and the QPN of a decision in ``T + 1``) and *ends* the
QP's work held here:

- Records: the valid bit of every record of the QPN is cleared, and that of a record a decision
  of the QPN takes in ``T + 1``, so no later decision continues one (a decision of the new life
  takes a new record and reads its own WQE). A slot that references such a record still uses
  it, and a WQE read on its way still loads it; the record is free again when its references
  end.
- Place slots of the QPN (decided before ``T + 1`` or in it) are marked ended. One not yet taken
  for placement is placed as a discard when it reaches the head (it waits there for its
  record's load as before, so a record is never taken while its WQE read is on its way): none
  of its payload is written. The one whose placement has started (at most one: placement is in
  arrival order) completes its pieces, into the earlier life's buffer that its Read named; the
  data side cannot stop inside a payload. Writes already issued complete and their responses
  are counted as before, so a slot ends only when all are answered.
- Reports: an ended slot is never reported as a success. If it is a Read's last response it is
  reported with ``err`` 1 (the requester ACK handling's job for that Read waits for the report;
  the ACK handling drops the reports of the jobs its own ending closed, and the ``err`` keeps a
  report it does not drop from completing the Read as a success); any other ended slot is not
  reported, even after a write error. A slot that ends in ``T + 1`` itself is ended too. Reports
  already in the four-entry report queue go out as they were (the ACK handling's ending covers
  them).
- Drops are counted in event 6 (placement failed or ended).

Discard decisions are untouched. A ready-to-send or error notice ends nothing. Decisions
made after ``T + 1`` are the ACK handling's: it decides responses against the context it reads,
so after the reset write it discards them (``QP_STATE``).

Holds. A slot at the head that waits for its decision or its record's WQE read holds the
payloads behind it (of every QP); ``alloc`` waits when no slot is free (the ACK handling's input
waits). A report waits for ``m_done_ready`` and holds only its slot.

Events
------

``evt[7:0]`` (registered), counter indices 112 + bit:

=== ============================================================================================
Bit Counts
=== ============================================================================================
0   response accepted (decision place)
1   response dropped, ``DUP``
2   response dropped, ``UNEXPECTED``
3   response dropped, ``MALFORMED``
4   response dropped, ``IMPLIED_NAK``
5   response dropped, ``QP_STATE``
6   placement failed (write response error, WQE read error of its record, SGEs too short), or
    slot ended by a QP notice
7   Read placement completed (report of a last response without error)
=== ============================================================================================

Reasons of ``s_dec_reason``: 0 none (place), 1 ``DUP``, 2 ``UNEXPECTED``, 3 ``MALFORMED``, 4
``IMPLIED_NAK``, 5 ``QP_STATE``.

Shared read client
------------------

``omr_rdq_rd_share`` joins the ACK handling's re-read requests and this unit's WQE reads onto
DMA read client 3 (round-robin between two requesters, one request per cycle) and returns each
data beat by its tag: below 128 to the ACK handling, 128 and above to this unit; ``ready`` of the
client port is that of the beat's owner.

What was run
------------

On the QP notice ending (this version): ``make lint`` and ``make elab`` clean on both
configurations; top-level boot-25g ``read_req_directed``, ``read_req_random``, ``read_req_lossy``
and the re-creation runs (``top/*recreate*``: the ``read_recreate*`` runs place Read responses),
enclosure-100g ``read_req_random``, ``read_recreate``, ``read_recreate_race`` and
``read_recreate_race_fifo`` pass. None of them is known to reach a notice while the unit holds a
record or slot of the QP; the top-level tests of that case are written separately from this
design. The bound checker asserts the rule (no decision continues an ended record, no write for
a slot ended before its placement started, no ended slot reported without ``err``). A private
smoke bench of the unit alone (outside the repository, not part of ``dv/``; boot-25g, the bound
checker on): two responses of one Read waiting at the head for their WQE read when a notice
comes: both payloads consumed, no write, one report (the last response's, with ``err``), event 6
twice; a Read with its first response placed: after a notice, a decision with its QPN, SQ index
and end offset takes a new record and reads the WQE again. On a copy with the ending switched
off the bench fails (two reports; the decision continues the earlier record). ``make
synth`` of the unit alone: boot-25g 23,162 cells (22,654 before), 3,579 flip-flops (3,564), 2
macros, 3,671 um\ :sup:`2`, worst setup slack on core_clk +429.3 ps (+399.5 before; from the
input ``s_dec_sq_idx`` to ``rref_reg``), input-to-output -198.2 ps (``s_data_valid`` to
``s_data_ready``, 1 endpoint; -199.4 before); enclosure-100g 56,280 cells, 7,801 flip-flops, 4
macros, 8,408 um\ :sup:`2`, +261.5 ps, input-to-output -265.1 ps (the same path), not run before.

Not built
---------

- A response waiting at the head (decision, WQE read) holds the payloads of other QPs' responses
  behind it; payload handles (placement out of arrival order) are not built.
