Context cache
=============

``rtl/ctx/omr_ctx_cache.v`` and its submodules. A non-blocking, set-associative cache of the
128-byte QP contexts (:doc:`../data_structures`) held in DRAM at ``cfg_ctx_base + 128 * qpn``,
shared by five client units. A miss holds back only the requests of its own QP: they wait in the
QP's logical queue while every other QP keeps hitting and missing. The design follows the
non-blocking resource access of JingZhao: A Framework for Rapid NIC Prototyping, section 4.1.1
(Resource Subsystem): a lookup that sorts requests into a hit FIFO and a miss FIFO, per-connection
logical queues in a dynamic multi-queue, and a reorder buffer larger than the memory
bandwidth-delay product. A logical queue exists only while its QP has requests waiting: it is a
queue descriptor taken from a pool on a miss and returned when the queue drains. The only array
in the cache indexed by QPN is the poison RAM, one bit per QP (section "Errors"; Architecture
document, "On-chip state indexed by QPN"). Uses ``omr_multi_queue``, ``omr_fifo_sync``,
``omr_ram_1r1w``, ``omr_arb_rr`` and ``omr_prio_enc`` from ``rtl/common``.

=========================== ========================================================================
Module                      Function
=========================== ========================================================================
``omr_ctx_cache``           top: parameters, interconnect, counter events
``omr_ctx_req_arb``         operation arbiter, reorder-buffer credits, slot free list
``omr_ctx_lookup``          tag RAM, poison RAM, parallel way compare, victim choice, decision
                            (line state)
``omr_ctx_bmt``             blocked-miss table (misses that cannot start a fill yet)
``omr_ctx_drain``           logical queues (``omr_multi_queue``), descriptor pool, spill queue,
                            drain jobs, re-injection
``omr_ctx_exec``            hit FIFO, data RAM, read-modify-write and forwarding
``omr_ctx_rsp``             reorder buffer RAM, per-client completion FIFOs, response registers
``omr_ctx_fill``            miss FIFO, DMA read client, fill assembly
``omr_ctx_wb``              write-back entries (line held to the response), retries,
                            poison writes of failed write-backs, DMA write client
=========================== ========================================================================

Parameters
----------

=================== ============== ========= ==================================================
Parameter           enclosure-100g boot-25g  Meaning
=================== ============== ========= ==================================================
``NUM_QP``          16,384         64        QPs (``2^QPN_W``)
``QPN_W``           14             6         QPN width
``CTX_ENTRIES``     512            16        lines
``CTX_WAYS``        4              2         ways per set (power of two, at least 2)
``CTX_ROB_ENTRIES`` 256            16        reorder-buffer slots = requests in flight
``DATA_W``          512            128       DMA data width (128, 256 or 512)
``NUM_CLIENTS``     5              5         client ports (order of ``OMR_CTXC_*``)
=================== ============== ========= ==================================================

Derived (localparams in ``omr_ctx_cache``): sets ``CTX_ENTRIES / CTX_WAYS`` (128 / 8), set
index ``qpn[SET_W-1:0]`` and tag ``qpn[QPN_W-1:SET_W]`` (7 / 3 bits), blocked-miss table
entries (16 / 8: 16 when there are at least 64 sets), write-back entries 16 / 8 (16, at most one per
set; each holds a victim's line until its write response), ``WB_RETRIES`` = 2
more write attempts after a failed one, poison RAM ``NUM_QP`` bits in words of 64 (32 when there
are fewer than 128 QPs): 256 x 64 / 2 x 32 (section "Errors"), hit FIFO one register stage, logical
queues ``CTX_QDS`` =
``CTX_ROB_ENTRIES`` rounded up to a power of two (256 / 16): queue 0 is the spill queue, queues 1
to ``CTX_QDS - 1`` the descriptor pool (255 / 15; section "Queue descriptor pool"). All parameters
are checked at
elaboration (power-of-two ways and sets, ``NUM_QP = 2^QPN_W`` above the set count,
``DATA_W`` in {128, 256, 512}, 2 to 8 clients, 4 to 4,096 slots).

Interfaces
----------

Exact port list of ``omr_ctx_cache`` (client ``i`` of a packed vector at bits ``[i*W +: W]``):

====================================== ========================= ===================================
Port                                   Width                     Function
====================================== ========================= ===================================
``clk``, ``rst``                       1                         core clock, synchronous reset
``cfg_ctx_base``                       48                        DRAM base of the contexts
``s_ctx_req_valid``, ``_ready``        ``NUM_CLIENTS``           client requests
``s_ctx_req_qpn``                      ``NUM_CLIENTS*QPN_W``
``s_ctx_req_write``                    ``NUM_CLIENTS``           1 write (posted), 0 read
``s_ctx_req_op``                       ``NUM_CLIENTS*2``         write operation (below); 0 for reads
``s_ctx_req_wmask``                    ``NUM_CLIENTS*16``        one bit per 64-bit context word
``s_ctx_req_wdata``                    ``NUM_CLIENTS*1024``
``s_ctx_req_tag``                      ``NUM_CLIENTS*8``
``m_ctx_rsp_valid``, ``_ready``        ``NUM_CLIENTS``           read responses
``m_ctx_rsp_tag``                      ``NUM_CLIENTS*8``
``m_ctx_rsp_data``                     ``NUM_CLIENTS*1024``      the whole line
``m_rd_req_valid``, ``_ready``         1                         DMA read client (fills)
``m_rd_req_addr``, ``_len``, ``_tag``  48, 13, 8                 ``base + 128*qpn``, 128, sequence
``s_rd_data_valid``, ``_ready``        1
``s_rd_data_data``                     ``DATA_W``                128 bytes = 1024 / ``DATA_W`` beats
``s_rd_data_last``, ``_tag``, ``_err`` 1, 8, 1
``m_wr_req_valid``, ``_ready``         1                         DMA write client (write-backs)
``m_wr_req_addr``, ``_len``, ``_tag``  48, 13, 8                 ``base + 128*qpn``, 128, entry
``m_wr_data_valid``, ``_ready``        1
``m_wr_data_data``, ``_last``          ``DATA_W``, 1
``s_wr_rsp_valid``, ``_ready``         1                         ``s_wr_rsp_ready`` is always 1
``s_wr_rsp_tag``, ``_err``             8, 1
``m_qperr_valid``, ``_ready``          1                         QP errors (to the completion unit)
``m_qperr_qpn``, ``_status``           ``QPN_W``, 8              QPN, ``OMR_CQS_LOC_DMA_ERR``
``evt``                                8                         counter events (below)
``init_done``                          1                         RAM-held state cleared
====================================== ========================= ===================================

Semantics (:doc:`../architecture`, context cache client port): reads return the line; writes are
posted and modify each 64-bit word selected by the mask by the request's operation ``op``
(``OMR_CTX_OP_*``), applied at the data stage (X2) to the current line, in the QP's request
order:

== ========= =====================================================================================
op Name      New word
== ========= =====================================================================================
0  write     ``wdata`` (the word is replaced; the only operation before this field existed)
1  set       ``word | wdata``
2  clear     ``word & ~wdata``
3  field     bits 63:32 kept; bits 31:0 = ``(word[31:0] & ~wdata[63:32]) | (wdata[31:0] &
             wdata[63:32])``: the low half written under the bit mask in ``wdata``'s high half
== ========= =====================================================================================

Operations 1 to 3 apply to the words of ``OMR_CTX_OP_WORDS`` only (``omr_defs.vh``; words 0 and
11): each such word costs a 64-bit operation select in X2 (about 400 gates), so the select is
built only where a word has two writers; any other masked word is replaced (operation 0) whatever
the operation. A client must not ask for operation 1 to 3 on another word, and a read carries
operation 0 (``omr_ctx_cache_chk``, ``a_req_op``). Adding a word to ``OMR_CTX_OP_WORDS`` gives
it the operations.

Set, clear and field writes are atomic read-modify-writes: the cache reads the word and writes it
back in one execute pass, ordered with every other request of the QP, so two units can update
different bits of one word (the completion unit's error state in word 0, which firmware writes;
the register file's ``rq_pi`` and ``sq_pi`` fields of word 11, written by different doorbells)
without losing either update. Only a write (op 0) of all sixteen words counts as a whole-line
write (the register file's rewrite that clears an error line or a poisoned QP); a set, clear or
field write to an error line is dropped like any other partial write. All requests of all clients for one QP take
effect in the order the cache accepted them (one request is accepted per cycle, so acceptance
order is a total order); a read returns the line with every earlier accepted write applied,
including the reading client's own. Responses to one client for one QP return in request order;
responses for different QPs return out of order (a hit passes a miss). ``s_ctx_req_ready`` is
the round-robin grant and depends on ``s_ctx_req_valid``.

Obligations of a client: tags of its outstanding reads are distinct (they are the only way to
match responses); it accepts responses without waiting for a request of its own to be accepted
(the reorder buffer is shared: a client that stops taking responses eventually holds every slot
and stops all clients); a unit that keeps several requests for one QP in flight orders its own
read-modify-write sequence (the cache orders the requests, it does not combine them).

The debug read of a context line is an ordinary read from the register-file client: it returns
the current line under traffic, ordered with every other request of that QP.

Structure
---------

::

   clients (5) --+
   fill done ----+--> request arbiter --> L1: tag RAM read --> L2: compare 4 ways, decide
   re-injected --+    (credits, slots)    poison RAM read       |      |       |       |
   BMT retry ----+                                              |      |       |       |
   poison write -+                                              |      |       |       |
                      +-------------------------------------- hit    enq    miss    drain job
                      v                                       FIFO    |     FIFO        |
        execute X1: data RAM read                              |      v       |          v
                X2: forward, merge words  <--------------------+  per-QP     fill     drain engine
                X3: write line, ROB write, completion              queues    engine     |
                      |            |                              (multi-    |  DMA rd  | dequeue
                      |            +--> victim line -> write-back  queue) ---+----------+
                      v                  buffer -> DMA write            (fill done, re-injected
            per-client completion FIFOs -> ROB read -> response regs     requests: back to the
                                                                          arbiter)

Every operation passes the lookup pipeline, whose stage 2 is the only place where line state
changes; everything the decision pushes downstream has room reserved, so the lookup pipeline never
stalls (each FIFO push is checked by an assertion). Operation kinds:

- client request (new, from a client port);
- re-injected request (a queued request coming back from its QP's queue);
- fill completion (a line arrived from DRAM);
- blocked-miss retry (a parked miss tries to allocate again);
- poison write (a write-back failed its last attempt: its QP's bit is set, section "Errors").

The arbiter gives a completed fill priority, then a poison write, then a request coming back from a
logical queue (a queued request of a line, or a spilled request), then round-robin over the five
clients and the retry. A client request is accepted when a reorder-buffer credit is free and, for a
read, a slot is free; nothing else. A miss that finds the blocked-miss table or the descriptor pool
exhausted waits in the spill queue (section "Spill queue"), so a shortage of miss resources holds
only the misses that need them: hits, and the register-file client's writes, keep flowing.

Stage 2 pushes the hit FIFO (one register stage: X1 takes every operation the cycle after its
push) directly; every other output it drives (the
enqueue into the logical queues, the drain job, the fill command, the descriptor release) goes
through a stage 3 register, so no path from the tag compare and the decision reaches the enable
or address of a deep RAM (the multi-queue's state RAMs and cell free list, the job and miss
FIFOs, the descriptor free list). The descriptor the decision may take is the output of a 4-entry
flop FIFO, and the table's free flag is a register.

Line state
----------

Tag RAM (``omr_ram_1r1w``, one word per set): per way ``tag``, ``valid``, ``dirty``, ``qmode``
(queued mode: the line's requests go through its logical queue), ``filled`` (the line holds
data), ``qcnt`` (requests of the line in its queue), ``qd`` (the line's queue descriptor while in
queued mode), ``spill`` (spill mark: the line was allocated by a spilled request, so its QP may
still have requests in the spill queue; cleared by any decision in the set while the spill queue
is empty), ``err`` (the line is the error line of a failed or refused fill, section "Errors"),
then one not-recently-used bit per way. 124 bits x 128 sets in enclosure-100g (tag 7, qcnt 9, qd
8: 30 bits per way; 38 x 8 in boot-25g). The word written by stage 2 in the
cycle a stage 1 read is issued is forwarded (a read and a write of one word in one cycle return
the old word).

Poison RAM (``omr_ram_1r1w``, 256 x 64 bits in enclosure-100g, 2 x 32 in boot-25g): one bit per
QP, set while the QP is poisoned (section "Errors"). Stage 1 reads the word of its QP beside the
tag word, for every operation; stage 2 writes the word back when its decision sets or clears the
QP's bit, and the word written in the cycle a stage 1 read is issued is forwarded, as for the tag
RAM. Only stage 2 writes it (and the init walk).

Per-line hit-FIFO count (flops, 2 bits per line): requests pushed into the hit FIFO and not yet
taken by the execute stage. A line with a nonzero count is not a victim.

============================= ==================================================================
Line condition                Meaning
============================= ==================================================================
``!valid``                    free
``valid qmode !filled``       fill in flight; requests queue behind it (merge)
``valid qmode filled``        filled, queued requests being drained; new requests still queue
``valid !qmode``              ready: requests go straight to the hit FIFO
============================= ==================================================================

Decisions (stage 2)
-------------------

Client request or spilled request, way compare of the set (4 in parallel; at most one matches).
A request *spills* (is enqueued in the spill queue, spill count + 1) when it is a client request
and either the spill queue is active (holds requests) and its QP may have requests there (no
matching line and no table entry, or a matching line or entry with the spill mark), or it is a
miss that can neither allocate nor park for want of a descriptor or a table entry; no event
counts the spill itself. Otherwise:

1. match, line ready: push to the hit FIFO; a write sets ``dirty``. Event *hit*.
2. match, queued mode: enqueue in the line's queue (``qd``), ``qcnt + 1``; if the line is
   already filled, push a drain job for this one request. Event *merge* (fill in flight) or
   *hit* (filled).
3. no match, the QP is in the blocked-miss table: enqueue in the entry's queue, table count + 1.
   Event *merge*.
4. no match, allocation possible, no other parked miss in the set and a descriptor free:
   allocate the victim way (``valid qmode``, ``qcnt = 1``, ``qd`` = the new descriptor, spill
   mark if a spilled request), enqueue the request in the new queue, push a fill command into
   the miss FIFO; a dirty victim also takes a write-back entry and pushes a victim read into the
   hit FIFO. Event *miss* (and *eviction* if the victim was valid).
5. otherwise (a descriptor and a table entry free): park (new blocked-miss table entry with the
   new descriptor, count 1, spill mark if a spilled request) and enqueue. Events *miss*, *park*.

A spilled request is counted as *hit*, *miss* or *merge* when it comes back and is decided
again, so each client request is counted once in those three events.

Allocation is possible when the set has no fill in flight (no ``valid qmode !filled`` way: one
fill per set), a victim exists (a way that is free, or ready with no request in the hit FIFO;
dirty only if a write-back entry is free; preference free, not recently used, lowest way), and no
write-back of this QP is pending. Replacement thus never evicts a line with requests pending. An
error line is a clean line like any other and may be a victim.

Fill completion: the way becomes ``filled`` (and ``err`` if the fill failed or was refused; it
stays clean; a failed fill marks its QP, section "Errors"), a fill-write operation carrying the
line enters the hit FIFO, and a drain job for all
``qcnt``
queued requests is pushed. Re-injected request: push to the hit FIFO, ``qcnt - 1``; the last one
(``qcnt`` was 1) ends queued mode and releases the line's descriptor to the pool. Retry: allocate
as in 4 with ``qcnt`` = the table entry's count and ``qd`` = the entry's descriptor (the spill
mark kept while the spill queue is active), and release the entry, or stay parked.

Execute stage
-------------

The hit FIFO feeds the data RAM (``omr_ram_1r1w``, ``CTX_ENTRIES`` x 1024 bits) in order, one
operation per cycle, and is taken every cycle, so it is one register stage (a second entry would
never fill; the per-line hit-FIFO counts keep their 2 bits):

Operations carry handles, not lines: a write's data is written once, at its acceptance, into
the write-data RAM (``omr_ram_1r1w``, ``CTX_ROB_ENTRIES`` x 1024 bits) at an entry taken from
the write-data free list (``CTX_ROB_ENTRIES`` entries, so a write is never refused an entry
while it has a credit), and the arbiter register, the lookup stages, the logical queues, the
re-injection FIFO and the hit register carry only the entry index (in the slot field). A fill
carries no line either: the fill-done register holds it until the fill's operation reaches X2,
a fixed four cycles after the arbiter takes it (no stage between them stalls).

- X1: data RAM read of the line, hit FIFO pop (hit-FIFO count - 1, a write's credit returns);
  a write's data read from the write-data RAM, its entry returned to the free list;
- X2: the line comes from X3 if X3 holds the same line (not yet written), else from X4 (written
  in the cycle of this read, which returns the old word), else from the RAM; a write modifies the
  words of its mask by its operation (replace, OR, AND NOT, or the field write: a 64-bit 4:1
  select after the forwarding select, in the words of ``OMR_CTX_OP_WORDS``), a fill replaces
  the line;
- X3: write the line back (write, fill); a read writes its reorder-buffer slot and reports
  ``(client, slot, tag)``; a victim read writes the write-back buffer entry.

Response stage
--------------

The reorder buffer (``omr_ram_1r1w``, ``CTX_ROB_ENTRIES`` x 1024 bits) holds each read's line from
X3 until its response is read out. Its slot is taken at acceptance, so the buffer never overflows
and the execute stage never waits. One completion FIFO per client (depth ``CTX_ROB_ENTRIES``) lists
the client's executed reads in execution order, which is acceptance order for one QP. A
round-robin arbiter reads one slot per cycle for a client whose response register is empty or
being taken and has no read landing; the slot and its credit return at once; the response is
valid two cycles later. One response per cycle in total, one per two cycles per client.

Fill and write-back engines
---------------------------

Fill: the miss FIFO (one entry per set at most) issues one DMA read per command at
``cfg_ctx_base + 128 * qpn``, length 128, tag = fill sequence number; an order FIFO names the
line of each returning burst (the DMA read client returns data in request order); beats are
assembled and the completed line waits in a fill-done register for the arbiter, which takes it
the next cycle (fills come first once the cache runs); the register keeps the line for the
execute stage's X2 and takes the next fill four cycles after the take (one fill per five
cycles at most: at 512 bits a fill is two beats, at 128 bits eight). A fill
command marked *refuse* (its QP is poisoned) issues no read and completes from the head of the
miss FIFO as the error line (section "Errors").

Write-back: a dirty victim takes a write-back entry (16 in enclosure-100g, 8 in boot-25g), which
holds the victim's QPN and its 128-byte line (line RAM) until the write response. The victim read in
the hit FIFO copies the line into the entry after every older request of that line executed. The DMA
write (tag = entry) is issued, then its beats; a write response without error frees the entry, one
with an error sends the same line again (section "Errors").

Errors
------

No context that is stale (older than the cache's copy) or undefined (read with an error) is ever
used or written back:

- Fill error (``s_rd_data_err`` on any beat of the burst): the fill completes as the *error line*
  (every word zero except the state field of word 0, set to ``OMR_QPS_ERROR``); the way is marked
  ``err`` and stays clean, so it is never written back; the QP is poisoned and reported on the QP
  error output. Reads of the line return the error line; writes to it are dropped (their mask is
  cleared at the decision), except a whole-line write of the register-file client, which makes it
  an ordinary dirty line.
- Write-back error (``s_wr_rsp_err``): the write-back entry keeps the line until the write
  response, so the same line is written again, up to ``WB_RETRIES`` = 2 more times (three
  attempts in all). A success frees the entry. After the third failure the QP is poisoned (its
  DRAM copy is stale) and reported; the entry carries the QP's mark until the mark is in the
  poison RAM (below), then frees once its report was taken.
- Poisoned QP: no QP reported on the QP error output (a failed fill, a write-back that failed
  every attempt) is filled from DRAM again until the register-file client rewrites its whole
  line, however many QPs are poisoned, in one set or in all. Its mark is its bit in the poison
  RAM (section "Line state"), which the stage 2 decision reads for every operation without a
  search, and which takes nothing from the other QPs: no way, write-back entry, table entry,
  descriptor or queue cell is kept for a mark.

  1. A failed fill sets the bit in the decision of its fill completion (the error line is
     installed by the same decision), before any request queued behind the fill is re-injected.
     A refused fill's completion sets it too (it is already set).
  2. A write-back failing its last attempt, in cycle t, turns its entry from pending into
     marked at the same edge: the decision compares the stage 2 QP with the marked entries (the
     16 or 8 comparators of the pending write-backs), so from t + 1 the QP is poisoned, and no
     decision finds it neither pending nor marked. The entry pushes a *poison write* (its index)
     into a FIFO of one place per entry; the request arbiter takes it after a completed fill and
     before re-injected requests and clients, as an operation of its own kind, and its stage 2
     decision sets the QP's bit if an entry still carries the QP's mark, and ends the entry's mark
     at the edge that writes the bit. The entry frees once its mark ended, its poison write was
     taken and its report was taken.
  3. The register file's whole-line write (all 16 mask bits, op 0) clears the bit, and ends any
     entry mark of the QP, when that write reaches the hit FIFO (a hit on the QP's line, or
     re-injected behind a refused or failed fill: the requests queued before it see the error
     line, those after it its data); the line is then dirty and reaches DRAM at its eviction. A
     poison write decided after such a clear finds no mark and leaves the bit clear.

  A fill of a poisoned QP is refused: its fill command carries a refuse flag, the fill engine
  issues no read and completes it at once as the error line (``err`` way, clean), so the QP's
  requests see the error state and the units do nothing more for it (Completion unit document,
  event code 5). A poisoned QP's miss allocates a way and a descriptor like any other miss and
  releases them alike: the error line is clean and is evicted like any line with no request
  pending, and its next miss is refused again.
- QP error output (``m_qperr_*``, architecture stream "QP error: any unit to completion unit"):
  one report per failed fill and per write-back that failed every attempt, status
  ``OMR_CQS_LOC_DMA_ERR``; two FIFOs (fill engine, write-back engine) merged with the fill side
  first. Neither holds a data path while reports wait: the fill engine's FIFO has one entry per
  set (128, 8 in boot-25g) and a fill read is issued only while the fills in flight and the
  reports not yet taken leave an entry free, so a failed fill always finds room and read data
  is never refused for a report (a backlog of untaken reports holds only the issue of new fill
  reads); the write-back engine's FIFO has one entry per write-back entry, and an entry that
  failed stays allocated until its report is taken. Event 7 counts the reports taken. In ``omr_top`` the stream is wired to the
  completion unit.

Logical queues and drain
------------------------

``omr_multi_queue`` with ``CTX_QDS`` queues (256 / 16; queue id = descriptor, never the QPN) and
``CTX_ROB_ENTRIES + 8`` cells of one request each (QPN, client, tag, write, mask, slot; a
write's data stays in the write-data RAM). Every queued request holds a credit, so
``CTX_ROB_ENTRIES`` cells suffice; 8 more cover cells on their way back to the multi-queue's free
list. Drain jobs ("pop n requests of queue q") come from
stage 2 (the fill completion covers every request queued before it; a request queued behind a
filled line brings its own job) and from the spill controller (one request of the spill queue),
so the drain pops exactly what was queued. The drain engine issues one dequeue per cycle while the
4-entry re-injection FIFO has room
reserved for every dequeue in flight (the multi-queue answers 2 cycles later with no
backpressure); re-injected requests re-enter the lookup pipeline with priority over clients, marked
as spilled when they come from queue 0.

Queue descriptor pool
---------------------

A descriptor is taken by a new miss (allocation or park, at the stage 2 decision) and kept in the
line's way state or in its blocked-miss entry, which the decision reads without any search; the
retry that allocates a parked QP's line hands the entry's descriptor to the line. It returns to
the pool when the last queued request of the line is re-injected (``qcnt`` 1 to 0, end of queued
mode). Free descriptors wait in an ``omr_fifo_sync`` of ``CTX_QDS`` entries (RAM) in front of a
4-entry flop FIFO whose head the decision takes; an init walk puts descriptors 1 to ``CTX_QDS - 1``
into it after reset.

Sizing: a live descriptor belongs to a line in queued mode or to a table entry, and each of those
has at least one request queued or on its way back from its queue (``qcnt`` >= 1, table count >=
1); every such request holds one of the ``CTX_ROB_ENTRIES`` credits, and a spilled request holds
a credit but no descriptor. So at most ``CTX_ROB_ENTRIES`` descriptors are live at once: 256 in
enclosure-100g (16 in boot-25g), against the 16,384 (64) QPN-indexed queues before. The pool has
``CTX_QDS - 1`` = 255 (15), queue 0 being the spill queue: only when every credit is held by a
distinct missing QP, or while released descriptors cross the free list (about 4 cycles), can a
miss find the pool empty, and it then spills. The multi-queue's per-queue state is 41 bits x 256
queues (10.5 Kbit) instead of 41 bits x 16,384 (672 Kbit), and its init walk 256 cycles instead of
16,384.

Spill queue
-----------

Queue 0 holds client requests in acceptance order: misses that found no descriptor or table entry,
and, while it holds any request, every later client request that may be of a QP with a request in
it (a QP with no line and no table entry, or one whose line or entry carries the spill mark).
Those QPs' lines and entries can only be created by spilled requests coming back, which set the
mark, so every request of a spilled QP stays behind the QP's spilled requests; other QPs' hits and
merges are not held. The spill controller (in ``omr_ctx_drain``) counts the spilled requests and
sends them back one at a time, each only when a descriptor and a table entry are free. While the
spill queue is active only spilled requests take descriptors or table entries (client misses
spill, retries release entries and take no descriptor), and only one is on its way back, so the
resources it was sent for are still free at its decision: a spilled request never spills again
(checked by an assertion). When the count returns to zero no QP has a request in the spill queue
and the marks are void (they are cleared as their sets are next written).

Blocked-miss table
------------------

16 entries (8 in boot-25g), each a parked QP, its queued count, its queue descriptor, the spill
mark, a wake-up flag and a retry-in-flight flag, compared in parallel with the QP in stage 2. An
entry is marked by any event that
may unblock it: in its set, a fill completion, the end of a line's queued mode, a retry leaving
the table, or the last hit-FIFO request of a line leaving; anywhere, a write-back entry
freeing. A marked entry is retried (round-robin among marked entries,
round-robin with the clients at the arbiter); a failed retry waits for the next mark. The number
of free entries is a register kept beside the valid bits (an assertion checks that it equals the
invalid entries), and the decision reads a registered "an entry is free" flag. A full table no
longer holds client acceptance: a miss that would park spills instead.

Hazards and races
-----------------

Each race below is listed with its cycle sequence and the rule that resolves it.

Tag word read during its write.
   Request A (set s) is in L2 in cycle t and writes the tag word at the end of t; request B
   (set s) reads the tag RAM in L1 in cycle t and gets the old word. In t+1 B uses the forward
   register, which holds the word A wrote. Requests further apart read the RAM after the write.

Data line read during its write (read-modify-write).
   Write W of line L is in X3 in cycle t (write at the end of t). A request in X2 in cycle t
   takes the line from X3; one in X2 in t+1 read the RAM in t (old word) and takes it from X4;
   one in X2 in t+2 reads the written line from the RAM.

Write-back racing a new miss on the same QP (the required corner case).
   1. t0: a miss of QP B allocates the way of QP A (dirty): a write-back entry records A, the
      victim read enters the hit FIFO behind every older request of A's line.
   2. t0+4: X3 copies A's line (with all of A's writes) into the write-back buffer; the DMA write
      of A's context is issued; its write response comes after the memory latency.
   3. t1 > t0: a request of A finds no line; a pending write-back of A exists, so the miss does
      not allocate: it parks, and A's later requests queue behind it.
   4. The write response of A's write-back frees the write-back entry and marks the table; the
      retry allocates and only then issues A's fill, which reads the DRAM copy written in 2.

   A's fill can thus never read DRAM before the write-back's response. Two write-backs of one QP
   are never pending together (checked by an assertion).

Failed write-back and a miss of the same QP.
   A's write-back entry stays allocated through its retries, so a miss of A parks as above. The
   last failure, in cycle t, turns the entry from pending into marked at the same edge, so from
   t+1 the decision finds A marked and refuses its fill, and no decision finds A both unmarked
   and without its pending write-back: the stale DRAM copy is never read. The failure wakes the
   parked misses; a miss of A decided in t still parks (it sees the pending write-back) and is
   retried. A's poison write, decided in stage 2 in cycle u > t, sets A's bit at the end of u and
   ends the entry's mark at the same edge; a decision in u+1 reads the bit through the poison
   RAM's forwarding, later ones from the RAM. The entry frees after A's report was taken.

Fill error and the QP's requests.
   The error line, its ``err`` way bit and the QP's poison bit are set by the same fill
   completion decision, before any request queued behind the fill is re-injected: every one of
   them sees the error line, and a write among them is dropped unless it is the register file's
   whole-line write, which clears both (the requests after it see its data). The fill engine
   reports the QP when the last beat arrives, a few cycles before that decision; meanwhile the
   line is still being filled, so no other fill of the QP can start.

Rewrite of a poisoned QP with requests in flight.
   The clearing write is decided only where it enters the hit FIFO, in the QP's request order:
   a rewrite that joins the queue of a refused or failed fill clears the bit when it is
   re-injected, after the requests before it (which see the error line); one that spills or
   parks clears nothing until it comes back and reaches the line. While it waits the QP has a
   line in queued mode, a table entry or spilled requests, so no other miss of the QP allocates
   and reads the bit in between. A rewrite racing a failed write-back's poison write: if the
   rewrite is decided first it ends the entry's mark, and the poison write then finds no mark and
   writes nothing; if the poison write is decided first, the rewrite reads the bit it set (forwarded
   in the next cycle) and clears it.

Poison RAM writers.
   Only the stage 2 decision writes the poison RAM, one word per cycle: the fill completion (set),
   the poison write (set), the register file's whole-line write (clear); each reads the QP's word
   in stage 1 and writes it back with one bit changed, and the word written in cycle t is
   forwarded to the decision of t+1, whose read was issued in t. A write-back entry's mark is
   started by the write response and ended by a decision, which never meet on one entry in a
   cycle (a marked entry has no write response pending).

Victim with requests pending.
   A line in queued mode (requests in its QP's queue) or with requests in the hit FIFO is not a
   victim. A request of A decided in stage 2 before the eviction is ahead of the victim read in
   the hit FIFO, so the written-back line includes it; a request of A decided after it finds no
   line and misses.

Request arriving in the cycle of its line's fill completion.
   The fill completion of line L is decided in cycle t and pushes a drain job for ``qcnt``
   requests; a request of L decided in t+1 sees ``filled`` and pushes its own job, in order
   behind the first. A request decided in t-1 was counted in ``qcnt`` at t. Every queued request
   is popped exactly once.

Fill data and the victim read of the same way.
   The victim read of the old line enters the hit FIFO at the allocation (t0); the fill write
   enters it at the fill completion (later); the hit FIFO is in order, so the old line is copied
   out before the fill overwrites it, whatever the memory latency (even zero).

Last queued request leaving and a new request of the QP.
   Re-injected request R (``qcnt`` 1) is decided in cycle t and ends queued mode; request N of the
   same QP decided in t+1 goes straight to the hit FIFO, behind R. If N is decided before R, N
   is enqueued (``qcnt`` 2) behind R and drained after it. Queued requests enter the hit FIFO in
   queue order, and a request goes to the hit FIFO directly only when none of its QP is queued.

Enqueue and dequeue of one queue.
   A request decided in cycle t is enqueued from the stage 3 register in t+1, and a drain job
   decided in t is pushed into the job FIFO in t+1 too; the drain engine issues its dequeue in
   t+3 at the earliest, and the multi-queue orders an enqueue before a dequeue of the same queue
   in any case. A spill job is pushed at least one cycle after the spill decision (the count it
   reads is a register), so its request is enqueued before it is dequeued.

Descriptor reuse.
   A descriptor is released when its last queued request is decided again (``qcnt`` 1 to 0): every
   job naming it has then popped all its requests, since a job that had not would leave ``qcnt``
   above zero. The release is registered (t+1), goes through the free list and the 4-entry head
   FIFO, and the descriptor's queue is empty when it is next taken; the multi-queue handles an
   enqueue into an empty queue at any time after its last dequeue.

Spilled QP and its later requests.
   1. t0: client request A1 of QP A misses with no table entry free: it spills (count 1).
   2. t1 > t0: A2 of A finds no line and no entry, the spill queue is active: it spills behind A1.
   3. A1 comes back (sent when an entry and a descriptor are free) and parks or allocates, with
      the spill mark.
   4. A3, a new client request of A, matches A's marked entry or line while A2 is still in the
      spill queue: it spills behind A2 instead of joining A's queue ahead of it.
   5. A2 comes back and joins A's queue behind A1; then A3. When the count reaches zero new
      requests of A go to A's line or queue directly.

Last spilled request and a new request.
   The last spilled request is decided in cycle t; the count is zero from t+1, and a client
   request decided in t+1 or later is decided normally. Every spilled request was decided by t,
   in spill-queue order, so no new request overtakes one.

Lost wake-up of a parked miss.
   The decision that parks a miss sees the state before any event of the same cycle; an event in
   that cycle marks the new entry at its allocation. An event while its retry is in flight marks
   the entry again, so a failed retry is retried.

Deadlock freedom.
   Fills, write-backs, poison writes, drains and the execute stage need no credit and never wait
   for a client request; the lookup never stalls; only client acceptance waits (credits, slots).
   Every parked miss is woken by the completion of the fill, drain, write-back or hit that blocks
   it; table entries free as parked misses allocate, descriptors as queues drain, and neither
   waits for the spill queue, so a spilled request is always sent back eventually. No mark of a
   poisoned QP holds a way, an entry or queue room, so no miss waits for firmware's rewrite.

Updates without a read-for-update lock
--------------------------------------

The cache has no read-for-update lock (a read that holds the QP's later requests until the
reader's write arrives). No update is lost without one, for the following reasons, word by word.

A lost update needs two writers of one 64-bit word and a writer that computes the new word from
an earlier read of it: the cache applies every write at X2 to the current line in acceptance
order and replaces only the words of its mask, so two writes of different words never interfere,
and a write that does not depend on a read cannot be made stale. The writers of each word
(:doc:`../data_structures`, QP context, and the ``m_ctx_req_wmask`` each client drives):

======= =================================== ===============================================
Word    Writers (operation)                 Why no update is lost
======= =================================== ===============================================
0       firmware (write, register file QP   the error path's set-bits operation is applied
        command); completion unit QP error  at X2 to the word as it is then, after every
        path (set bits ``3'b011`` into the  earlier firmware write; a later firmware write
        state field)                        replaces it, which is how firmware leaves the
                                            error state. Neither writer computes the word
                                            from a read.
1 to 5  firmware (write)                    one writer
6 to 8  segmenter (write)                   one writer; one turn per QP at a time (the
                                            scheduler hands a QP out once), so its reads and
                                            writes of a QP do not overlap
9, 15   requester ACK handling (write)      one writer; one job per QP (a later ACK merges
                                            into the QP's job), so its read and write of a QP
                                            do not overlap
10,     responder (write)                   one writer, in the QP's packet order
12 to
14
11      register file: RQ doorbell and SQ   each doorbell is a field write (operation 3) of
        doorbell (field write of bits 15:0  its own 16 bits with the producer index it
        or 31:16)                           carries, applied at X2 to the word as it is
                                            then; no read
======= =================================== ===============================================

So every word with two writers (0 and 11) is written only by operations applied at the data
stage (set bits, field write) or by a whole-word value that does not come from a read (firmware),
and every word updated from a read (6 to 10, 12 to 15) has one writing unit, which keeps its own
read and write of one QP in order. The rule for any further writer of a word (for example the
retransmission timer entry in word 15, if a unit other than the ACK handling writes it): either
the word keeps one writing unit, or every writer but one updates only its own bits with an
operation applied at the data stage (set bits, clear bits, or the field write of bits 31:0
under its mask), never with a whole-word value computed from an earlier read; the
specification's list of writers per field (:doc:`../data_structures`) names which.

The one exception is firmware's write of words owned by a unit: creating a QP (the whole line)
and the register file's whole-line rewrite that clears an error line or a poisoned QP. Such a
write is correct only while no unit has a read-modify-write of that QP in flight; the cache does
not check this, and a unit write that lands after it overwrites the word firmware wrote. Writing
word 0 with the reset state first does not ensure it: work of the QP's earlier life already in
flight still writes back, and firmware cannot observe when none is left. The responder keeps
back the write-back of every packet it held when the reset write's QP notice came (Responder,
"Packets of a QP's earlier life"); the other units' cases are listed in the README's known
weaknesses. A read-for-update lock would not remove it, as firmware's write is not a
read-modify-write.

Per-QP order
------------

For one QP, requests are decided in acceptance order. While its line is ready they enter the hit
FIFO in that order. From the first miss on, every request of the QP is queued (line in queued
mode, or QP in the blocked-miss table, or the spill queue) in decision order and drained in queue
order into the hit FIFO; new requests go to the hit FIFO directly only after the last queued one
did. Requests of a QP in the spill queue come back in spill order and are decided again before
any later request of the QP (section "Spill queue"). The hit FIFO
and the execute stage are in order. Responses of one client leave in execution order. Hence all
requests of a QP take effect in acceptance order and each client's responses for a QP return in
request order.

Reorder buffer sizing
---------------------

Every request in flight (accepted, not yet executed or answered) holds one slot. The AXI4 port
carries 64 bytes per cycle (512 bits at 400 MHz); at a memory latency of 200 cycles its
bandwidth-delay product is 64 x 200 = 12,800 bytes = 100 contexts. The 256-slot reorder buffer
(32 KB) covers 2.5 times that: even if every request misses, 100 fills can be in flight while
requests keep being accepted. The other bounds on fills in flight are 128 (one per set) and the
DMA engine's 64 outstanding reads shared by three clients; with the DMA limit an all-miss stream
of distinct QPs reaches 64 fills per (200 + about 25) cycles, about 0.28 fills per cycle (36 bytes
per cycle of context reads).

In boot-25g (128-bit port, 16 bytes per cycle) the product is 3,200 bytes = 25 contexts, more
than the 16 slots; but one fill per set in 8 sets and the DMA engine's 8 outstanding reads allow
at most 8 fills in flight, which the 16 slots cover twice over, so a larger buffer would not
raise the all-miss rate of that configuration.

Latency and throughput
----------------------

- Hit, no contention: request accepted to ``m_ctx_rsp_valid`` 8 cycles (arbiter register, L1,
  L2, hit FIFO/X1, X2, X3, completion FIFO, reorder-buffer read, response register).
- Miss: memory latency plus about 26 cycles (lookup, stage 3 register, miss FIFO, DMA request
  register, beat assembly, fill-done register, re-entry, drain, execute, response).
- Accepted requests: one per cycle. Responses: one per cycle, one per two cycles per client.
  Fills: at most one per five cycles (the fill-done register keeps each line until X2).
- A miss costs its own QP the miss latency; other QPs' hits keep one per cycle, minus the
  pipeline slots taken by fill completions and re-injected requests (one each).
- Misses: one fill per set in flight; fills in flight are bounded by the sets, the DMA read limit
  and, for dirty victims, the 16 write-back entries; misses beyond the table's 16 entries (or
  the pool's 255 descriptors) spill and come back one at a time, about one per 10 cycles (spill
  job, drain, re-injection, lookup), while hits and merges of other QPs keep one per cycle. A miss
  takes three lookup slots (the request, the fill
  completion, the request re-injected from its queue; a parked miss one more per retry), so an
  all-miss stream runs at most one request per three cycles whatever the memory latency; a
  request merged into a miss takes two.

Target: 1,024 QPs against 512 entries at 200-cycle memory latency, 4 KB Writes.
   A 4 KB Write packet occupies the 100 Gb/s link for about 4,200 bytes x 0.08 ns = 336 ns,
   134 core_clk cycles. Per packet the units make a handful of context requests (segmenter read and
   position write at each turn, ACK handling read and write per ACK, responder read and write per
   received packet), well below one per cycle. With 1,024 QPs served round robin over 512 lines,
   each QP's context is evicted before its next turn, so almost every turn's first access misses
   (about 225 cycles) and evicts a dirty line (write-back). Consecutive QPNs fall in different sets
   (128 sets), so the misses of QPs fewer than 128 apart never wait for each other: the cache
   serves as many concurrent misses as the clients issue (up to 128 by sets, 64 by the DMA engine).
   The Write throughput stays within 10% of the all-hit case when the segmenter and the responder
   keep the context reads of the next two QPs in flight while working on the current one (225 / 134
   = 1.7 turns of latency to hide); the memory cost is 128 bytes read and 128 bytes written per 4
   KB packet, 6% of the payload traffic, within the AXI4 port's 25.6 GB/s. A client that waits for
   each context read before issuing the next adds the miss latency to every turn and keeps only 134
   / (134 + 225) = 37% of the all-hit throughput. The figure is to be measured at the top level; it
   has not been measured yet.

Counter events
--------------

``evt`` bits (registered, single-cycle pulses; slice ``OMR_EVT_CTX_LSB`` = 24 of the event vector):

=== ========== ===========================================================================
Bit Name       Counts
=== ========== ===========================================================================
0   hit        client requests whose line was present with its data (ready, or filled and
               being drained)
1   miss       client requests that started a new fill or parked as a new miss
2   merge      client requests merged into an outstanding fill (line being filled, or QP
               parked)
3   eviction   valid lines replaced by an allocation
4   write-back DMA write requests of dirty victims (at the request handshake)
5   stall      cycles in which a client request is valid and none is accepted (credits,
               slots, table room, a fill or re-injected request first, or init)
6   park       misses parked in the blocked-miss table (set busy, no victim, write-back
               buffer full, or the QP's own write-back pending); a spilled request is not
               counted when it spills, only when it is decided again
7   QP error   reports taken on the QP error output (a failed fill, a write-back that failed
               all three attempts); a write response error that is retried is not counted
=== ========== ===========================================================================

RAMs and storage
----------------

=============================== ======================= ======================= ===============
Storage                         enclosure-100g          boot-25g                Kind
=============================== ======================= ======================= ===============
tag RAM                         128 x 124               8 x 38                  ``omr_ram_1r1w``
poison RAM (one bit per QP)     256 x 64                2 x 32                  ``omr_ram_1r1w``
data RAM                        512 x 1024 (64 KB)      16 x 1024 (2 KB)        ``omr_ram_1r1w``
reorder buffer                  256 x 1024 (32 KB)      16 x 1024 (2 KB)        ``omr_ram_1r1w``
write-data RAM                  256 x 1024 (32 KB)      16 x 1024 (2 KB)        ``omr_ram_1r1w``
write-data free list            256 x 8                 16 x 4                  ``omr_fifo_sync``
logical queues: cells           264 x 50                24 x 38                 ``omr_multi_queue``
logical queues: queue state     256 queues              16 queues               ``omr_multi_queue``
descriptor free list            256 x 8, head 4 x 8     16 x 4, head 4 x 4      ``omr_fifo_sync``
completion FIFOs                5 x 256 x 16            5 x 16 x 12             ``omr_fifo_sync``
slot free list                  256 x 8                 16 x 4                  ``omr_fifo_sync``
drain job FIFO                  256 x 17                16 x 9                  ``omr_fifo_sync``
miss FIFO, order FIFO           128 x 16, 128 x 24      8 x 7, 8 x 15           ``omr_fifo_sync``
fill error report FIFO          128 x 14                8 x 6                   ``omr_fifo_sync``
write-back line RAM             16 x 1024               8 x 1024                ``omr_ram_1r1w``
hit register, re-injection FIFO 1 x 50, 4 x 50          1 x 41, 4 x 38          flops
fill-done register              1 x 1041                1 x 1032                flops
response registers              5 x 1032                5 x 1032                flops
hit-FIFO counts, table          512 x 2, 16             16 x 2, 8               flops
write-back entries              16                      8                       flops
poison-write FIFO               16 x 4                  8 x 3                   ``omr_fifo_sync``
stage 3 registers               about 90 bits           about 70 bits           flops
=============================== ======================= ======================= ===============

After reset the tag RAM and the poison RAM are cleared (one word of each per cycle: 256 cycles in
enclosure-100g, the poison RAM's depth, and 8 in boot-25g, the tag RAM's), the slot free list and
the descriptor free list are filled (one entry per cycle) and the multi-queue clears its queue
state (``CTX_QDS`` cycles); the longest walk is 256 cycles in enclosure-100g (16 in boot-25g).
Every client ready is low until ``init_done``. Other RAM
contents
are never read before written.

Decisions taken here
--------------------

- Writes hold a reorder-buffer credit until they execute (not a slot): the credit bounds the
  multi-queue cells and keeps the lookup from stalling.
- The miss of a QP whose write-back is pending waits for the write response (it does not take
  the line from the write-back buffer), which also keeps two write-backs of one QP from being in
  flight at once, whatever order the DMA engine and the interconnect give to writes.
- A new miss parks when another miss of its set is parked, so the older one is not starved.
- Logical queues are descriptors from a pool sized by the credits, not QPNs; a miss resource
  shortage is absorbed by one shared spill queue in acceptance order rather than by stopping
  acceptance. The spill mark (one bit per way and per table entry) keeps a spilled QP's later
  requests behind it without a search; a stale mark only spills a request needlessly.
- Not-recently-used replacement (one bit per way).
- A failed or refused fill installs the error line (only the state field defined), never
  written back; writes to it are dropped until the register file rewrites the whole line.
- A write-back is retried from its own entry (which keeps the line until the response), at most
  twice, before the QP is poisoned.
- A poisoned QP's mark is one bit per QP in an on-chip RAM (16,384 bits in enclosure-100g, one
  of the 32 bits per QP of the Architecture document's budget). Any bounded store of marks
  (slots per set, pinned lines, held entries) runs out when enough QPs of one set are poisoned,
  and then either drops a mark (a stale fill) or takes a way, an entry or queue room from QPs
  without an error, which firmware need not ever give back (it may leave a lost QP unrewritten).
  DRAM cannot hold the mark: a write-back that failed every attempt shows that the line cannot be
  written there, and a filled line in the error state could not be told from a QP that firmware
  or the completion unit put in the error state. The bit is read for every operation in stage 1
  beside the tag word, so the mark costs no search and no decision cycle.
- A poisoned QP's miss allocates a way and refuses the fill (the error line without a read)
  rather than being answered without a line: the refused fill keeps the QP's request order and
  the register file's rewrite on the machinery of every other miss (the rewrite needs a line to
  hold its data anyway), and the way it takes is a clean line, evicted like any other once its
  requests are done.

Not built, limits
-----------------

- No per-client limit on reorder-buffer slots: one client that stops taking responses stops all.
- No invalidate or flush command: firmware must change contexts through the cache (the register
  file client), not in DRAM; a context in DRAM is stale while its line is cached and dirty.
- ``cfg_ctx_base`` may change only while the cache is idle and holds no line (after reset).
- A write-back entry that failed every attempt stays allocated until the completion unit takes
  its QP error report (as the fill engine's report room, this bounds the reports waiting, not the
  poisoned QPs); while the completion unit does not take reports, the failed entries are not
  free for other dirty evictions.
- A request of a poisoned QP that misses takes a way for the refused fill's error line (clean,
  evictable once its requests are done), as any miss does: a QP that keeps requesting its lost
  context keeps an error line in its set like a hot QP keeps its line.
- A read of the register-file client still allocates and may evict like any other request (no
  probe without allocation), and a miss behind its own pending write-back waits for the write
  response instead of being served from the write-back entry.
- Of the atomic field operations at the data stage, set bits, clear bits and the field write
  are built; add and compare-and-write are not, nor a read-for-update that holds the QP's later
  requests.
- No ECC or parity on the RAMs.
- While the spill queue is active, requests of QPs whose line still carries a stale spill mark
  (a line allocated from the spill queue in an earlier episode and not touched since) spill too;
  correct, but slower for those QPs until the episode ends.
- Spilled requests come back one at a time (about one per 10 cycles).
- A write of the whole line still fills the line first (the fill is not needed): allocating
  without a fill was built and taken out, because the counter events' definitions (and the unit
  testbench that checks them) tie each miss and each eviction to a fill.
- The response arbiter's request depends on the client's ``m_ctx_rsp_ready``, which reaches the
  reorder buffer's read address through the five-way round robin and the completion FIFO head
  mux in the same cycle; a client whose ready comes from deep logic lengthens that path.
- Read-modify-write is per request: a write modifies the words of its mask on the current line,
  in acceptance order. The cache does not hold a line between one client's read and its later
  write, so two clients that each read a context and write back the same word with op 0 can lose
  an update; section "Updates without a read-for-update lock" shows that no pair of clients
  does so today, and names the one condition left to firmware.
- Run with the ``op`` field (this version): ``make lint``, ``make elab`` on both configurations;
  ``unit/ctx_cache`` 26 of 26 pass (with the new ``a_req_op`` check of ``omr_ctx_cache_chk``
  bound); top level ``top/write_basic_boot``, ``top/write_random_boot``,
  ``top/regs_check_boot``, ``top/cq_overflow_boot``, ``_enc`` pass, the ``top/axi_err_*``
  runs end as their listed known failures.
- Run with write data and fill lines by handle: ``make lint``; ``unit/ctx_cache`` 25 of 26 pass,
  ``ctx_err_boot`` fails (its eviction setup is not reached in its seed, a setup miss that other
  seeds show before this change too; listed in the known failures); top level
  ``top/write_basic_boot``, ``top/write_backpressure_boot``, ``top/axi_err_gather_boot``,
  ``top/read_resp_boot``, ``top/read_dup_boot`` pass, ``top/send_random_boot`` fails (the
  synthesis document); ``make synth SYN_UNITS=ctx`` at boot-25g (section "Census" and below).
- The ``ctx_err_boot`` failure of that run was the test's setup, not the cache: in its seed a
  write of the test's QP that a background client had drawn before the test excluded the QP's
  set was accepted just after the QP's eviction (made by a parked background miss's retry),
  parked behind the write-back, as section "Hazards and races" requires, and filled the QP again,
  so the reads the test meant to merge into a failing fill hit. With the drain and the
  precondition check of the error test (section "Verification status") ``ctx_err_boot`` passes,
  as do seeds 1 to 40 at boot-25g and 1 to 12 at enclosure-100g run by hand; ``unit/ctx_cache``
  26 of 26 pass. A copy of the test without the drain fails in that seed with ``ERR_SETUP`` (a
  third request of the QP accepted and a fill since its write-back) as its first error, and in
  seeds 6, 10 and 36 with ``ERR_SETUP`` too.
- The ``op`` field is not yet checked by the unit testbench (it drives 0 on every client; its
  port hookup was changed for that, nothing else): the
  set, clear and field operations are exercised only by the top-level runs through the register
  file (field writes of word 11 on every doorbell) and the completion unit (set bits of word 0 on
  a QP error).

Verification status
-------------------

Run on the per-QP poison bit of section "Errors" (this version): ``make lint-verilator lint-slang
lint-format`` and ``make elab`` pass on both configurations; ``unit/ctx_cache`` 26 of 26 pass; top
level, boot-25g: ``top/ctx_poison_boot``, ``top/ctx_poison_fill_boot``, ``top/aeq_full_ctx_boot``,
``top/write_basic_boot``, ``top/write_random_boot``, the seven ``top/axi_err_*_boot`` runs,
``top/cq_overflow_boot``, ``top/irq_aeq_boot`` and the seven ``top/write_reset*_boot`` runs pass;
``top/tput_ctx_miss_enc`` passes at 97.47 % of the all-hit throughput (target at least 90 %; 97.87 %
before). The tests of many poisoned QPs (``unit/ctx_cache`` ``ctx_poison_many_enc``, ``_boot``,
``_wb_enc``, ``_wb_boot``: more poisoned QPs in one set than its ways, and more failed write-backs
than write-back entries; ``top/ctx_poison_set_enc``, ``_boot``: six failed fills in one set, then
Writes on another QP of the set) pass on this version, run on a copy of the tree with those tests
added. ``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1 <build> ctx``, 2 cores):
83,818 cells, 15,360 flip-flops, 92 macros, 19,381 um\ :sup:`2` (84,696, 15,412 and 19,438 before);
worst setup slack -313.2 ps before placement (-388.9 before), on the path from
``m_ctx_rsp_ready[1]`` to the request arbiter's slot free list as before; 54 failing endpoints (125
before), all starting at input ports: no path from a register fails (worst +238.2 ps; the stage 2
paths into the poison RAM +1,417 ps; timed by a script outside the project); the combinational
grant from ``s_ctx_req_write`` to ``s_ctx_req_ready`` has -576.6 ps (-563.5 before; its logic from
input to output is unchanged). At enclosure-100g (``syn/synth_units.sh 0``, this version and the
version before, both run for this comparison): 361,076 cells, 63,903 flip-flops, 160 macros (the
poison RAM's two), 90,106 um\ :sup:`2` against 377,540, 66,184, 158 and 91,868; worst setup slack
-733.9 ps against -805.5, both from ``m_ctx_rsp_ready`` into the slot free list, 2,036 failing
endpoints in both, in this version all from input ports (no path from a register fails, worst
+275.2 ps; stage 2 into the poison RAM macro +1,260 ps); the combinational grant -623.7 ps against -588.7 (the same
logic, mapped with one more inverter level).

Run on the poison slots, pinned lines and held entries that the per-QP poison bit replaced (the
version before):
``make lint-verilator lint-slang`` pass on both configurations and Verible's format check on
the changed files; ``unit/ctx_cache`` 26 of 26 pass; top level ``top/ctx_poison_boot``,
``top/axi_err_ctx_boot``, ``top/aeq_full_ctx_boot`` (40 failed fills at boot-25g, past the slots
of every set) and ``top/write_basic_boot`` pass, and ``top/tput_ctx_miss_enc`` passes at 97.87 %
of the all-hit throughput (target at least 90 %). Not reached by any run: a held write-back
entry, a set with every way pinned, and the register file's rewrite of a pinned or held QP (the
unit error test rewrites QPs marked in slots); the pinned ways of ``top/aeq_full_ctx_boot``
follow from its count of failed fills and were not observed. Yosys census of ``omr_ctx_cache``
alone (``read_slang``, ``synth -flatten -run :fine``, then ``techmap`` and ``abc`` to generic
gates; flip-flop bits counted on the generic netlist), before (poisoned-QP table) and after:

=================== ================== ================== ================== ==================
Figure              enclosure-100g     enclosure-100g     boot-25g           boot-25g
                    before             after              before             after
=================== ================== ================== ================== ==================
cells (coarse)      11,409             14,903             3,477              3,735
generic gates       54,870             64,180             38,204             38,318
flip-flop bits      14,208             16,409             13,457             13,577
=================== ================== ================== ================== ==================

The enclosure-100g growth is the 256 poison slots (2,304 flip-flop bits with their state, and
per slot its set decode and write selects) against the 8-entry table; the tag RAM grows by one
bit per way (128 x 124 to 128 x 128 bits, 8 x 38 to 8 x 40 at boot-25g).

``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1 build/syn ctx``, 2 cores):
84,696 cells, 15,412 flip-flops, 92 macros, 19,438 um\ :sup:`2` (83,702, 15,174 and 19,286
before); worst setup slack -388.9 ps before placement, on the path from ``m_ctx_rsp_ready[0]``
to the request arbiter's slot free list as before (-381.8 ps); all 125 failing endpoints start
at ``m_ctx_rsp_ready`` or ``s_ctx_req_write`` (the combinational grant, -563.5 ps as before),
and no path from a register fails. Enclosure-100g was not run through the flow.

Run on the poison marks and the fill report reservation of section "Errors": ``make
lint-verilator lint-slang lint-format`` and Yosys elaboration of ``omr_ctx_cache`` alone pass on
both configurations; ``unit/ctx_cache`` 26 of 26 pass; top level, boot-25g: ``top/write_basic``,
the eight ``top/axi_err_*`` runs, ``top/irq_aeq``, ``top/cq_overflow`` and the eight
``top/write_reset*`` runs pass. The enclosure-100g runs (``top/write_basic``, ``top/irq_aeq``,
``top/cq_overflow``, ``top/axi_err_gather``, ``top/write_reset_core_a``,
``top/write_reset_cut_core_b``, ``top/rx_malformed``) passed on the same design with the pinned
error line of section "Not built, limits" still in (a victim exclusion and a dirty bit that no
run without a full table of failed fills reaches). No run in ``dv/`` yet fails more write-backs
than the table holds. Census at boot-25g (coarse cells, ``synth -flatten -run :fine``): 3,223
before, 3,492 with the pinned line (the final figure was not taken). The earlier runs below were
made on the versions they name.

Run on the version before: ``make lint`` (Verilator -Wall, slang, format) and ``make elab`` (Yosys, no
latch, loop, undriven or multiply driven net) on both configurations; the unit testbench runs
``python3 dv/scripts/run_tests.py --build build/tests unit/ctx_cache``: 20 of 24 passed on the
design as merged (the error test and the reset-during-initialization test then described the earlier
design; both were rewritten since, below; the boot-25g runs were run again after the write-back
entries of boot-25g went from 4 to 8, and passed); the top-level runs ``top/write_basic_enc``,
``_boot``, ``top/write_random_enc``, ``_boot``, the four ``top/write_reset`` runs and
``top/tput_ctx_miss_enc`` pass (the boot-25g ones both with 4 write-back entries and again with the
final 8); ``top/tput_ctx_miss_enc`` measures 65.9 % of the all-hit throughput (65.83 against 99.95
Gb/s; target at least 90 %, missed; 66.1 % before this version). ``top/write_basic_16sge`` and
``top/write_random_long_enc`` were not run. A smoke bench outside the repository (boot-25g
parameters, every bound checker on) checked the error handling directly and passed.

The unit testbench against a reference model (``dv/tests/unit/ctx_cache``) is written separately
from this document, from its text. Its QP error output is connected (random ready): every report
must have been announced by the test (a fill it made fail, a write-back it made fail three times),
hold its valid and payload until taken and carry ``OMR_CQS_LOC_DMA_ERR``; event 7 is compared with
the reports taken. The error test (``ctx_err_enc``, ``_boot``) checks section "Errors": a failed
fill (error on every beat or on one) returns the error line to every request merged into it, drops
their partial writes, is reported once and is never written back; the evicted poisoned QP is read
without a fill (a refused fill, counted as a miss event without a DMA read) and returns the error
line; the register file's whole-line write, on the cached error line or merged into the failing
fill, clears it (later requests see its data, partial writes apply again), the line is written back
at its eviction and the next read fills from DRAM; a write-back answered with one or two errors is
sent again (two or three write requests in all, no report, DRAM then holds the line, a read issued
during the retries returns the latest line); a write-back failing three times takes exactly three
write requests, is reported, and the read issued during the retries issues no fill and returns the
error line. Each iteration first drains the background traffic (what a background client drew
before the test excluded the QP's set still reaches the set), and fails (``ERR_SETUP``) if a
request of the QP other than the setup's own is accepted, or a fill of it requested, between the
setup and the variant's first request: a write-back shows that the line was replaced, and only a
miss of the QP allocates it again. The reset test with ``+reset_in_init=1`` resets at a random cycle 1 to ``CTX_QDS - 2``
after the reset ends, inside the walk of section "RAMs and storage", and fails unless ``init_done``
was still low then (``init_done`` was seen 257 cycles after reset in enclosure-100g, 17 in boot-25g:
``CTX_QDS`` + 1, against the walk of ``CTX_QDS`` cycles above). The spill test (``ctx_spill_enc``,
``_boot``) fills the blocked-miss table with misses behind held fills, spills at least two more, and
requires hits of other QPs to complete within 10 cycles (the 8-cycle hit latency plus 2; 8 was seen,
with response ready always high) while requests are spilled (counted as accepted requests not yet
counted as hit, miss or merge); it reaches the spill through the table, not through the descriptor
pool: by the sizing of section "Queue descriptor pool" the pool runs out only when every credit is
held by a missing QP, so no hit can be accepted then. Run on this version with this testbench: all
26 unit runs pass (``ctx_spill_enc`` and ``_boot`` after their hot lines' spill marks were cleared
by a second pass of hits: with the marks the loading left, the hot QPs' hits spilled and waited
behind the held fills, section "Not built, limits"); the error test was also run on a copy of the
design with one planted fault (a failed fill marks its way dirty) and failed (``WB_ERROR_LINE``: the
error line was written back).

Census (Yosys ``read_slang``; ``synth -flatten -run :fine``; cells of that netlist, flip-flop
bits, and ``$mem`` arrays as width x depth), ``omr_ctx_cache`` alone:

=================== ================== ================== ================== ==================
Figure              enclosure-100g     enclosure-100g     boot-25g           boot-25g
                    before             after              before             after
=================== ================== ================== ================== ==================
cells               10,148             10,752             2,422              3,049
flip-flop bits      22,676             24,280             22,012             23,437
memory bits         1,791,152          1,151,776          64,136             67,272
=================== ================== ================== ================== ==================

Memories after, enclosure-100g: 1024 x 512 (data), 1074 x 264 (queue cells), 1024 x 256 (reorder
buffer), 1024 x 16 (write-back lines), 124 x 128 (tags), 17 x 256 (drain jobs), 5 x 16 x 256
(completion FIFOs), 25 x 128 (fill order FIFO), multi-queue state 11, 2 x 10, 9 x 256 and 2 x 9 x
264,
9 x 256, 2 x 8 x 256 (slot and descriptor free lists), 17 x 128 (miss FIFO), 1 x 256.
Before, the multi-queue state was 11, 2 x 10, 9, 1 x 16,384 (672 Kbit). boot-25g after: 1062 x 24, 2
x 1024 x 16, 1024 x 8, 38 x 8, 5 x 24, 7, 2 x 6, 5, 1 x 16;
before: 1056 x 24, 2 x 1024 x 16, 1024 x 4, 26 x 8, 5 x 24, 7, 2 x 6, 5, 1 x 64. The flip-flop
growth is the
stage 3 registers (about 1,100 bits), the descriptor head FIFO and the poisoned-QP table (since
replaced by the per-QP poison bit); the
cells grow with the spill and error logic.

The write operation field (``op``), measured the same way on its own (before: the version
above; after: with ``op`` carried through the arbiter, lookup, hit FIFO and logical queues, and
the operation select in the words of ``OMR_CTX_OP_WORDS``), and after a generic gate mapping
(``opt -fast -full; techmap; opt -fast; abc; opt -fast``, memories left as arrays):

=================== ================== ================== ================== ==================
Figure              enclosure-100g     enclosure-100g     boot-25g           boot-25g
                    before             after              before             after
=================== ================== ================== ================== ==================
cells (coarse)      10,752             10,780             3,049              3,077
generic gates       66,929             69,643             55,262             54,905
flip-flop bits      24,280             24,300             23,437             23,457
memory bits         1,151,776          1,152,304          67,272             67,320
=================== ================== ================== ================== ==================

The memory growth is the two ``op`` bits in each logical-queue cell (264 and 24 cells). With the
operation select on all sixteen words the boot-25g gate count was 61,983 (+12 %), hence
``OMR_CTX_OP_WORDS``. The enclosure-100g gate difference (+4 %) was not traced further (the
added logic is the same as at boot-25g, whose count did not grow; ``abc`` results on a netlist
of this size move by a few per cent with small changes). The flow's figure (115,080 cells at
boot-25g, ``make synth``) was not run again then.

With write data and fill lines passed by handle (section "Execute stage"), ``make synth
SYN_UNITS=ctx`` (``syn/synth_units.sh 1 build/syn ctx``) gives at boot-25g 76,503 cells, 13,932
flip-flops, 92 macros, 18,288 um\ :sup:`2`, worst setup slack +118.7 ps at 400 MHz before
placement (from 115,080 cells, 24,157 flip-flops, +70.7 ps): still past the 40,000 cells of one
layout run. Whole lines remain in the five response registers, X3 and X4 with the forwarding
select and the merge, the fill assembly and the fill-done register, and the 5:1 select of the
clients' write data, because the client ports carry whole lines; the word-granular ports (a
request names its words and a response returns only those, no wider than the data path) are
not built. Enclosure-100g was not synthesized again.

Timing: nothing was timed; the paths changed for 400 MHz are named in section "Structure"
(stage 3 registers on the enqueue, drain job, fill command and descriptor release; descriptor
taken from a flop FIFO; table free flag registered; the arbiter's acceptance no longer reads the
table or the stage 2 occupant).

Bound checkers (``dv/assertions``): ``omr_ctx_cache_chk`` (client and DMA handshakes, one accept
per cycle, DMA request shape, write data after its request, per-client per-QP response order),
``omr_ctx_req_arb_chk`` (credits never negative and equal to the requests in flight, free list,
one operation per cycle, table room), ``omr_ctx_lookup_chk`` (no-stall pushes, one matching way,
one fill per set counted independently, victims without pending requests, returning request,
fill and retry consistency, hit-FIFO counts), ``omr_ctx_bmt_chk``, ``omr_ctx_drain_chk`` (no empty
dequeue, re-injection room), ``omr_ctx_exec_chk``, ``omr_ctx_rsp_chk`` (completion room, slot
ownership), ``omr_ctx_fill_chk`` (read data order and ``last``), ``omr_ctx_wb_chk`` (pending
entries, at most one pending write-back per QP).
