Doorbell scheduler
==================

``rtl/sched/omr_doorbell_sched.v`` with ``rtl/sched/omr_sched_class_lists.v``,
``rtl/sched/omr_sched_turn_table.v``, ``rtl/sched/omr_sched_cls_lookup.v`` and
``rtl/sched/omr_sched_cls_cache.v``. Takes doorbells
from the register file, keeps a 2-bit state per QP, queues active QPs in four per-class ready
lists, picks QPs by deficit round-robin across the classes and round-robin within a class, hands
them to the segmenter one turn at a time and applies the rule of each turn's reason at turn
done; wakes from the requester ACK handling queue parked QPs, and a wake with ``kick`` (a replay
decision) queues an idle QP too. A QP notice (firmware wrote context word 0) acts as a wake,
and a flush notice (the QP error path's flush request) returns a parked QP to idle. The SQ
producer index and the service class are not kept per QP: both are in the QP context (words 11 and 0). The segmenter reads them with the context at
the start of each turn and returns at turn done whether work remains and the class. A small
tagged class cache (not indexed by QPN: entries chosen by the low QPN bits, the high bits as
tag) keeps the class that recent turn dones and lookups returned; a QP queued at any other time
takes its class from the cache on a hit, and otherwise has it read from context word 0 (class
lookup), whose result enters its class list without passing the event pipeline. Uses
``omr_fifo_sync``, ``omr_ram_1r1w``, ``omr_prio_enc``, ``omr_arb_rr`` and ``omr_arb_drr`` from
``rtl/common``.

Parameters: ``NUM_QP`` (``2^QPN_W``), ``QPN_W`` (4 to 16), ``DB_FIFO_DEPTH`` (64; at least 2),
``TURN_ENTRIES`` (QPs in their turn at most, 4 to 64; 32 in enclosure-100g, 16 in boot-25g:
at least the segmenter's slots plus the hand-out FIFO's 4 entries, or decisions wait for a
turn to end), ``CLS_LOOKUPS`` (class lookups in flight, a power of two, 4 to 64; 32 in
enclosure-100g, 8 in boot-25g), ``CLS_CACHE_ENTRIES`` (class cache entries, a power of two, 2
to ``NUM_QP / 8``, default 8; 256 in enclosure-100g, 8 in boot-25g: at most the init walk's
length, so the walk clears every entry). Each is checked at elaboration.

Interfaces
----------

All streams follow the valid/ready rules of the Architecture document, "Streams between units".

=============================== ==========================================================
Ports                           Function
=============================== ==========================================================
``clk``, ``rst``                core clock, synchronous reset
``s_db_*``                      doorbell: ``qpn[QPN_W]``, ``sq_pi[16]`` (the register file has
                                written ``sq_pi`` into context word 11 before)
``m_sched_*``                   scheduled QP to the segmenter: ``qpn[QPN_W]``, ``class[2]``
                                (the list it was taken from, or for a bypass the class it was
                                to be queued in: 0 for a bypass of a QP whose class is neither
                                cached nor looked up, below; the segmenter does not use it)
``s_turn_*``                    turn done: ``qpn[QPN_W]``, ``sq_next[16]`` (position reached),
                                ``more`` (``sq_next`` short of the ``sq_pi`` the segmenter read
                                at the turn's start), ``class[2]`` (word 0 as read then),
                                ``pkts[9]``, ``reason[3]`` (``OMR_TURN_*``)
``s_wake_*``                    wake from the requester ACK handling: ``qpn[QPN_W]``, ``kick``
``s_qp_*``                      QP notice from the register file's QP command: ``qpn[QPN_W]``, one
                                per command write that includes context word 0 (the same
                                transfer the descriptor cache and the completion unit observe);
                                it also invalidates the QP's class cache entry
``s_flush_*``                   flush notice: ``qpn[QPN_W]``, a copy of each flush request of the
                                completion unit's QP error path (sent once the QP's error state
                                is written); ``omr_top`` forks the flush stream, taken when the
                                ACK handling and the scheduler are both ready
``m_ctx_req_*``, ``s_ctx_rsp_*`` context cache client ``OMR_CTXC_SCHED``: reads (``qpn``,
                                ``tag``) for class lookups that miss in the class cache; the
                                response's word 0 (``word0[64]``) with its ``tag``;
                                ``s_ctx_rsp_ready`` is always high
``cfg_enable``                  0: no decision and no hand-out; every event is still taken
``cfg_sched_quantum[63:0]``     DRR quantum of class ``c`` at ``[16c+:16]``, in packets
``cfg_sched_freeze``            1: no decision and no hand-out except for a step
``cfg_sched_step``              pulse while frozen: hand out exactly one QP
``evt[7:0]``                    counter events (below), registered
``init_done``                   the state RAM is cleared; until then every ready is low
=============================== ==========================================================

``s_db_ready`` is the doorbell FIFO's room (low only while it is full or during the init walk).
``s_wake_ready`` and ``s_turn_ready`` are grants of the event arbiter and so depend on their
valid; after ``init_done`` a waiting turn done loses a cycle only to another event, never
because of a QP's state or a full queue. A wake and the doorbell FIFO's head may start a class
lookup, so they are also held while no lookup entry is free beside the one the event in stage M
may take (``CLS_LOOKUPS`` lookups in flight); turn done, lookup results and decisions go on
meanwhile. The register file's class stream is not used: the class is read from the context.
``s_qp_ready`` and ``s_flush_ready`` are registers: each notice waits in a one-entry register
(the source waits while it is full) until it takes the wake's event slot, ahead of the wake
input (a flush notice first). A QP notice may queue its QP, so it waits for a free lookup entry
like a wake; a flush notice never queues and is granted without one. Notices are rare (firmware
commands, QP errors), so a source seldom waits more than a few cycles. Neither wait can close a
cycle: a flush notice is granted within one round of the event arbiter, whatever the state of
the other units; a QP notice waits at most for a class lookup to end, and lookups are reads
answered by the context cache, which waits for nothing from the register file's QP command
engine (the command's context write was accepted before its notice is sent).

QP states
---------

========= =================================================================================
State     Meaning (2 bits: IDLE 0, QUEUED 1, TURN 2, PARKED 3)
========= =================================================================================
IDLE      not queued and not in a turn (every QP after reset)
QUEUED    in a class lookup, in its class list, or taken from it by the class arbiter and not
          yet handed out
TURN      handed out (or about to be, in the hand-out FIFO); its turn done not yet processed.
          The QP has an entry in the turn table: a flag for a wake during the turn, and a flag
          with the producer index of the latest doorbell during the turn
PARKED    its last turn ended on the send window (or the Read fence); waits for a wake, a QP
          notice or a flush notice
========= =================================================================================

The architecture's active bit is "state is not IDLE". A QP is in at most one list, at most once,
and has at most one turn-table entry or one class lookup.

Rules per event
---------------

"Queue" below means: append the QP to the tail of its class list, or, through the bypass, hand
it out at once (state TURN). "Queue by lookup" means: the QP becomes QUEUED and its class is
taken from the class cache (section "Class cache" below) if the cache holds it, and otherwise
a class lookup reads its context word 0; the lookup's result (below) queues it in that class.
"Work remains" means the turn's ``more`` is 1, or a doorbell came during the turn whose
producer index differs from the turn's ``sq_next``.

- Doorbell: IDLE: queue by lookup. TURN: the turn-table entry records the doorbell and its
  ``sq_pi``. Any other state: no change (coalesced: a QUEUED QP's turn reads ``sq_pi`` from the
  context later; a PARKED QP stays parked, its wake, a QP notice or a flush notice ends that).
- Wake: PARKED: queue by lookup. TURN: the turn-table entry records the wake. IDLE, QUEUED:
  ignored.
- QP notice (firmware wrote word 0: a QP created again, leaving the error state, a class
  change): as a wake (``kick`` 0). A parked QP whose context firmware rewrote is so served at
  its next doorbell, and a parked QP whose window was still full parks again at its next turn.
- Flush notice (the QP is in the error state): PARKED: IDLE. TURN: the turn-table entry records
  it as a wake (a turn that read the context before the error and ends WINDOW is queued again;
  its next turn finds the error state and ends STOPPED). IDLE, QUEUED: ignored (a QUEUED QP's turn
  reads the context after the flush request, so it finds the error state). The flush completes
  the WQEs posted up to then; a QP in the error state is idle, so the doorbell of work posted
  to it later queues it, and its turn ends STOPPED with the ``WR_FLUSH`` report that flushes that
  work (Segmenter document, "Context"). Only the notices end the parking of a QP that errors
  or is created again while parked: no wake comes for an errored QP (the ACK handling sends none
  for a QP error or a flush), and a doorbell does not queue a parked QP.
- Wake with ``kick`` 1 (the ACK handling decided a replay: sequence NAK, timeout, RNR wait over):
  as a wake, and IDLE: queue by lookup too (a QP whose packets are all sent is idle although its
  replay has work to do; its next turn reads ``replay_seq`` from the context and replays).
- Lookup result: the QP enters the list of the class read. It is not an event of the pipeline:
  a QP is QUEUED from the start of its lookup until that enqueue, and no event changes a QUEUED
  QP that is in no list (a doorbell is coalesced, a wake, notice or turn done ignored, and only
  list heads are decided), so the result needs no state read. It is enqueued from the lookup's
  result register in a cycle in which stage W does not enqueue (stage W goes first).
- Turn done, by ``reason``, for a QP in TURN (its turn-table entry is freed; the class queued in
  is the turn's ``class``):

  ============ ==============================================================================
  Reason       Rule
  ============ ==============================================================================
  0 BURST      queue if work remains, else IDLE
  1 DRAINED    queue if work remains (a doorbell arrived during the turn), else IDLE
  2 TOKENS     queue
  3 RETRY      queue
  4 WINDOW     a wake came during the turn: queue. Otherwise: PARKED
  5 STOPPED    IDLE (the next doorbell queues it)
  6, 7         not used; handled as BURST (the bound checker flags them)
  ============ ==============================================================================

  The turn's ``pkts`` are added to the owed packets of the QP's class. A turn done for a QP in
  another state is a protocol error: the bound checker flags it and the event changes nothing.
- A class change (firmware writes word 0) is seen at the start of the QP's next turn at the
  latest (the rule is in section "Class cache"); a QUEUED QP stays in its current list, and its
  hand-out carries the class of the list it was taken from.
- Hand-out (a list head taken by the class arbiter): the QP becomes TURN, takes a turn-table
  entry and ``(qpn, list class)`` enters the hand-out FIFO.

Why a doorbell during the turn is compared with ``sq_next``: the register file writes ``sq_pi``
into the context before the doorbell reaches the scheduler, and the segmenter reads the context
after the hand-out, so a doorbell taken while the QP is QUEUED is always seen by the turn; one
taken in TURN may or may not be (its hand-out may still be in the hand-out FIFO, or the context
read may come after it). If its index is the one the turn reached, the turn has seen it; if not,
there is work the turn did not see (or an older index from a doorbell that the turn passed,
which costs one turn that ends DRAINED with no packet).

Bypass: a QP to be queued while every class list is empty, no enqueue is waiting in stage W or
in the lookup result register and no decision is in flight is handed out directly instead, if a decision could be taken in that
cycle (``cfg_enable`` 1, not frozen or a step armed with the hand-out path empty, room in the
hand-out FIFO and in the turn table). It would have been the next decision anyway, so the order
of service is that of the lists. A QP to be queued by lookup is bypassed only while no class
lookup is in flight either (it would otherwise pass QPs queued before it); it then needs no
lookup, and its hand-out carries class 0 (its class comes with its turn done). So a doorbell
for an idle QP in an idle scheduler costs no context read. A QP to be queued by lookup whose
class the cache holds is bypassed like one whose class is known, under the same condition
(no lookup in flight), and its hand-out carries the cached class. Another bypass (a turn done that
re-queues) carries the class it was to be queued in; a lookup result is never bypassed (it
enters its list and is decided from there).

State
-----

QPN-indexed arrays (on-chip bits per QP, both in ``omr_ram_1r1w``):

=================== ============================= ============================== =========
Array               enclosure-100g                boot-25g                       Bits/QP
=================== ============================= ============================== =========
state               2,048 words x 16 bits         8 words x 16 bits              2
next pointer        16,384 x 14 bits              64 x 6 bits                    ``QPN_W``
=================== ============================= ============================== =========

Per QP at enclosure-100g this is 16 on-chip bits, within the 17 the Architecture document,
"On-chip state indexed by QPN", gives the scheduler. No producer index and no class is kept per
QP.

The state RAM packs eight QPs per word: QP ``q`` is field ``q mod 8`` (2 bits) of word ``q / 8``.
After reset an init walk writes one word of zeros per cycle: ``NUM_QP / 8`` cycles (2,048 at
enclosure-100g, 8 at boot-25g); until it is done every ready is low and ``init_done`` is low.
The next-pointer RAM needs no init: a next pointer is read only for a QP in a list behind
another, after its predecessor's enqueue wrote it.

Per turn and per lookup, in flops (not per QPN):

- Turn table (``omr_sched_turn_table``): ``TURN_ENTRIES`` entries of valid, QPN, doorbell flag,
  wake flag and the doorbell's producer index (16 bits). An entry is taken at the hand-out's
  stage M (decision or bypass) and freed at its turn done; a decision is taken only while the
  entries in use plus the decisions in flight are fewer than ``TURN_ENTRIES``. An event finds its
  QP's entry by comparing its QPN with every valid entry in stage R (no RAM is searched).
- Class lookups (``omr_sched_cls_lookup``): ``CLS_LOOKUPS`` entries of QPN and class, the entry
  index being the context request's tag, an issue FIFO of the reads and a result register.
  Responses may return in any order; the results are taken in allocation order (an order FIFO
  of entry indices): the oldest lookup moves to the result register once it is answered, and
  from there its QP enters its class list (the lists' enqueue port, when stage W does not use
  it). So QPs queued by lookup enter their lists in the order of their doorbells and wakes; a lookup that misses in the context
  cache holds the results behind it for one miss (their reads are in flight meanwhile, and the
  hand-outs of QPs already queued go on). An entry may also be taken already answered, with
  the class from the class cache and no read (a hit while other lookups are in flight, below):
  it goes through the order FIFO like the others, so it does not pass them.
- Class cache (``omr_sched_cls_cache``), below.

Class cache
-----------

``CLS_CACHE_ENTRIES`` entries (``CC``), direct-mapped: QP ``q`` may be held only in entry
``q mod CC``, with ``q / CC`` as its tag. An entry is a valid bit, the tag and the class, in an
``omr_ram_1r1w`` (not reset; the init walk after reset writes every entry invalid, entry ``a
mod CC`` in the walk's cycle ``a``):

=================== =================================== =================================
Configuration       Entries x bits (valid, tag, class)  Bits
=================== =================================== =================================
enclosure-100g      256 x 9 (1, 6, 2)                   2,304 (flops)
boot-25g            8 x 6 (1, 3, 2)                     48 (flops)
=================== =================================== =================================

It is a cache of what the QP context said, not per-QP state: its entries are shared by the QPs
of equal low bits, and a lost or replaced entry costs only a class lookup.

- Read: every event's entry is read in stage R (beside the state word) and compared in stage M:
  hit when the entry is valid and its tag is the QP's. The entry is forwarded like the state
  word, from the writes of the events then in M and W (section "Read-modify-write hazards"), so
  an event sees the cache updates of every event before it.
- Use: a doorbell, wake or kick that queues an IDLE or PARKED QP by lookup and hits takes the
  cached class instead of a context read: with no class lookup in flight (entries in use 0,
  result register included) the QP is queued in that class at once (list or bypass, like a turn
  done that re-queues); with lookups in flight it takes a lookup entry already answered with
  that class (no read), whose result enters the list after the results of the lookups before
  it. So QPs queued by lookup enter their lists in the order of their events, hit or miss. A QP
  notice never uses the cache (it queues a PARKED QP by a lookup with a read, or by the bypass
  with class 0).
- Fill: stage W writes the entry of every turn done of a QP in TURN, whatever its reason, with
  the turn's ``class`` (word 0 as the segmenter read it at the turn's start); a lookup result
  that came from a context read writes its class when it enters its list, unless stage W
  writes the cache in that cycle (the fill is then skipped: only a later lookup is lost). A
  fill replaces whatever QP the entry held.
- Invalidate: stage W writes the entry of a QP notice's QP invalid (whichever QP it held).

Class change rule: firmware writes word 0 before it sends the QP notice, and the notice
invalidates the QP's entry, so a doorbell or wake processed after the notice finds no class
cached for the QP and reads the class from the context (or bypasses with class 0). A turn or a
lookup that read word 0 before the write may still end after the notice and fill the old
class; then the QP is queued in its old class at most at that turn done or lookup result and at
its next queueing by lookup after it. The first turn that starts after the write reads the new
class, and its turn done writes it into the cache: a class change is seen at the start of the
QP's next turn at the latest. The class decides only the order of service (DRR), never what a
turn sends.

Class lists (``omr_sched_class_lists``): one intrusive list per class, linked through the next-
pointer RAM (word ``q`` names the QP after ``q``); head, tail and entry count (``QPN_W+1`` bits)
per class in flops. No separate data RAM or free list. Enqueue (from stage W, or else from the
lookup result register) writes the old
tail's next pointer and moves the tail; into an empty class, or into a one-entry class whose
entry is dequeued in the same cycle, the QP becomes head and tail at once. Dequeue takes the
head from its flop; when entries remain it reads the head's next pointer, and the RAM's
registered output is loaded into the head flop in the next cycle, during which that class
cannot be dequeued. So a class is dequeued at most every second cycle and no path leads from
the RAM's output to its address in one cycle.

Pipeline
--------

::

   s_db -> [doorbell FIFO 64] --+
   s_wake, notices -------------+
   s_turn ----------------------+-> R: event arbiter (round-robin), read state word,
   decision register -----------+      match the turn table
        ^                                 |
        |                                 v
        |                           M: forward, apply the rule, bypass choice, turn-table
        |                              update, class lookup start -> m_ctx_req ... s_ctx_rsp
   D: DRR over the class lists        |                 |                        |
        ^                             v                 v              lookup result register
        |                       W: write state word,   hand-out FIFO (4) -> gate    |
        +---- class lists <--------- enqueue, owed <---------------------------------+
                                     (W first)           m_sched

- D (decision): the DRR arbiter's grant is taken when ``cfg_enable`` is 1, freeze allows it,
  the hand-out FIFO has room for it beside every decision in flight, the decision register is
  empty and the granted class may be dequeued. The list head goes into the decision register.
- R: one event per cycle, round-robin over the decision register, wake (or notice), turn done
  and doorbell. The state RAM word of the QP and its class cache entry are read and its QPN
  compared with the turn table's entries (registered one-hot match).
- M: the state word and the class cache entry arrive (hit or miss); the rule of the event
  gives the QP's new field, whether it is queued (in a known or cached class), queued by lookup
  (a lookup entry taken, its read queued, or taken answered on a hit) or bypassed, the hand-out
  FIFO push (decision or bypass) and the turn-table update (entry taken, freed, or a flag set).
- W: the new word is written; an enqueue is applied to the class list; a turn's packets are
  added to its class's owed count; a turn done fills, a QP notice invalidates the class cache
  entry. In a cycle without an enqueue from W, the lookup result
  register's QP (if any) is enqueued instead.

No event waits for a resource once it is granted: the pipeline never stalls.

Read-modify-write hazards
-------------------------

The state RAM returns the old word when a word is read and written in one cycle. An event in R
compares its word address with the events in M and W and registers two forward flags: the event
in M writes its word one cycle after R's read (M takes it from the W register), the event in W
writes in R's cycle, after the read (M takes it from the register that keeps the last written
word). The newer one wins. Words written two or more cycles before the read are in the RAM. So
consecutive events for QPs of one word see each other's updates in order, for example:

- turn done then doorbell of one QP in adjacent cycles: the turn (no work, IDLE) is seen by the
  doorbell, which queues the QP by lookup; no doorbell is lost and the QP is not queued twice;
- doorbell then turn done: the doorbell is recorded in the turn-table entry that the turn done
  reads in the next cycle;
- wake during the cycles between a decision and its hand-out event: the QP is still QUEUED, the
  wake is ignored (the segmenter's context read comes later);
- wake right after the hand-out event: the QP is TURN, the wake is remembered in its entry.

The class cache entry is forwarded in the same way, with QPNs compared instead of word
addresses: if the event in M or W is of the same QP and writes the cache (turn done, QP
notice), stage M takes that write's entry (the newer one wins). A write by an event of another
QP to the same entry is not forwarded: it replaces or invalidates that other QP's class, and
the entry as read was right for the QP it names. A lookup result's fill is not forwarded
either: it is of a QUEUED QP, whose events do not use the cache.

The turn table is updated at the end of stage M. An event in R compares its QPN with the table
before the update of the event then in M; if both are of one QP, stage M takes that update from
the W registers (the entry the previous event took, or none if it freed the entry). Flags are
read in stage M from the table itself, so they include every earlier event's update.

Arbitration
-----------

``omr_arb_drr`` over the four classes, requests = class list non-empty, quanta from
``cfg_sched_quantum``. The packets of a turn are known only at turn done, so each class counts
the packets its finished turns sent (``owed``, 16-bit saturating). A decision for a class is
charged ``max(1, owed)`` and clears ``owed``. Over many turns each class is charged the packets
it sent (plus one for each turn that sent none), so the bandwidth in packets follows the quanta;
the charge lags by the turns in flight. The clear is applied one cycle after the decision (the
turn packets added in the decision's cycle are kept), so the arbiter's grant does not feed the
owed adder; no decision is taken in the cycle after a decision, so the stale count of that cycle
is never charged. The quanta (and their zero tests) are registered from ``cfg_sched_quantum``:
a change takes effect one cycle later. When no requesting class can pay its charge, the
arbiter spends one cycle crediting every class one quantum. A class whose quantum is 0 is
requested only while no class with a non-zero quantum has a QP ready, and is then served with a
quantum of 1. A class whose head is being loaded keeps requesting (its deficit is kept) but is
not taken in that cycle. A class whose list empties loses its deficit, as in deficit
round-robin. Within a class the list is FIFO, so QPs are served round-robin; re-queued QPs go to
the tail.

Hand-out, freeze and step
-------------------------

``m_sched_valid`` is the hand-out FIFO's head, gated by ``cfg_enable`` and by freeze; a hand-out
once offered stays valid until taken even if freeze or enable change meanwhile. While
``cfg_sched_freeze`` is 1, no decision (and no bypass) is taken and nothing is handed out,
except that a ``cfg_sched_step`` pulse arms one hand-out: it releases the FIFO head if one is
there (decided before the freeze), or else lets exactly one decision or bypass through once
the hand-out path (FIFO and decisions in flight) is empty, and that QP is handed out. The step
stays armed until a QP is handed out; clearing freeze disarms it.

Latency and throughput
----------------------

Cycle 0 is the cycle of the accepting handshake; figures are to the first cycle with
``m_sched_valid`` high, with an idle pipeline, ``cfg_enable`` 1 and no freeze.

- Doorbell for an idle QP with every list empty and no class lookup in flight (bypass): 3 cycles
  (doorbell FIFO head and R in 1, M pushes the hand-out FIFO in 2, valid in 3).
- Turn done that re-queues, every list empty (bypass): 2 cycles (R in 0, M in 1, valid in 2).
- A QP at the head of a list: 3 cycles from its decision (D in 0, decision register and R in 1,
  M in 2, valid in 3).
- Doorbell for an idle QP with other QPs queued and no lookup in flight, its class cached: the
  QP enters its list from stage W (cycle 3), served in list order from then on.
- Doorbell for an idle QP with other QPs queued or lookups in flight, its class not cached (or
  cached with lookups in flight: its result then follows those before it): the lookup's read is at
  ``m_ctx_req`` in cycle 3; its response in cycle ``t`` is in the result register in ``t + 2`` and
  enqueued then (later while stage W enqueues), in the list from ``t + 3``, then served in list
  order. The lookup runs beside the descriptor cache's refill started by the doorbell's hint,
  and a lookup that misses in the context cache fills the line the QP's turn reads next.

Throughput: one event per cycle through R, M and W. Every turn costs two events (its hand-out and
its turn done), plus one per doorbell and per wake; a class lookup's result costs none (it takes
the lists' enqueue port in a cycle stage W leaves free).
Doorbells and wakes of idle or parked QPs that miss in the class cache are started at up to
``CLS_LOOKUPS`` per context read latency; one that hits costs no context read. At most one decision every two cycles (the
decision register is refilled the cycle after it is emptied; a class's head reload takes a
cycle). When all four event sources request in every cycle, each gets one cycle in four.

Counter events
--------------

=== ===========================================================================
Bit Event
=== ===========================================================================
0   doorbell accepted from the register file
1   doorbell coalesced (the QP was not IDLE)
2   QP handed out to the segmenter (``m_sched`` handshake)
3   bypass: a QP handed out without passing through its list
4   turn done processed
5   turn done: QP queued again (list or bypass)
6   turn done: QP parked (reason WINDOW, no wake during the turn)
7   wake acted on (queued a PARKED QP, or an IDLE QP for a kick, or remembered for a QP in its
    turn); notices are not counted
=== ===========================================================================

Each pulses one cycle after the event is accepted (bits 0 and 2) or leaves stage M.

Checks
------

``dv/assertions/omr_doorbell_sched_chk.sv`` (bound): handshake rules on the doorbell, hand-out,
turn, wake and context request streams, turn reason at most 5 and ``pkts`` at most 256, no
accept and no hand-out before ``init_done``, turn-done ready low only while another event is
granted and wake ready only then or while no lookup is free, one-hot event grant, no hand-out
FIFO overflow, the in-flight decision bound, no decision in the cycle after a decision, dequeues
only from a class that may be dequeued, the bypass only with every list empty and no decision in
the same cycle, turn done only for a QP in its turn, hand-out only of a QUEUED QP, exactly one
turn-table entry for a QP in TURN and none otherwise (at turn done, hand-out and flag updates).

What was run
------------

The class cache (this round): ``make lint-verilator lint-slang lint-format`` clean. The unit
testbench written from this document (class cache runs: hit, miss, conflict, class change and
DRR at both configurations; QP notices with the class writes; context read counts) and its
``enc_s1``, ``enc_s2``, ``boot_s1``, ``boot_s2``: 14 of 14 pass on this RTL (run on a copy of the
tree with that testbench); with the two forwarding selects of the class cache tied off,
``cache_change_enc`` and ``cache_change_boot`` fail (a notice then a doorbell of the QP back to
back). The testbench before it (class writes sent without a QP notice) fails ``boot_s1``,
``boot_s2`` and ``enc_s1`` on hand-out classes that the class change rule above allows, and
passes all four with cache hits disabled. Top-level runs at enclosure-100g ``tput_64b_256qp``
(4.16 cycles per packet, 4.20 before), ``tput_4k_64qp`` (0.00 % idle), ``rate_limit``,
``write_basic``, ``write_random`` and ``send_random`` pass; ``lat_doorbell`` (74.5 cycles against 60,
unchanged) misses as a listed known failure; ``tput_64b_db`` measured 5.76 cycles per packet (5.70
before) while the DMA engine's AR channel issued one burst per two cycles, and 4.76 (target at
most 5) once its two-entry AR queue issues one per cycle (DMA engine document); at boot-25g ``sched_drr`` (shares 0.1062 / 0.2024 / 0.2934 / 0.3981 against
quanta 1:2:3:4), ``park_recreate`` (a and b), ``rate_limit``, ``write_basic``,
``write_basic_16sge``, ``write_imm``, ``write_random``, ``send_random``, ``retx_gbn``, ``retx_sr``
and ``driver_write`` pass. On a build of the top-level testbench with a private probe (outside the
repository) of the context cache's client ports and the DMA read clients, ``tput_64b_db_enc``: no
class lookup in the measurement (every QP's class cached by its warm-up turn), the context cache at
4.52 requests per packet and busy in 79 % of the cycles (before: 5.41, of them 0.92 class lookups,
and 96 %); the DMA engine's AR channel was at 0.49 bursts per cycle in both (at most 0.5 then),
the bound until its AR queue (Segmenter document, "Latency and throughput").

Lookup results entering their lists without an event (this round): ``make lint-verilator
lint-slang`` clean; ``unit/doorbell_sched`` (four runs) pass, doorbell to hand-out 3 cycles with
every list empty; top-level runs at enclosure-100g ``tput_64b_256qp`` (4.20 cycles per packet, 4.28
before), ``rate_limit`` (4.0012, 5.9950 and 8.0017 bytes per cycle) and ``write_random`` pass,
``tput_64b_db`` (5.70 cycles per packet against at most 5, 6.65 before) and ``lat_doorbell`` (74.5
cycles against 60, unchanged) miss their targets as listed known failures; at boot-25g ``sched_drr``
(shares 0.1062 / 0.2024 / 0.2934 / 0.3981 against quanta 1:2:3:4), ``park_recreate`` (cases a and
b), ``write_basic`` and ``retx_sr`` pass. On a build of the top-level testbench with a private probe
(outside the repository) printing the handshakes of the scheduler, the segmenter and the context
cache's client ports, ``tput_64b_db_enc`` before this round: 256 doorbells accepted at 3.40 cycles
each, one event pipeline cycle per doorbell, lookup result, decision and turn done (1,241 events in
the 1,695 cycles of the measurement), turn done held 282 cycles for want of an event slot, and the
segmenter refusing hand-outs (all slots busy) in 1,385 cycles: a slot was held 105 cycles per turn
on average, of which 50 from the hand-out to the turn's context read being accepted. With the
results off the pipeline: 1,004 events, turn done held 168 cycles; the bound is the context cache of
the sending instance (Segmenter document, "Latency and throughput"). Yosys census of the unit alone
(``proc; flatten; opt; memory -nomap``, then ``synth -run :fine``; word-level cells and flop bits),
before and after: enclosure-100g 1,844 and 1,155 against 1,833 and 1,153; boot-25g 1,286 and 828
against 1,275 and 826 (the arbiter's fifth request and the result event's stage-R select gone; the
lists' enqueue select added).

Without the per-QP producer index and class (an earlier tree): ``make lint`` clean on both
configurations; ``unit/doorbell_sched`` (four runs) pass, doorbell to hand-out 3 cycles with
every list empty; top-level runs at boot-25g ``write_basic``, ``write_basic_16sge``,
``write_imm``, ``write_random_long``, ``write_backpressure``, ``write_reset_core_b``,
``write_reset_mac_a``, ``write_loss``, ``write_dup_reorder``, ``driver_write`` and at
enclosure-100g ``write_basic`` pass. ``top/sched_drr_boot`` met its DRR shares (0.1055 /
0.1996 / 0.2951 / 0.3997 against quanta 1:2:3:4) but failed its single-step check while class
lookup results were taken lowest entry first: two QPs of one class rung while frozen entered
their list out of doorbell order (step 0 served the second). Results are now taken in
allocation order (State, class lookups); then ``top/sched_drr_boot`` passes (shares 0.1094 /
0.1965 / 0.2960 / 0.3980, the single steps in list order), as do ``unit/doorbell_sched`` and
the boot-25g ``write_basic``, ``write_backpressure`` and ``rate_limit`` runs. The
enclosure-100g runs (``write_basic``; ``lat_doorbell`` 77.94 cycles against 60, missed;
``tput_ctx_miss`` 97.6 % of all-hit against at least 90 %) were run before that change.

The QP notice and the flush notice (an earlier round): ``make lint-verilator lint-slang`` clean,
and the unit alone elaborates in Yosys at both configurations' sizes; the unit testbench
(``unit/doorbell_sched``, four runs then, passed) tied both notice inputs to 0 at that time (it
now drives the QP notice after each class write: the class cache runs, below); top-level runs at boot-25g ``retx_gbn``, ``retx_sr``, ``sched_drr`` (shares 0.1089 /
0.1895 / 0.3038 / 0.3978 against quanta 1:2:3:4), ``send_rnr``, ``rate_limit``, ``write_basic``,
``rdsmoke_mix`` and ``read_req_directed`` pass on this tree; at enclosure-100g ``write_basic``,
``tput_sr_loss`` (goodput 92.57 % of loss-free, target at least 90 %) and ``tput_64b_256qp`` (4.28
cycles per packet) pass on the tree before the one-packet replay for a Write with immediate and the
wake slot's QPN multiplexer, not run again on this tree. By hand, ``tput_64b_256qp`` with one Write
per QP (``+wqes=1``) measured 6.59 cycles per packet against at most 5 (missed; the scheduler's
class lookup and the descriptor cache's ``hit`` 0 answers that cost a second turn are unchanged). No
run yet drives a QP that errors or is created again while parked.

The wake's ``kick`` (an earlier round): ``make lint`` and ``make elab`` only; the unit testbench
(``unit/doorbell_sched``) does not drive it (its port is left at 0 there), so a kicked IDLE QP is
tested only at the top level, where the ACK handling drives it (the retransmission runs).


Verilator ``--lint-only -Wall`` and slang on the module at the enclosure-100g and boot-25g
sizes, and ``make lint`` on the whole design: clean. A private smoke bench (outside the
repository) drove the module with 64 and 256 QPs: random doorbells, wakes, class writes and a
segmenter model returning every reason with random delays and back-pressure, with the
checker bound; a reference model fed from the module's stage M event order predicted every
dequeue and every hand-out (QPN, producer index, class), and a port-level check required every
QP's last doorbell to be handed out after a drain phase; freeze (no hand-out) and ten steps
(one hand-out each); DRR with quanta 8:16:24:32 and every QP busy gave service shares of
0.096/0.192/0.303/0.409 (64 QPs) and 0.099/0.197/0.310/0.394 (256 QPs). Measured there: init
walk 8 and 32 cycles, doorbell accepted to ``m_sched_valid`` 3 cycles and turn done (TOKENS)
accepted to ``m_sched_valid`` 2 cycles through the bypass. Two faults planted in a copy (the
second forwarding register ignored; the one-entry enqueue-and-dequeue case removed from the
lists) were both caught by it. It is
not the unit's test. Top-level runs: see the README; ``top/sched_drr_boot`` (Test plan,
"Targets") measured, with quanta 1:2:3:4, 12 QPs per class and burst 1, packet shares on the wire
of 0.1066/0.1971/0.2966/0.3998 over 2,121 packets (within 0.02), and with quanta 4:1:2:8 (run by
hand, seed 2) 0.2587/0.0777/0.1267/0.5369 against 0.2667/0.0667/0.1333/0.5333; frozen, no frame
in 3,000 cycles, and each of 12 steps one frame from the head of its class list, a step with
nothing queued none.

Unit test ``unit/doorbell_sched`` (``dv/tests/unit/doorbell_sched``, written from this document and
the Architecture document, independently of the RTL; its reference model sees the ports
only): both configurations (NUM_QP 16,384 with QPN_W 14, and 64 with 6), seeds 1 and 2, random
initial state, assertions on, with ``omr_doorbell_sched_chk`` and the checkers of
``omr_fifo_sync``, ``omr_ram_1r1w``, ``omr_arb_rr``, ``omr_arb_drr`` and ``omr_prio_enc`` bound.
Every hand-out is checked for at most one turn at a time, a cause under the rules (a doorbell still
possibly in the FIFO counts: the FIFO is served one cycle in five at least), a producer index from
the QP's doorbells and not older than the latest one before its previous turn, and (where classes
are held) its class. Directed: each turn-done reason plain, with a doorbell during the turn, with a
wake during the turn and (BURST) with work left by ``sq_next``, each expected to re-queue, idle
(only the next doorbell queues it) or park (a doorbell does not queue it, a wake does); wakes for
idle and queued QPs ignored; coalescing of five doorbells into one hand-out with the latest index;
list order and re-queue at the tail, class writes during a turn and while queued; freeze (no hand-
out in 200 cycles), one hand-out per step in list order, also with a hand-out offered before the
freeze; ``cfg_enable`` 0 (doorbells and turn done taken, nothing handed out). DRR: quanta 4, 8, 12
and 24, eight backlogged QPs per class, turns of 1 to 8 packets; the packet shares over 3,000 turns
are within 0.02 of quantum / sum of quanta (measured 0.081/0.163/0.244/0.511 and
0.082/0.160/0.243/0.515 against 0.083/0.167/0.250/0.500) and every hand-out follows list order
within its class. Quantum 0: two class-0 QPs are not handed out in 500 turns while six class-1 QPs
stay ready, and are served once class 1 drains. Random doorbells, wakes, class writes and every
reason with back-pressure, then a drain: every QP's last turn reached its latest producer index (no
doorbell lost); a reset under that traffic, then again. Measured: doorbell to ``m_sched_valid``
with every list empty 3 cycles in each of 16 samples; init walk 2,048 and 8 cycles after each
reset; the counter events of doorbells, hand-outs and turn done equal the handshakes. Class
cache (ten runs, ``cache_hit``, ``cache_miss``, ``cache_conflict``, ``cache_change`` and
``cache_drr``, each at both configurations; the bench counts context reads per QPN and its model
allows a QP's old class only until its first turn after a class write has ended): hits with no
read, misses that fill, entries shared by QPs of equal low bits, the class-change rule and DRR
shares with classes rewritten under traffic. All fourteen runs pass. A lost wake during a turn (stage M leaving a woken QP in TURN) planted in a copy of the RTL
fails ``boot_s1`` (the WINDOW turn with a wake during it is not re-queued), and a doorbell that
queues a PARKED QP planted in another copy fails it too (the model finds the hand-out without a
cause). Not tested: reasons 6 and 7 (the checker flags them), the hand-out FIFO's order beside a
bypass, back-to-back events of QPs sharing a state word in fixed cycles.

Timing
------

``make synth`` of the unit alone at boot-25g (``syn/synth_units.sh 1``, the boot-25g half of ``make
synth SYN_UNITS=sched``): 21,435 cells, 3,286 flip-flops, no macros, 2,802 um\ :sup:`2`; worst setup
slack on core_clk +465.4 ps at the slow corner before placement (from the input ``cfg_enable`` to
``u_turn_table.qpn_reg``); combinational input-to-output paths -372.5 ps (``s_wake_valid`` to
``s_wake_ready``, 3 failing endpoints: the event arbiter's grants, which the Interfaces section
lists). Enclosure-100g was not run through the flow. The class cache's forwarding compares only
registered QPNs; its tag compare and the forwarding select sit in stage M beside the state word's. Every RAM is
read in one stage and its output registered before any use as an address: the state word goes from
stage M to the W register, the next pointer into the head flop. A generic-gate depth estimate (Yosys
``synth``, ``abc`` to two-input gates and multiplexers, ``ltp -noff``, boot-25g sizes with the RAMs
mapped to flops) gives 58 levels on the longest path: from the DRR arbiter's deficit register
through its two adders, the grant and the head select to the next-pointer RAM's read address (the
RAM's read multiplexer included).

Not built
---------

The trace of scheduling decisions (trace buffer not built). No status output of list depths.
The rate limiter's wait for tokens still re-queues (reason TOKENS) rather than parking on an
eligibility time.
The class of an idle or parked QP is kept only in the class cache: a QP whose entry another QP
took (more active QPs of equal low QPN bits than one) costs a context read each time it is queued
by lookup while other QPs are queued or looked up.
