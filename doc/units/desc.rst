Descriptor cache
================

``rtl/desc/omr_desc_cache.v`` with ``rtl/desc/omr_desc_refill.v`` (refill issue and return)
and ``rtl/desc/omr_desc_ways.v`` (cell choice). Holds recent send-queue segments of the QPs in a
queue cache of cells and slots (JingZhao: A Framework for Rapid NIC Prototyping, section
4.1.2): ``DESC_CELLS`` cells of ``DESC_SLOTS`` 64-byte slots, in sets of ``DESC_WAYS`` cells; a
QP's set is chosen by its low QPN bits and its cell is the way marked with its owner tag, or a
victim way of the set (below), so a cell follows the QPs that are active rather than their
numbers. It answers
the segmenter's WQE requests, refills cells by DMA (descriptor read client), lets a request whose
WQE is on its way wait for it, and prefetches from doorbell hints. Uses ``omr_ram_1r1w`` and
``omr_fifo_sync``.

Parameters: ``DATA_W`` (512 or 128: a segment is 1 or 4 beats), ``NUM_QP``, ``QPN_W``,
``DESC_CELLS`` (power of two, below ``NUM_QP``), ``DESC_SLOTS`` (4 or 8: at least one less than
the largest WQE, 5 segments), ``DESC_WAYS`` (cells per set, a power of two below
``DESC_CELLS``; 1 is direct-mapped by the low QPN bits). ``omr_top`` uses 4 ways (64 sets) in
enclosure-100g and 2 ways (4 sets) in boot-25g.

Interfaces
----------

================================ ======================================================
Ports                            Function
================================ ======================================================
``s_wqe_req_*``                  WQE request: ``qpn``, ``idx``, ``sq_pi``, ``sq_base``,
                                 ``sq_log``, ``tag``
``m_wqe_rsp_*``                  WQE response: ``tag``, ``hit``, ``err``, ``seg[512]``,
                                 ``last``; out of request order (Architecture, "WQE
                                 response")
``s_db_hint_*``                  doorbell hint: ``valid``, ``qpn``, ``sq_pi``; no ready
``s_qp_new_*``                   QP notice: ``valid``, ``qpn``; no ready. In ``omr_top`` each
                                 write of a QP's context word 0 by the register file's QP
                                 command (creation included)
``m_rd_req_*``                   DMA read requests: ``addr``, ``len``, ``tag``
``s_rd_data_*``                  DMA read data: ``data[DATA_W]``, ``last``, ``tag``, ``err``
``cfg_desc_refill_thresh[3:0]``  refill threshold in segments
``evt[7:0]``, ``init_done``      counter events, cell records cleared
================================ ======================================================

RAMs and records
----------------

- Data RAM: ``omr_ram_1r1w``, ``DESC_CELLS * DESC_SLOTS`` words of 512 bits (128 KB in
  enclosure-100g, 2 KB in boot-25g). Segment ``i`` of the owner's SQ lives in slot
  ``i mod DESC_SLOTS`` of the cell, so the cell is a sliding window over the SQ and a WQE that
  wraps at the ring end or at the slot end needs no special case. Cell ``c`` is way
  ``c mod DESC_WAYS`` of set ``c / DESC_WAYS``.
- Record RAM: ``omr_ram_1r1w``, one record per cell (177 bits in enclosure-100g, 161 in
  boot-25g with one way; 2 bits more with 4 ways, 1 with 2): ``valid``, ``owner`` (QPN bits
  above the set index), the window ``base`` (SQ index
  of the oldest valid segment), ``end`` and ``count`` (kept both, so that no decision adds them),
  ``infl`` (a refill for the current owner and sequence is in flight), ``seq`` (refill sequence
  number, 5 bits), ``used`` (the owner has had a hit since it took the cell), ``deny`` (requests
  of other QPs refused while ``used`` is 0, 8 bits), ``sq_base`` and ``sq_log`` of the owner
  (learned from its requests; used by hints and replayed requests), ``err`` (a segment of the
  current refill returned a DMA error), the waiting request (``wait``, ``woken``, ``tag``,
  ``idx``, ``sq_pi``), and the WQE length of each slot (3 bits per slot: the control-segment
  ``nseg`` byte of the segment in that slot, 0 or above 5 counted as 1, decoded when the segment
  lands). Cleared by an init walk after reset (``DESC_CELLS`` cycles).
- Cell choice copies (``omr_desc_ways``, flops, with more than one way): each cell's owner tag and
  its ``valid``, ``used`` and held (``wait`` or ``woken``) bits, written with every record write
  (the init walk included), so that a request's cell is known when it enters stage 1; and one
  rotating way number per set (2 bits x 64 sets in enclosure-100g, 1 bit x 4 in boot-25g).
- Replay FIFO (16 entries of tag, QPN, index, producer index, in flops): woken requests on their
  way back to stage 1.
- Response FIFO (4 entries), issue and tracking FIFOs (16 entries each), in flops.

Pipeline
--------

::

   replay FIFO ---+
   s_wqe_req -----+--> [arbiter] --> stage 1: read   --> stage 2: forward,   --> sizing -> issue
   landed segment +                  record, slot of     decide, record         FIFO (16) -> m_rd_req
   (refill unit)  |                  idx (request)       update, data write      |
   doorbell hint -+                                        |        |          tracking FIFO (16)
                                                           v        v             |
                                          response FIFO (4) <- first beat     s_rd_data beats
                                          m_wqe_rsp          / sequencer      -> segment (refill unit)

Stage 1 takes a QP notice first; otherwise a landed refill segment or a request (they alternate
priority when both wait); a request is a replayed waiting request if one is in the replay FIFO,
otherwise a new one; a hint goes when neither does (with more than one way, also not while a new
request is offered, since the cell choice serves one QPN per cycle).

Cell choice (``omr_desc_ways``, combinational before stage 1's record read): for the notice, else
the offered new request, else the hint, the QP's set is read from the copies: the way whose
valid owner tag matches; without a match the victim: an invalid way with nothing held in it (a
cell can be invalid and held only after a QP notice, below); else the rotating way if
its owner has used it and nothing is held in it; else the lowest way that is so; else the
rotating way. Each set has its own rotating way, which steps by one at every takeover in that set
(with the record write of the taken cell), so the cells of a set are taken in turn, oldest
takeover first, whatever the order in which the QPs of other sets come. (One rotating way for the
whole cache, stepped by every takeover, lets a regular pattern of QPs across sets take the same
way of a set each time, so that two active QPs of one set could evict each other with two other
ways of the set idle.) Stage 2 then applies the rules below to
the chosen cell's record as before (a victim with an unused window is not taken before ``deny``
reaches 255, and never while a request waits in it). A replayed request and a landing carry
their cell. The copies are written with the record, so a lookup sees every record write of an
earlier cycle; a record written in the lookup's own cycle is a landing, a hint or a notice
(requests are never back to back in stage 2), none of which gives a QP a cell, so a QP never
holds two cells of its set. A hint whose QP takes a cell in that same cycle misses it (the hint
is then dropped); a notice takes that cell (QP notice, below). A request reads its cell record
and the slot of its index; a landing or a hint reads the record of its cell. Stage 2 decides
and writes the record back in the same cycle.
A request is admitted only when stage 2 holds no request and the response sequencer is idle:
then all data reads of a request are done before the next request can change a window, and the
only record changes in between come from refill segments and hints, which never write a slot
inside the window. No stage 2 decision reads the data RAM: the WQE length comes from the record
(one 3-bit field selected by the slot), the window offset ``idx - base`` and the segments ahead
``end - idx`` are two independent subtractions, so the decision is about one adder deep behind
the record read and its forwarding multiplexer. The data RAM output only feeds the response.

Request (stage 2), with ``ahead = end - idx``:

- Hit: the owner matches, ``idx`` is in the window and the WQE's ``nseg`` segments are all in
  it. The first beat is the slot read in stage 1; the sequencer reads the remaining ``nseg - 1``
  slots, one per cycle while the response FIFO has room. The window slides to ``base = idx``
  (segments before the request are consumed; the WQE itself stays, since a message carried over
  to the next turn asks for it again), ``used`` is set.
- In the window but not all of the WQE yet: the window slides as above, and the request waits
  for the refill in flight, or for the one it starts now (the refill rule below).
- A WQE one segment longer than the cell (``nseg = DESC_SLOTS + 1``, only in boot-25g: 4 slots,
  15 or 16 SGEs), with the whole cell in the window from ``idx`` and ``sq_pi`` covering the WQE:
  hit. The cell's ``DESC_SLOTS`` segments are answered (without ``last``), and the window
  restarts after the WQE (``base = end = idx + DESC_SLOTS``, ``count = 0``, ``seq + 1``) with a
  refill whose first segment is the WQE's last one. Refill segments wait while the sequencer
  still reads slots of this response (so none overwrites a slot still to be sent); the response
  then waits for that segment and sends it as its last beat from stage 2 (it is also written
  into the cell, for the following WQEs). Requests wait meanwhile, for one DMA read latency.
  Without a refill credit the request waits for one (credit wait, below).
- Owner matches but ``idx`` is outside the window: if a refill is in flight and ``idx`` is less
  than ``DESC_SLOTS`` ahead of ``base``, wait for it; otherwise the window restarts at ``idx``
  (``count = 0``, ``seq + 1``), which drops whatever refill is still on its way, and the request
  waits for the new refill.
- Another QP owns the cell: the requester takes the cell (``owner``, ``base = end = idx``,
  ``count = 0``, ``seq + 1``, ``used = 0``, its ``sq_base`` and ``sq_log``) and waits for the
  refill, if the cell is invalid, or its owner has used it, or ``deny`` has reached 255, and no
  request waits in the cell; otherwise the answer is ``hit`` 0 (the cell is held by another QP)
  and ``deny`` counts up. This keeps two QPs of one cell from evicting each other's fills before
  either uses them when more QPs are active than there are cells; the count bounds the wait for
  a cell whose owner does not come back. ``deny`` is cleared when the owner comes back inside its
  window and on a restart or takeover.
- Refill: after a slide, when fewer than ``cfg_desc_refill_thresh`` valid segments remain from
  the request index to the window end (the requested WQE's own segments count) or the WQE is not
  yet all in, no refill is in flight, the cell has a free slot and the SQ holds segments past
  the window; and always after a restart or takeover. It needs one of the 16 refill credits;
  a request whose WQE needs the refill (not all in the window, no refill in flight), a restart
  or a takeover finds none free waits for one (credit wait, below); a refill that only tops up
  the window past a WQE that is all in is not started.
- The SQ holds segments past an index when ``sq_pi - index`` (mod 2^16) is nonzero and below
  2^15: a difference with the top bit set comes from an older producer index (a request or hint
  carrying the producer index of an earlier doorbell, while a later hint has already extended
  the window) and never starts a refill, so no refill reads past the latest producer index. The
  ring holds at most 2^15 segments (``sq_log`` up to 15).

Waiting requests. A request that waits is stored in its cell record (one per cell, at most 16 in
all, counted; a request that would wait when 16 wait or another request waits in its cell is
answered ``hit`` 0). A cell with a waiting request is not taken over. When a landing of the
cell's current refill completes the waiting WQE (the waiting index is in the window and its WQE
length, from the record or from the segment landing now, ends at or before this segment) or
the refill's last segment lands, the request is woken: it goes to the replay FIFO and the
record keeps it (``woken``) so the cell stays held until the replay reaches stage 2. The replay
is decided like a new request (its ``sq_base`` and ``sq_log`` from the record), answered as a hit
in the normal case, or waits again (a WQE that needs a second refill, for example at the ring
end). If the record has ``err`` set and no refill is in flight, the replay is answered with
``err`` (``hit`` 0, one beat) and ``err`` is cleared: a failed refill is not refetched for the
request that waited for it (the segmenter stops the QP, Architecture, "WQE response"); a later
request of the QP refetches once. A replay whose cell has another owner is answered ``hit`` 0
and never takes the cell (the record's ``sq_base`` would be another QP's). Hits of other cells
pass waiting requests, so responses leave out of request order; the tag tells them apart.

Credit wait. A request that would start a refill (a slide whose WQE is not all in, a long WQE's
tail, a restart or a takeover) when no refill credit is free waits in its record like any
waiting request (counted among the 16, the same ``hit`` 0 when it may not wait), marked
``cwait``, and its cell enters the credit wait FIFO (16 entries of cell and slot, in flops: one
per waiting request at most). A takeover takes the cell at once (owner, ``sq_base``,
``sq_log``, ``base = end = idx``, ``count = 0``, ``used = 0``, ``infl`` cleared, ``seq + 1``:
no earlier refill of the cell matches it); a slide or restart leaves the window as it is. While the FIFO holds an entry no other decision starts a
refill (hints and requests see no credit), and each free credit is reserved for the FIFO's head,
which moves to the replay FIFO (in a cycle without a landing in stage 2, whose wake has the
replay FIFO's input). The replay is decided like a new request with its reserved credit, so it
starts its refill (or, if a landing meanwhile brought its WQE, is answered) and gives the
reservation back in that stage 2 cycle. A landing does not wake a request marked ``cwait`` (its
wake is the credit's). So a shortage of credits makes a request wait for the refill it needs,
woken by a credit, and never ends its turn with ``hit`` 0 (which the segmenter would answer with
a second turn).

QP notice. Every write of a QP's context word 0 sends a notice, whatever its state (the
re-creation sequence sends three: the reset write of word 0, the line in the reset state, then
ready-to-send; Architecture, "QP notice"). A notice is held in a register and taken by stage 1 in
the next cycle (ahead of every other event; notices come from firmware QP commands, many cycles
apart). Its cell is the one the cell choice gives for its QP, or, when stage 2 holds a new
request of the same QP in that cycle, that request's cell: the request may be taking a cell that
the one-cycle-old choice does not show yet, and since a QP never holds two cells of its set, the
request's cell is the QP's whenever the QP has one (a compare of registers, beside the lookup).

In stage 2 a notice *ends* the QP's window whenever the chosen record has the QP as its owner,
in any state of the record: the record is made invalid (``valid``, ``infl``, ``err``, ``used``,
``count`` and ``deny`` cleared), so no later request of the QPN is answered from it, whichever
life of the QP the request belongs to. Refill segments still on their way find the record
invalid and are dropped (event 6); the next owner's reset advances the sequence number past
them. A request waiting in the cell is not lost and is never answered from the ended window:

- it stays in the record (``wait``, with ``woken`` or ``cwait`` as it was), so the cell stays
  held: it is not taken over, and the cell choice takes an invalid cell as a victim only when
  nothing is held in it;
- one waiting for a landing is woken by the notice (no landing of the dropped refill would wake
  it) and goes to the replay FIFO, where its place is reserved like every waiting request's; one
  already woken is there; one waiting for a credit is replayed when a credit is handed to it (its
  reservation is given back at its replay);
- its replay finds the record invalid and is answered ``hit`` 0 (event 2), with no refill and
  never with ``err``: a refill error of the ended window is not reported (it would stop the QP and
  report a QP error on the new life). The segmenter ends its turn with ``RETRY``; the QP's next
  turn reads the context afresh: in the reset state it stops (``STOPPED``), in the new life it
  requests from the new ring, takes a cell and refills from its own SQ base.

A refill for the waiting request from the new ring is not possible here: the record's SQ base
and size are the waiting request's, read with the context before the notice. One response is
completed from the ended window's refill: a WQE longer than its cell whose cell's segments were
already answered when the notice came (a response already begun) gets its tail segment from the
refill its hit started (matched by the record's owner and sequence, which no other event changes
while the sequencer waits); that segment is not written into the cell. So a QP created again with
the QPN of an earlier one is never served the earlier window. A request that the segmenter sent
before the notice and that reaches stage 2 after it belongs to the earlier life and may fill a
window again from the earlier ring; the re-creation's next notice ends that window, and the last
(ready-to-send) notice ends every window filled before it, as long as the segmenter sends no
request of a turn that read the context before that notice (Segmenter document). Every request
is answered exactly once: the segmenter's slot holds one request at a time and waits for its
answer by tag, so none waits for an answer that does not come.

Doorbell hint. The hint is held in a register until stage 1 takes it (a newer hint replaces one
not yet taken). In stage 2, if the record's owner is the hint's QP, no refill is in flight, the
cell has a free slot, the SQ holds segments past the window end (rule above) and a credit is
free (none is while requests wait for credits), the refill of the segments past the window
starts with the record's ``sq_base`` and ``sq_log``. Otherwise the hint is dropped; the
segmenter's request refills anyway.

Refill issue and return (``omr_desc_refill``): a registered sizing stage computes ``n = min(free
slots, sq_pi - e, segments to the ring end)`` from the refill's first index ``e``, address
``sq_base + 64 * (e mod 2^sq_log)``, length ``64 n``; a refill never crosses the ring end (the
next one continues from the ring start) and so is contiguous in DRAM. The request goes to the
issue FIFO and, when the DMA engine takes it, its ``(cell, owner, seq, first index, n)`` goes to
the tracking FIFO. Refill data returns in request order. Beats are gathered into 64-byte
segments (4 beats at ``DATA_W`` 128); each segment enters stage 1 with its cell, owner, sequence,
SQ index (first index plus its position) and decoded WQE length. Stage 2 writes it into its slot
and counts it only if the record still has that owner and sequence and the segment is the next
one of the window (``idx == end``); otherwise it is dropped (the cell was taken by another QP or
restarted since the refill was issued, or an earlier segment of the refill was bad). A segment
with ``err`` set on any beat is not written and sets the record's ``err``. The refill's last
segment clears ``infl`` if the sequence matches.

Hazards and how they are handled
--------------------------------

- Record read-modify-write: every stage 2 event writes its record; an event in stage 1 of the
  same cell takes the record from a forwarding register (the previous cycle's write), since the
  RAM returns the old word on a same-cycle read and write.
- Slot read in stage 1 while a refill segment is written in stage 2: the request's first beat
  takes the written segment from a second forwarding register when the slot matches.
- Refill landing in a slot that a queued response still has to read: cannot happen. Refills
  only write slots outside the window; the window changes only through requests, and a request
  waits until the sequencer has read every slot of the previous request. The one exception, the
  restart after a WQE longer than the cell, holds every refill segment in stage 1 until the
  sequencer has read the cell's slots.
- A stale refill meeting its own sequence number again: the sequence number has one bit more
  than needed to count the 16 refills that can be in flight, and it advances only when a refill
  of the cell is decided or at a takeover that waits for a credit (whose replay is the cell's
  next decision and decides its refill). Refills return in request order, so while a stale
  refill is outstanding at most 15 refills decided after it are, and the cell's sequence number
  advances at most 31 times (15 refills, 15 takeovers before them, one takeover still waiting):
  it cannot come back to the stale value (32 values).
- A waiting request lost: a request waits only in a record; the record is not taken over or
  restarted while it waits (a takeover needs no waiting request; a second request of the same
  QP, which the segmenter never sends, is answered ``hit`` 0), and the refill it waits for always
  returns its last segment (the DMA engine delivers every beat, with ``err`` on failed ones), so
  every waiting request is woken. A QP notice ends the window but not the request: it wakes a
  request that waits for a landing (the refill's landings no longer match the invalid record),
  and the replay is answered ``hit`` 0. The replay FIFO has a place for every waiting request;
  the notice's wake and a landing's wake never share a cycle (one stage 2 event), and the credit
  wait FIFO's move waits for a cycle without either.
- A long WQE's tail awaited by the sequencer when a notice ends the window: the tail is matched
  without the record's ``valid``, so the response completes (above).
- A refill started from a stale producer index: excluded by the rule on ``sq_pi - index``.

Latency and throughput
----------------------

Request to first response beat on a hit: 2 cycles (stage 1, stage 2 and response FIFO). A hit of
``k`` segments: beats at 2, 4, 5, ..., k + 2. A waiting request: woken in the stage 2 cycle of
the landing that completes its WQE, first beat 3 cycles later (replay FIFO, stage 1, stage 2,
response FIFO) if stage 1 is free. One request per 2 cycles for single-segment WQEs (``1 + k``
cycles for ``k`` segments); refill segments and hints use the cycles between requests.
Doorbell hint to refill request at the DMA port: 4 cycles (hint register, stage 1, stage 2,
sizing, issue FIFO).

Storage arithmetic and the 1,024-QP case
----------------------------------------

Cells are in sets of ``DESC_WAYS`` (256 cells of 8 slots as 64 sets of 4 in enclosure-100g, 8 of
4 slots as 4 sets of 2 in boot-25g). Up to 256 active QPs (four per set in enclosure-100g) are
each held in a cell whatever their numbers: QPs whose low QPN bits agree no longer evict each
other, as they did with one cell per low-bits value, and with the per-set rotating way the cells
of a set are taken in turn, so four active QPs of a set settle in its four cells whatever order
their doorbells come in. Set conflicts remain: more than four active QPs in one set of 64 (QPNs
equal modulo 64) share its four cells.

With 1,024 active QPs served round-robin one packet per turn (the 1,024-QP context-miss
measurement), 16 QPs share each set of four cells and fifteen others of the set take a turn
between two turns of a QP, so with any replacement (least recently used included) a QP's window
is evicted before its next turn and every turn refills: one DMA read latency per turn. A
doorbell hint then finds no cell of its QP and is dropped (the hint refills only a cell its QP
owns, whose record holds the SQ base and size), so prefetch does not help there. Waiting for the landing turns that from a turn
without a packet into a turn that is one memory latency longer; the segmenter's 16 turns in
flight hide it if they fit in the latency, about (200-cycle memory read + context fill + about
20 cycles) / 16 per 4 KB packet against 131 cycles per packet at 100 Gb/s. The takeover rule
(an unused window is kept until ``deny`` reaches 255) keeps two QPs of one cell from evicting
each other's fills before either uses them.

What would remove those refills is a shared pool of the 2,048 slots with per-QP lists: 2,048
slots / 1,024 QPs = 2 slots per active QP, enough for the next WQE of every QP when WQEs are one
or two segments. Its per-QP state (list head 11 bits and count 4 bits) would have to fit the
32-bit per-QP on-chip budget beside the scheduler's 16 and the timer wheel's bits (Architecture,
"On-chip state indexed by QPN"), or live in the QP context; it is not built. In boot-25g the 8
cells cover the 64 QPs at one cell for 8 QPs.

Decisions and limits
--------------------

- A WQE longer than a cell is served as above, one DMA read latency slower than a hit. If a DMA
  error hits its last segment, that segment is sent as zeros: its SGEs have zero length, and the
  segmenter rejects the WQE unless the earlier SGEs already cover the length (then the zeroed SGEs
  carry no data anyway). If ``sq_pi`` does not cover the whole WQE (a firmware error), only the
  cell's ``DESC_SLOTS`` segments are answered, ``last`` on the final one, and the segmenter stops
  the QP with a WQE error.
- An ``nseg`` field of 0 or above 5 is treated as 1 (the segmenter reports the WQE as invalid).
- A WQE whose producer index does not cover it when only part of it is in the cell (a firmware
  error): no refill can bring the rest, the answer is ``hit`` 0.
- ``err`` goes to the segmenter, which stops the QP and reports it to the QP error path with
  status local DMA error (Architecture, "WQE response"); the cache never refetches the failed
  refill for the request that waited for it.
- A hint that arrives while a refill of the cell is in flight is dropped, so only the
  segmenter's request refills the segments past that refill.
- ``m_rd_req_tag`` counts refill requests (mod 256); the data's tag is not needed, as data
  returns in request order.
- Any write of word 0 (a class change under traffic, leaving the error state) also ends the
  QP's window, and a request of the QP waiting in it is answered ``hit`` 0: one turn and one
  refill more, never a wrong WQE.
- A notice in the cycle in which a new request of the same QP is in stage 2 takes that
  request's cell (the cell choice is one cycle old); a replayed request takes no cell, so the
  cell choice shows its cell.
- The cell choice copies sit in flops (enclosure-100g: 256 cells x 12 bits of owner tag and 3
  flags); the lookup is a set select, four compares and a priority choice in front of the record
  RAM's read address.

Counter events
--------------

=== ===========================================================================
Bit Event
=== ===========================================================================
0   WQE request accepted (replays not counted)
1   hit answered
2   ``hit`` 0 answered (``err`` included)
3   cell taken over by another QP
4   refill request issued to the DMA engine
5   refill segment written
6   refill segment dropped (stale: cell taken or restarted, or out of place)
7   refill segment with a DMA error
=== ===========================================================================

Checks
------

``dv/assertions/omr_desc_cache_chk.sv`` (bound): handshake rules, refill request shape, refill
data only for issued refills with ``last`` exactly on the final beat, no overflow of the
response, issue, tracking and replay FIFOs, the refill credit bound, the bound of 16 waiting
requests, one request in stage 2 and the sequencer at a time, one data RAM read per cycle, and
the response shape (each response answers an accepted request not yet answered, matched by tag
in any order; continuation beats are hits of the same tag; ``hit`` 0 is one beat; ``err`` only
with ``hit`` 0).

What was run
------------

- The QP notice ending the window also while a request waits (this version): ``make lint`` and
  ``make elab`` clean on both configurations. ``unit/desc_cache``: all eleven runs pass (seeds 1
  to 3, the bound checker on, the replay assertion included), with the reference model's notice
  rule and the directed notice phase written from "QP notice" above. That phase checks against
  the model, and its counter events against the model's: a window ended, and its QP, created
  again with other WQEs at the same SQ indices, answered with them after a refill (three times);
  a notice while a request waits for a refill that the DMA model holds: the request answered
  ``hit`` 0 within 200 cycles with the refill still held, the refill's segments then dropped
  (event 6, none written), the new life's WQEs at the same indices answered after a refill of
  their own (three times); a notice driven in the cycle in which a new request of its QP that
  takes a cell is accepted, and one and two cycles later, each request answered ``hit`` 0 and its
  refill's segments dropped; with more than one way the same with the notice of another owner of
  the set driven two cycles earlier, which ends a cell that the request's cell choice does not
  see yet and the notice's would give (three times); in boot-25g a notice while a WQE longer than
  the cell waits for its held tail segment: the response completed with the tail (5 segments
  checked against the send queue), no segment written into the cell (twice). The credit wait
  runs add a notice while a request waits for a credit (all 16 held by hint refills): the
  request is not answered until the credits come back, then ``hit`` 0 without a refill, and
  asked again it is a hit. The earlier version
  of the cache fails that phase at its first notice with a waiting request (the request not
  answered 200 cycles after the notice, ``DESC_NOTICE_WAIT``; let go, the earlier life's segment
  is written into the cell and the new life's request is answered from it, ``DESC_RSP_DATA``);
  the takeover case and the long WQE case, run alone, fail there too (``DESC_MODEL_HIT``; the
  long WQE's response never completes, ``DESC_RSP_LOST``), and so does the credit wait case
  (answered a hit after a refill, ``DESC_CWAIT_NOTICE``). A copy of this version with the
  notice's select of the stage 2 request's cell disabled passes every case but the one after
  another owner's notice, which it fails (``enc_s1``, ``boot_s1``: ``DESC_MODEL_HIT``). Not
  reached: a notice while a request is woken (in the replay FIFO); notices in the random
  phases. Top-level runs, all passing: boot-25g
  ``park_recreate_a``, ``park_recreate_b``, ``write_basic``, the seven ``axi_err_*``,
  ``cq_overflow``, the four ``aeq_full_*``, ``read_req_directed``, ``read_req_random``,
  ``read_req_lossy``, the ``read_recreate*`` (eight) and ``resp_recreate_psn``, ``_rwqe``,
  ``_wb``; enclosure-100g ``write_basic``, ``axi_err_gather``, ``cq_overflow``,
  ``read_recreate``, ``read_req_random``, ``resp_recreate_rwqe``, ``read_recreate_race``,
  ``read_recreate_race_fifo``, ``resp_recreate_wb``; ``retx_recreate_boot``,
  ``resp_recreate_serr_boot`` and ``ack_recreate_flush_boot`` fail with their listed
  signatures. None of the top-level runs is known to reach a notice while a request waits.
  ``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1``): 39,570 cells (39,287
  before), 7,466 flip-flops, 12 macros, 6,621 um\ :sup:`2`; worst setup slack on core_clk +161.1
  ps at the slow corner before placement (``s2_rec_fwd_reg`` to the output ``evt``);
  combinational input-to-output paths -448.9 ps (``s_wqe_req_valid`` to ``evt``, 6 failing
  endpoints, as before). The new logic on a timing path: the notice's cell select (a compare of
  registers) in front of the record RAM's read address, beside the lookup.
- The credit wait (this round): ``make lint-verilator lint-slang`` clean; ``unit/desc_cache``
  (eight runs) pass (its credit phase fills the 16 waiting places, so its 17th request is still
  answered ``hit`` 0); the credit wait itself is reached by ``enc_cwait_s1``, ``enc_cwait_s2`` and
  ``enc_dm_cwait_s1`` (16 takeovers waiting with every credit held by hint refills, woken in
  order; enclosure-100g only: boot-25g's 8 cells cannot hold 16 refills with a cell free for
  another QP's request); top-level runs at
  enclosure-100g ``tput_64b_256qp`` (4.20 cycles per packet, 4.28 before), ``rate_limit`` (4.0012,
  5.9950 and 8.0017 bytes per cycle) and ``write_random`` pass, ``tput_64b_db`` (5.70 cycles per
  packet against at most 5, 6.65 before) and ``lat_doorbell`` (74.5 cycles against 60, unchanged)
  miss their targets as listed known failures; at boot-25g ``sched_drr`` (shares 0.1062 / 0.2024 /
  0.2934 / 0.3981 against quanta 1:2:3:4), ``park_recreate`` (cases a and b), ``write_basic`` and
  ``retx_sr`` pass. On the probe build described in the Segmenter document, ``top/tput_64b_db_enc``
  answered 256 of its 257 measured WQE requests as hits before this change (one ``hit`` 0, a second
  turn) and all 256 after it. Yosys census of the unit alone (word-level cells after ``synth -run
  :fine``, flop bits), before and after: enclosure-100g 1,322 and 6,731 against 1,435 and 6,928;
  boot-25g 833 and 5,894 against 946 and 5,995 (the credit wait FIFO of 16 cell and slot entries,
  the reservation count; the record RAM one bit wider).
- ``make lint`` and ``make elab``: clean on both configurations.
- Set-associative cells (4 ways at enclosure-100g, 2 at boot-25g, as ``omr_top`` sets them; one
  rotating way per set): the unit test ``dv/tests/unit/desc_cache`` runs at those ways
  (``enc_s1`` to ``enc_s3``, ``boot_s1`` to ``boot_s3``) and direct-mapped (``enc_dm_s1``,
  ``boot_dm_s1``, ``WAYS=1``). Its reference model chooses each request's cell by the rule
  above (matching way, lowest invalid way, the set's rotating way if used and not held, lowest
  such way, rotating way) and predicted every answer, refill and counter event of the ordered
  phases at both sizes. Directed, from this document: a request for the first WQE of a hint's
  refill still in flight waits for the landing and is answered then with no refill of its own;
  a set whose every cell holds a waiting request refuses another QP 260 times with no takeover;
  with every cell of a set owned by a QP whose refill failed, a QP takes a cell at its 256th
  request; the reassignment race (the owner's refill held while another QP of the set takes the
  cell; its data dropped, the taker answered with its own) six times; refill errors answered
  once with ``err`` and not refetched; a QP created again (QP notice) with new WQEs at the same
  SQ indices answered with them after a refill, a notice while a request waits leaving it.
  Prefetch over many QPs: as many QPs as cells, 4 per set (2 at boot-25g) with QPNs equal in
  their low 8 bits (3 at boot-25g), which a direct-mapped cache would put in one cell: after each
  took a cell, 768 of 768 doorbell hints refilled (24 of 24 at boot-25g) and 768 of 768 requests
  were hits without waiting and without a refill of their own. 1,024 QPs in turn (all 64 at
  boot-25g), a hint before each request: 2,048 requests (128), each took over a used cell and
  waited for one refill (1.00 refill per request), none refused, no hint refilled (its QP had
  lost its cell), as the storage arithmetic above predicts. Then random traffic over the 1,024
  QPs with a hint at every doorbell and up to 16 requests in flight, DMA errors and latency 20
  to 200 cycles: every hit's segments checked, every request answered, every QP drained
  (enclosure-100g seed 1: 2,362 hits in 65,828 cycles). All eight runs pass. Top-level runs
  with these cells: boot-25g ``write_basic``, ``write_basic_16sge``, ``write_imm``,
  ``write_random_long``, ``write_backpressure``, ``write_reset_core_b``, ``write_reset_mac_a``,
  ``write_loss``, ``write_dup_reorder``, ``driver_write``, ``rate_limit`` and ``sched_drr``, and
  enclosure-100g ``write_basic`` pass; ``lat_doorbell`` measured 77.94 cycles against 60
  (missed, as before); ``tput_ctx_miss`` measured 97.6 % of all-hit (97.57 against 99.95 Gb/s,
  1,024 QPs; target at least 90 %), run alone after it reached the runner's 30-minute wall-clock
  guard on the loaded shared machine.
- A private smoke simulation outside the repository (the unit testbench's send queues and DMA
  model, with responses matched by tag instead of request order, doorbell hints on half of the
  posts, DMA errors on 2 % of segments, the three random phases including reset under traffic)
  passed on both configurations, seeds 1 to 4 (seed 4 without hints): every hit's segments
  equal to the posted ones, every QP drained, the bound checker on. Two planted faults (a
  response tag bit inverted; an issue FIFO of 2 entries) were caught by ``a_rsp_has_req`` and
  ``a_issue_fifo_room``.
- The unit test ``dv/tests/unit/desc_cache`` (written from this document and the Architecture
  document's "WQE response" and "Doorbell hint", independently of the RTL): six runs,
  both configurations, seeds 1 to 3, random initial state, the bound checker on; all pass
  (run by hand as well: boot-25g seeds 1 to 12, enclosure-100g seeds 1 to 8, all pass).
  Its reference model predicts, for one request at a time, every answer (hit at once, hit after
  waiting for the landing, ``hit`` 0, ``err``), every refill request (address and length, a
  woken request's second refill included) and the counter events; its directed parts check
  prefetch by a hint (the next request a hit without waiting, no refill between), a stale
  producer index, a hint of a QP that does not own the cell and a hint while the cell's refill
  is in flight starting nothing, a refill error
  answered once with ``err`` and not refetched until the next request, refusals while a request
  waits in the cell (260, past the bound, with no takeover), the bound of 255 refusals of an
  unused cell, the 16 refill credits in use by 16 waiting requests (enclosure-100g only; the
  17th request answered ``hit`` 0 at once, a hit of another cell passing them), and the
  reassignment race (a stale refill dropped, the waiting taker answered with its own data, the
  earlier owner answered ``hit`` 0 and not lost; the run fails unless the race is reached); its
  random parts (up to 16 refills in flight, hints, DMA errors, reset under traffic) check every
  hit's data, every refill's address, every request answered, and require answers out of
  request order and waiting requests passed by hits of other cells, but not the reason of a
  ``hit`` 0 (only the model does, one request at a time). Per run figures are its ``MEASURE``
  lines: in every run the hit latency measured 2 cycles and the doorbell hint to refill request
  4 cycles, as above (both checked). Not reached: in boot-25g, 16 refills in flight or 16
  waiting requests (8 cells); the bound of 16 waiting requests apart from the credit bound
  (each waiting request there had a refill of its own); a request woken before its refill's last segment whose replay came after that segment (in
  every run the replay came first, so the optional threshold refill the model allows for that
  order never occurred). Two faults planted in a copy of the design were caught: a woken
  request answered with its tag's low bit inverted (``DESC_RSP_TAG`` and the checker's
  ``a_rsp_has_req``), and waking only when the waiting WQE is complete, not at the refill's last
  segment (``DESC_RSP_LOST``, a waiting request never answered). Seen in the random runs: after
  a DMA error on the last segment of a WQE longer than the cell, the window restarts one index
  behind the consumer index, and a later hint refills from there; when the producer index has
  moved more than a ring ahead of that index, the refill reads a ring slot firmware has since
  reused (the segment lands under the old index and is never handed, the next request slides
  past it). The rule on ``sq_pi - index`` above does not bound the difference by the ring size.
- Top-level runs passing: boot-25g ``write_basic``, ``write_basic_16sge``, ``write_random``,
  ``write_backpressure``, ``write_imm``, ``write_reset_core_b``, ``write_reset_mac_a``,
  ``rx_malformed``, ``regs_check``; enclosure-100g ``write_basic``, ``write_basic_16sge``,
  ``write_random``, ``write_backpressure``, ``lat_doorbell`` and ``tput_ctx_miss``
  (figures in the README's measured results: 1,024-QP throughput 100.0 % of all-hit; doorbell
  to first TX beat 75.5 cycles against 60, missed).
- Yosys census of this unit alone (``read_slang``, ``synth -run :fine``, ``techmap``, flattened;
  generic cells, flop bits, RAMs): enclosure-100g 15,934 cells, 5,877 flops, RAMs 256 x 177
  (records) and 2,048 x 512 (data); boot-25g 15,188 cells, 5,827 flops, RAMs 8 x 161 and
  32 x 512. Most flops are 512-bit segment registers (landing, forwarding, the 4-entry response
  FIFO).
- ``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1``, the boot-25g half of
  ``make synth SYN_UNITS=desc``): 39,287 cells, 7,466 flip-flops, 12 macros, 6,634 um\ :sup:`2`;
  worst setup slack on core_clk +208.7 ps at the slow corner before placement (from ``s2_idx_reg``
  to the output ``evt``); combinational input-to-output paths -410.8 ps (``cfg_desc_refill_thresh``
  to ``evt``, 6 failing endpoints). Enclosure-100g was not run through the flow.

Not built
---------

The debug window read of descriptor cells. A shared pool of slots with per-QP lists (above), which
would keep the next WQE of each of 1,024 active QPs resident.
