WQE parser and segmenter
========================

``rtl/seg/``. Turns a scheduled QP into packet commands and gather slices for the TX frame
builder, a turn-done record for the scheduler and a timer arm for the retransmit timer wheel,
and replays from the oldest unacknowledged PSN when the requester ACK handling asks for it
(Replay, below). It sends no record per WQE: the ACK handling re-reads WQEs from the send
queue. A QP notice of the reset or init state ends every turn of its QP in flight (QP notice,
below).

=========================== ======================================================================
File                        Function
=========================== ======================================================================
``omr_segmenter.v``         slot allocation and phase flags, the turn's QP and producer index,
                            wiring, counter events
``omr_seg_ctx_port.v``      context reads, word-6 writes and write-backs, response capture
                            (C1), replay set-up, turn-start decision, per-slot context
                            configuration, rate-limiter tick
``omr_seg_rate_refill.v``   token-bucket refill (4 stages)
``omr_seg_wqe_req.v``       WQE requests to the descriptor cache
``omr_seg_core.v``          WQE loader, SGE RAM, position table, engine arbiter, packet engine
``omr_seg_wqe_loader.v``    WQE parser: WQE fields, SGE RAM writes, checks, walk start,
                            first-packet plan
``omr_seg_pos.v``           per-slot position table
``omr_seg_engine.v``        packet engine: LOAD, PLAN, EMIT
``omr_seg_out.v``           packet-command, slice and word-6 write FIFOs with word-6
                            ordering and the slices' release, turn done, timer arm
``omr_seg_end_fifo.v``      output FIFO whose entries a QP notice ends (commands, word-6
                            writes, timer arms)
=========================== ======================================================================

Parameters
----------

=========== =================================================================================
Parameter   Meaning
=========== =================================================================================
``NUM_QP``  QPs, ``2^QPN_W``
``QPN_W``   QP number width, 2 to 14
``MAX_MTU`` largest MTU in bytes, power of two, 256 to 4096
``SLOTS``   turns in flight, power of two, 2 to 32; checked at elaboration. ``omr_top`` sets 16
            at enclosure-100g and 8 at boot-25g (sizing below)
=========== =================================================================================

Interfaces
----------

================================= ==================================================================
Ports                             Function
================================= ==================================================================
``s_sched_*``                     scheduled QP: ``qpn``
``m_turn_*``                      turn done: ``qpn``, ``sq_next``, ``more`` (``sq_next`` differs
                                  from the turn's ``sq_pi``), ``class`` (word 0 as read at C1),
                                  ``pkts[9]``, ``reason[OMR_TURN_REASON_W]`` (``OMR_TURN_*``)
``m_ctx_req_*``, ``s_ctx_rsp_*``  context cache client (segmenter port), tag = slot
``m_wqe_req_*``                   WQE request, tag = slot
``s_wqe_rsp_*``                   WQE response: ``tag``, ``hit``, ``err``, ``seg``, ``last``
``m_pkt_*``                       packet commands, with the destination bundle
``m_slice_*``                     gather slices: ``addr``, ``len``, ``last``
``m_tmr_arm_*``                   timer arm: ``qpn``, ``code[5]`` (timeout code of word 0), at
                                  the end of a turn that sent packets
``cfg_rate_tick[15:0]``           core_clk cycles per rate-limiter tick (0 = 256)
``cfg_ack_req_interval[7:0]``     ack request on every Nth packet too (0 = last packets only)
``cfg_psn_window[15:0]``          ``SEND_WINDOW.psn_window``: PSN window (0 = no window)
``cfg_seg_limit[15:0]``           ``SEND_WINDOW.seg_limit``: outstanding SQ segments (0 = no limit)
``s_qpcfg_*``                     QP notice taken (observed, no ready; ``omr_top`` passes
                                  ``qpcfg_valid && qpcfg_ready``): ``valid``, ``qpn``,
                                  ``state[3]``; registered at the input (``omr_qp_notice``), no
                                  path to an output
``evt[7:0]``                      counter events
================================= ==================================================================

All streams follow the Architecture document, "Streams between units". ``s_ctx_rsp_ready`` is
always high. ``s_wqe_rsp_ready`` is high while the loader's beat register is empty.

Structure
---------

::

   s_sched -> slot (SLOTS) -> m_ctx_req (read, tag = slot) ........ context cache
                 ^             s_ctx_rsp -> C1 capture -> turn-start decision, slot configuration
                 |                       -> rate refill (4 stages) -> slot tokens
                 |             m_wqe_req (tag = slot) ............... descriptor cache
                 |             s_wqe_rsp -> WQE loader -> WQE fields, SGE RAM (SLOTS x 16),
                 |                                        walk start, first-packet plan
                 |             engine arbiter (slots loaded and refilled)
                 |               -> packet engine: LOAD (plans the first packet) -> EMIT,
                 |                  PLAN -> EMIT for later packets
                 |                  -> pkt FIFO (4), slice FIFO (16), word-6 FIFO (4)
                 |                  -> m_ctx_req (write word 6) before an ack_req command
                 |               <- end of WQE with burst left: next WQE request
                 +-- retire: m_ctx_req (write words 6-8) -> m_turn, m_tmr_arm -> slot free

Up to ``SLOTS`` QPs (slots) are in flight: while the engine emits for one slot, others wait for
their context, their WQE or the engine. Every step is a per-slot request bit served by a
round-robin arbiter into a registered output (context port, descriptor port, engine, turn
done), so no step waits for another slot's round trip. A new turn's context read and first WQE
request go straight to their port when no other slot waits for it. A slot is allocated on
``s_sched`` (lowest free index) and freed when its turn done is accepted.

Slot count
----------

A slot is held for the whole turn: the context read, the WQE fetch, the engine, the write-back
and turn done. By Little's law the slots needed are the occupancy per packet divided by the
packet interval. For one-packet Writes across many QPs (the 64-byte target of the
specification, at most 5 cycles per packet) each turn sends one packet, so the occupancy per
packet is the turn's whole latency. With 8 slots (and the engine planning every packet in
PLAN) the top-level case measured 6.02 cycles per packet with the slots 97 % busy, about 47
cycles of occupancy per packet (each QP took two turns, the first ending on the cold
descriptor miss). 47 / 5 gives at least 10 slots;
16 keeps 1.6 times that, so a burst of descriptor misses or a context-cache stall does not
starve the engine. The private smoke run below agrees: with a context latency of 8 cycles and
a descriptor latency of 6, 256 QPs with one 64-byte Write each ran at 3.58 cycles per packet
with 8 slots and 2.00 with 16 (4.07 and 2.38 with 10 % of the WQE requests answered ``hit``
0). boot-25g runs at a quarter of the packet rate and keeps 8.

Context
-------

The whole line is read at the start of the turn; used are words 0-9 and 15 (state, class,
``retx_mode``, MTU code, burst, VLAN, timeout code, peer address, SQ base and size, rate and
bucket, next PSN, ``sq_next``, SSN, message position, tokens, ``replay_seen``, ``una_psn``,
``una_wqe_psn``, ``sq_done``, ``msn_done``, ``replay_seq``). The segmenter writes only words 6,
7 and 8:

- word 6 (``next_psn``, ``sq_next``, ``ssn``) alone, before any packet command with ``ack_req``
  is released (Word-6 ordering, below);
- words 6, 7 and 8 (``wmask`` bits 6-8) at the end of a turn that sent packets or took a
  Go-Back-N replay or a ``replay_seen`` update, and word 8 alone at the end of a one-packet
  selective-repeat replay turn (Replay). The turn-done record is sent only after the context
  cache has accepted that write, so the next turn of the QP (which the scheduler hands out only
  after turn done) reads the new position. This write is issued only when no word-6 write is
  queued, so it follows the turn's word-6 writes in the context cache's per-QP order. A turn
  without packets and without a replay writes nothing: the token refill is recomputed from the
  same stored state next time;
- words 6, 7 and 8 together, as the word-6 write of the turn's last packet, when that packet
  requests an ACK and the turn ends with it (end of the burst, or of its WQE with no further WQE
  to load: the SQ drained, the segment limit reached), outside a selective-repeat replay turn
  and not for a Read's request (whose turn end sets ``rd_fence``): the record carries words 6
  and 7 and word 8's tokens and packet count as the turn end leaves them, and the context port
  adds the slot's ``token_time`` and ``replay_seen``. That write stands for the turn-end
  write-back: the slot retires without another write once it has been accepted (until then
  its write-back would wait behind the word-6 FIFO, and the slot is marked only at the
  acceptance), so the turn done still follows the write. A one-packet turn (the 64-byte case)
  then costs the context cache two requests, its read and this write, instead of three.

Word 8 holds ``tokens`` [31:0], ``token_time`` [47:32], ``replay_seen`` [49:48], ``rd_fence``
[50] (Read fence, below) and the packets since the last ack request [63:56].

C1 (the cycle after the response) first applies a replay (Replay, below), then decides the turn
start, in this order: not ready-to-send: ``STOPPED`` (a QP in the error state with work posted
also reports ``qperr`` status 3, WR flush, so that WQEs posted after the error are flushed; the
report is held in its slot, the turn done waiting, until the output register takes it, so none
is lost); ``sq_next`` equal to ``sq_pi`` (word 11 of the response, kept in the slot with the
class of word 0 for the turn done): ``DRAINED``; outside the send window
(below): ``WINDOW``; otherwise the first WQE request goes out. The differences ``next_psn -
una_psn`` (mod 2^24) and ``sq_next - sq_done`` (mod 2^16) are taken when the response is
captured and kept per slot.

Send window
-----------

As the Architecture document, "Send window", states: before the first packet of a turn and
before each later packet, ``(next_psn - una_psn) mod 2^24 < psn_window``; before loading a WQE,
``(sq_next - sq_done) mod 2^16 < seg_limit``. ``una_psn`` and ``sq_done`` are those of the line
read at turn start; the segmenter tracks its own ``next_psn`` and ``sq_next`` through the turn.
Where the checks are made:

- C1: both checks on the values read (the first WQE is not requested when either fails);
- LOAD and PLAN: the PSN check before each packet (LOAD with the slot's value, PLAN with the
  engine's, which grows by the packet's PSN advance: 1, or the response PSNs of a Read);
- WQE loader: the segment check for the WQE after the one being loaded
  (``sq_next - sq_done + nseg < seg_limit``), used at that WQE's end to decide between the next
  WQE request and ending the turn.

A failed check ends the turn with ``WINDOW`` (position saved; no packet is lost or repeated).
``psn_window`` or ``seg_limit`` 0 disables that check.

WQE loader
----------

Responses are matched to slots by tag and may arrive in any order across slots (each slot has
at most one request outstanding); the beats of one response are contiguous. A hit's control
segment gives opcode, flags, ``nsge``, ``nseg``, length, remote address, key, immediate and
``wr_id``. SGEs are written one per cycle into the slot's 16 entries of the SGE RAM
(``omr_ram_1r1w``, ``SLOTS * 16`` x 80 bits: address, length), zero-length SGEs skipped, while
their lengths are summed. At the SGE holding the slot's message position (``sge_idx``, counted
over non-empty SGEs, and ``msg_off``), the offset inside it is ``msg_off`` minus the lengths
before it; the walk then starts at ``address + offset`` with ``length - offset`` bytes left. The
position is resumed from ``msg_off``, not from the context's 24-bit ``sge_off``, so an SGE may be
longer than 16 MB.

After the last SGE, stage D1 adds (SGE sum, ``length - msg_off``, ``sq_next + nseg``,
``sq_next - sq_done + nseg``, ``length + MTU - 1``) and stage D2 compares and shifts: opcode at
most 4, ``nsge`` at most 16, ``nseg`` equal to ``1 + ceil(max(0, nsge - 2) / 4)`` and to the
beats delivered, SGE sum at least the length (else the WQE is invalid); bytes left fit one MTU;
SQ left after the WQE (``sq_next + nseg != sq_pi``); segment limit; a Read's PSN count
``max(1, ceil(length / MTU))``. These are the first packet's plan inputs, kept per slot.

Responses with ``hit`` 0 are one beat: ``err`` 0 ends the turn with ``RETRY`` (real
``sq_next``), ``err`` 1 (refill SLVERR or DECERR) with ``STOPPED``. An invalid WQE also ends
with ``STOPPED``. For ``STOPPED`` the turn done reports ``sq_next`` equal to the turn's
``sq_pi``, so the scheduler does not serve the QP again until a new doorbell; the position of
packets already sent in the turn is still written back.

A refill error or an invalid WQE is also a QP error report ``qperr`` (``m_qperr_valid``,
``m_qperr_ready``, ``qpn``, ``status[8]``) to the completion unit: status 1 (local length error)
for a well-formed WQE whose SGE sum is short of its length, 8 (local DMA error) for a refill
error or any other failed check (opcode, ``nsge``, ``nseg``). The report is marked pending in
the turn's slot at the WQE loader's result; a slot's turn done waits while its report is
pending (the slot, and so its QPN, stays allocated), and the lowest pending slot moves its
report into an output register, which holds it until ``m_qperr_ready``. No report is lost;
only the turns that stopped on an error wait for the completion unit.

Packet engine
-------------

LOAD takes the slot's position and WQE and plans the first packet of the service from the
loader's values: when tokens and the PSN window allow, it goes straight to EMIT, so a one-packet
WQE takes LOAD and EMIT only. Later packets of a message go through PLAN: ``payload =
min(MTU, remaining)``, first (``msg_off == 0``), last (remaining within the MTU), the opcode
(Write: ONLY/FIRST/MIDDLE/LAST with ``_IMM`` for Write with immediate on the last or only
packet; Send the same with ``SEND_*``; Read one ``READ_REQ``), ``ack_req``, the token and PSN
window checks. When LOAD finds no tokens or a closed window it hands over to PLAN, which ends
the service. EMIT walks the SGEs, one slice per cycle of ``min(bytes left in the SGE, bytes
left in the packet)``; the next SGE comes from the SGE RAM, read ahead at LOAD and at every SGE
change. The packet command is pushed with its last slice (then ``nslices`` is known), or alone
for a packet without payload. The slice FIFO holds 16 slices (the most one packet can have); a
slice is presented on ``m_slice`` only once its command is presented on ``m_pkt`` or taken (a
signed count of the released slices not yet taken, plus the presented command's ``nslices``),
so no slice of a command that a QP notice can still end reaches the TX frame builder, which
takes slices ahead of their command into a FIFO of its own. After the packet: next packet (PLAN), or end of WQE
(``sq_next += nseg``, SSN + 1, position reset) with burst left, SQ not drained and the segment
limit not reached: the slot asks for the next WQE and the engine takes another slot; otherwise
the turn ends.

Word-6 ordering
---------------

Every packet command with ``ack_req`` set is pushed together with the context word 6 it leaves
(``next_psn`` after the packet, and ``sq_next`` and ``ssn`` after it: past its WQE when it is the
WQE's last packet), and with words 7 and 8 when the turn ends with it (Context, above). The
word-6 record (4 entries of turn-end flag, slot, QPN, packet count, tokens and words 7 and 6)
goes to the context port at once, ahead of write-backs and reads, as a posted masked write of
word 6 (or words 6-8); the command is released on ``m_pkt`` only after the
context cache has accepted that write (``omr_seg_out``: a count of writes accepted ahead of
their command lets the command FIFO's head go when it is marked). The ACK for that packet is
processed later by the ACK handling, whose context read is ordered after the write by the
context cache's per-QP order, so it never finds a ``next_psn`` older than the acknowledged
packet, even while the segmenter's turn is still running or the QP is parked on its window.
Commands without ``ack_req`` are not held. A one-packet selective-repeat replay packet (PSN below
``next_psn``) writes no word 6 and is not held.

This cannot deadlock: the context cache accepts posted writes without waiting for the
segmenter; a held command waits only for its own write; the commands and slices behind it wait
only for it and for the TX frame builder.

Replay
------

The requester ACK handling decides replays (sequence NAK, timeout, RNR wait over) and records
each one by stepping ``replay_seq`` (word 15 bits 31:30), then wakes the QP with ``kick``. At
C1 the segmenter compares it with its own copy ``replay_seen`` (word 8 bits 49:48); if they
differ and the QP is ready-to-send:

- packets outstanding (``next_psn != una_psn``), Go-Back-N (word 0 ``retx_mode`` 0): the turn's
  position becomes ``next_psn := una_psn``, ``sq_next := sq_done``, ``ssn := msn_done``,
  ``msg_off := ((una_psn - una_wqe_psn) mod 2^24) x MTU`` (the PSN offset inside the WQE at
  ``sq_done``), and the send-window differences become 0. The turn then runs as any other from
  that position and writes it back at its end, even when it sends nothing (a descriptor
  ``RETRY`` or no tokens), with ``replay_seen := replay_seq``;
- packets outstanding, selective repeat (``retx_mode`` 1), one-packet replay: the same position,
  but the turn's burst is 1 and its packet requests an ACK: it sends the one packet at
  ``una_psn``. At the end only word 8 is written (tokens, ``replay_seen := replay_seq``, the Read
  fence clear: Read fence, below), so words 6 and 7 keep the saved position and the next turn
  goes on from there (the turn ends with ``BURST`` and reports ``sq_done``, or the index after
  that WQE, as ``sq_next``, so the scheduler re-queues the QP while work is posted). If that
  packet is not sent (no tokens, ``RETRY``), nothing is written and the next turn takes the
  replay again;
- packets outstanding, selective repeat, where the responder has discarded the packets after
  ``una_psn`` (the Transport document, "Retransmission"): the replay is a Go-Back-N rewind, as in
  the first case. Decided at C1 when word 15's ``rnr_cnt`` is not 0 (an RNR NAK without progress
  since: the responder discards the packets behind an RNR NAK) or word 8's ``rd_fence`` is set (a
  Read is outstanding behind ``una_psn``: the responder discards an out-of-sequence ``READ_REQ``;
  Read fence, below), both taken from registers of the context response. Otherwise decided by the
  packet engine at LOAD of the replay's WQE (the one at ``sq_done``, the only WQE a one-packet turn
  serves), when it is a Send or a Send with immediate (out of sequence the responder discards every
  Send packet): its first packet is planned as a Go-Back-N packet (burst, ``ack_req`` and word-6
  write as usual) and the slot's selective-repeat mark is cleared (``sr_rewind``), so the rest of
  the turn and its write-back (words 6-8, when packets were sent) are those of Go-Back-N; if no
  packet is sent, nothing is written and the next turn takes the replay again;
- nothing outstanding: only ``replay_seen := replay_seq`` (written back with words 6-8 at the
  end of the turn, which runs as usual).

Until a turn writes ``replay_seen``, the replay is pending: the ACK handling counts no further
timeout of the QP and, at each check of its timer, wakes it with ``kick`` again
(:doc:`ack`, "Timer", "Replay pending"), so every counted timeout gives its own rewind.

The WQE loader finds the SGE and the offset inside it from ``msg_off`` alone (the first
non-empty SGE whose lengths up to and including it exceed ``msg_off``), for a replay as for a
saved position; the SGE index it finds replaces the context's ``sge_idx``. A packet may span
SGEs (the walk then goes on as for any packet). No payload is kept on chip: the WQE is
fetched again through the descriptor cache (a request behind the QP's cached window restarts
the window there and waits for its refill, Descriptor cache document) and the payload is
gathered again by the TX frame builder.

Replay inside a Read WQE: when ``una_psn`` is ``k`` PSNs into a Read (``msg_off = k x MTU``),
the ``READ_REQ`` is sent for the rest of the Read (Packet fields, below; the Transport document,
"RDMA Read, requester"). Not covered: ``una_psn`` of a selective-repeat NAK other than the
oldest unacknowledged PSN (the ACK handling names the packet through ``una_psn``).

Read fence
----------

A turn ends after the ``READ_REQ`` of a Read WQE (the Transport document, "RDMA Read, requester",
Read fence): with ``DRAINED`` when the SQ holds nothing after the Read, else ``WINDOW`` (``BURST``
when the burst is used up), and the turn-end write of word 8 sets ``rd_fence`` (bit 50); a turn that
ends otherwise after sending packets clears it. At C1, after the replay step, a QP with ``rd_fence``
set whose ``sq_done`` differs from the turn's ``sq_next`` (the Read not yet released: nothing is
sent after a Read, so its release makes them equal) ends the turn at once with ``WINDOW``, writing
nothing; the scheduler parks it until the ACK handling's wake, which the Read's release sends. A
replay sets the turn's ``sq_next := sq_done``, so it passes the check. A Go-Back-N replay (a rewind
in either mode) then clears the fence: it rewinds to or before the Read (the newest outstanding WQE)
and sends it again, which sets the fence again. A selective-repeat replay with ``rd_fence`` set is
such a rewind (Replay, above), never a one-packet replay: the responder discarded the Read's
``READ_REQ`` if it came after the lost packet, and a one-packet replay would leave it to the
retransmit timer. So the position table's fence bit is cleared at C1 and set only by a Read's
request, and at most one Read is outstanding per QP.

Timer arm
---------

At turn done, a turn that sent packets also pushes ``(qpn, timeout code)`` into a 2-entry arm
FIFO to ``m_tmr_arm``; a turn done is taken only with room in it. The retransmit timer wheel
arms a disarmed QP and leaves an armed one alone (:doc:`retx`).

QP notice
---------

Firmware creates a QP again by writing word 0 with the reset state, then the whole line, then
word 0 ready-to-send (Data structures document, QP context); a turn of the QP's earlier life
still in a slot would otherwise write words 6 to 8 from its start read over the new line, send
its remaining packets and arm the timer. The segmenter observes the QP notice (Architecture
document, "QP notice"): a notice whose ``state`` is reset or init (the QP's life ended), taken in
cycle ``T``, is registered (``omr_qp_notice``) and *served* in ``T + 1``; a ready-to-send notice
ends nothing, and neither does an error-state notice (the turns of a QP that firmware moves to the
error state go on as before: the next turn finds the error state and stops with its ``WR_FLUSH``
report).

- Slots: in ``T + 1`` the notice's QPN is compared with the QPN of every allocated slot (flops,
  ``SLOTS`` compares); a match *ends* the slot's turn (a per-slot bit, kept until the slot is
  allocated again). Every step that would start a transfer on an output checks the bits and
  the match of the cycle, so nothing of an ended turn starts from ``T + 2`` on (on ``m_pkt`` and
  ``m_tmr_arm``, presented from FIFO heads, from ``T + 1``). A slot allocated in ``T + 1`` or
  later is not compared: the register file raises the notice after the context cache accepted
  the write, so that turn's read returns the written state and the turn ends ``STOPPED`` at C1
  as any turn of a QP that is not ready-to-send.
- An ended turn, by where it is: a context read not yet issued or in flight is issued and
  answered (the slot, its tag, stays allocated, so the response has its owner), and C1 takes
  the turn as not ready-to-send whatever the line says: ``STOPPED``, no replay, no ``WR_FLUSH``
  report. A WQE request waiting for the port is withdrawn. A WQE request already in the output
  register (``valid`` raised) completes its handshake; the slot then waits for the response
  (the descriptor cache answers every request: a waiting one when its refill lands or fails),
  takes its beats into its own part of the SGE RAM and retires instead of being served, with
  no QP error report for a failed check or a refill error. A loaded WQE waiting for the engine
  is not served. In the engine, the packet being emitted is finished (its first slices are in
  the slice FIFO already) and pushed ended, LOAD hands over to PLAN and PLAN ends the service;
  an end of WQE with burst left asks for no next WQE. At retire nothing is written back
  (``ret_end``), so the turn-end write of words 6 to 8 goes nowhere. A pending QP error report
  is dropped.
- Turn done: ``reason`` ``RETRY``, ``sq_next`` the turn's ``sq_pi`` and ``more`` 0 (the
  scheduler's rule for it, Architecture document, "Turn done": queued again at the tail of its
  class, so its next turn reads the context afresh: the reset state ends it ``STOPPED``, the new
  life's line serves the new life's doorbell), ``class`` as read at C1, ``pkts`` the packets the engine pushed in the turn (ended ones
  included); no timer arm. The slot is freed as at any turn done.
- Output FIFOs (``omr_seg_end_fifo``, flops): each entry has an ended bit; a served notice
  compares its QPN with every entry's QPN field (the records carry it: no copy) and with the
  entry pushed in that cycle, and the engine's pushes of an ended turn enter ended. The head
  of the command or arm FIFO that was presented in ``T`` and not taken is not ended: a transfer
  begun completes, and the TX frame builder and the retransmit timer wheel end their own copies
  (their documents); a head not presented in ``T`` is not presented in ``T + 1`` either (its QPN
  is compared with the notice register directly, as the word-6 head's is). An ended command is
  never presented; at the head it waits for its word-6 write, if it is held, like a presented
  one (so writes and held commands stay matched in order), then drops its slices from the
  slice FIFO once every released slice has been taken (its slices come next there, and none
  was released), then leaves. An ended word-6 write is not offered to the context port (nor in
  the notice's own cycle: the head's QPN is compared directly), and leaves unwritten at the
  head while no earlier write waits in the context port's request register, so that it counts
  for its command's release after the writes before it; write-backs and reads wait while any
  word-6 write is queued, ended or not, so a QP's turn-end write still follows its word-6
  writes. An ended arm leaves unsent.
- Record: the ended turn is counted by event 5 at its turn done (a turn stopped by the QP's
  state); the commands, writes and arms it drops have no event or drop record of their own.

Hazards of the rule:

- A transfer begun before the notice was served completes: a command on ``m_pkt``, an arm at
  ``m_tmr_arm``, a QP error report in its output register, and a context write (word 6, or
  words 6 to 8) in the request register. Such a write waits at the context port only for its
  grant and a reorder-buffer credit; firmware's next command of the QP (the whole-line write)
  comes only after this notice was taken and firmware then wrote the staging window and the
  command register (:doc:`regs`, QP command engine), so the write lands after the
  reset write and before the whole line, which rewrites words 6 to 8. Only a context port held
  that long (all reorder-buffer credits in use) would let it land after the whole line; not
  reached by a test.
- The descriptor cache cannot be asked to forget a request: the slot waits for the response,
  for as long as the refill takes. A request waiting in the descriptor cache when the reset
  notice comes makes the descriptor cache keep the QP's window (:doc:`desc`, QP
  notice); a later notice of the creation (the whole-line write, the ready-to-send write)
  drops it only if no request of the QP waits then. A refill slower than firmware's two further
  commands leaves the earlier life's window to the new life (the descriptor cache's rule; not
  reached by a test).
- The ended turn reports ``RETRY``, not ``STOPPED``: the scheduler's rule for ``STOPPED`` makes
  the QP idle and drops a doorbell taken during the turn (:doc:`sched`, "Rules per event"), and
  the ended turn's turn done waits for its context and WQE responses (each up to a memory
  latency), so a doorbell of the new life taken before it would be lost. ``RETRY`` costs one
  more turn (a context read) per ended turn.
- A slice is presented only once its command is presented or taken, so the slice FIFO (16
  entries) holds the slices of every queued command (up to 4) and of the packet being emitted
  until the TX frame builder takes those commands: a packet of many slices behind queued ones
  can wait for slice room (throughput in What was run, below).

Packet fields
-------------

- ``psn``: next PSN from context word 6, +1 per packet, 24-bit wrap. A Read request takes
  ``max(1, ceil((length - msg_off) / MTU))`` PSNs (the response packets' PSNs).
- ``raddr``: Write: WQE remote address + message offset of the packet; Send: message offset;
  Read: WQE remote address + ``msg_off`` (0 except in a replay inside the Read). ``rkey``: WQE
  key (0 for Send). ``msg_len``: WQE length; for a Read, length - ``msg_off``.
- ``msn``: SSN from context word 6 (the sequence of the message, starting at the value firmware
  wrote, +1 per message). ``imm``: on the last packet of a ``_IMM`` opcode, 0 otherwise.
- ``solicited``: WQE flag bit 1 on the last packet.
- ``payload_len``: ``min(MTU, remaining)``; MTU = ``128 << code`` from context word 0, clamped to
  256 .. ``MAX_MTU``. First and middle packets carry one MTU.
- ``ack_req``: on the last packet of a message and when ``cfg_ack_req_interval`` is N > 0 on
  every Nth packet of the QP counted since the last ack request (the count is kept in context
  word 8 bits 63:56, written by the segmenter); and on a one-packet selective-repeat replay
  packet.
- Destination bundle from context words 0-2; ``sport`` is the context's, or ``0xC000 | QPN``
  when it is 0.
- A zero-length Write is one ``WRITE_ONLY`` with ``payload_len`` 0 and ``nslices`` 0.

Turns
-----

A turn sends at most ``burst`` packets (context word 0, 0 = 256) and ends with one reason
(``OMR_TURN_*``):

=========== ==================================================================================
Reason      When
=========== ==================================================================================
0 BURST     the burst is used up (also in mid-message: the position is saved in words 6-7 and
            the next turn continues it)
1 DRAINED   ``sq_next`` reached the turn's ``sq_pi`` (after a WQE, or at turn start)
2 TOKENS    no rate-limiter tokens before a packet (the QP is re-queued and asks again)
3 RETRY     the descriptor cache answered ``hit`` 0 without ``err``; ``sq_next`` is the real one
4 WINDOW    the PSN window or the segment limit is reached (before a packet, before a WQE, or
            at turn start), or the Read fence (after a Read's request with more posted, or at
            turn start); the scheduler parks the QP until the ACK handling's wake
5 STOPPED   not ready-to-send, invalid WQE (opcode above 4, ``nsge`` above 16, ``nseg`` not
            matching ``nsge`` or the segments delivered, SGE lengths not covering the length),
            or a refill error (``err``), or a QP notice ended the turn (QP notice, above);
            ``sq_next`` reported equal to the turn's ``sq_pi``
=========== ==================================================================================

When two apply before a packet, WINDOW is reported over TOKENS (the window's wake will come; a
QP without tokens asks again); after a packet BURST is reported over DRAINED and WINDOW.
``pkts`` counts the packets of the turn. For reason 5 the error state and the flush are not
built yet; firmware rings again after moving the QP to ready-to-send.

Rate limiter
------------

Word 5 gives ``rate`` (bytes per tick, 0 = unlimited) and ``bucket`` (64-byte units), word 8
``tokens`` (signed bytes) and ``token_time``. At the start of a turn ``omr_seg_rate_refill``
computes ``min(tokens + (now - token_time) * rate, 64 * bucket)`` in four stages (16-bit
subtract; two 16 x 8 partial products and ``64 * bucket - tokens``; the partial products added;
``tokens + gain`` and ``gain > room`` in parallel, then the clamp) and ``token_time = now``;
ticks are a 16-bit count of ``cfg_rate_tick`` periods, so an idle time of 65,536 ticks or more
counts modulo 2^16. A packet may start while tokens are above zero and takes its frame's wire
bytes: payload plus headers (74 bytes, 78 with the 802.1Q tag) plus the 4-byte CRC trailer,
so tokens can go below zero by up to one frame. A QP without tokens ends its turn with
``TOKENS`` and is re-queued at the tail of its class.

Latency and throughput
----------------------

With a descriptor hit: ``s_sched`` to ``m_ctx_req_valid`` 1 cycle; context response to
``m_wqe_req_valid`` 2 cycles; WQE response to the packet command push 6 cycles for a one-SGE
WQE (loader beat 1, D1, D2, flag, engine arbiter and LOAD, EMIT) and ``m_pkt_valid`` one cycle
later. The engine needs 2 cycles for a one-packet WQE of one slice and ``1 + slices`` cycles
per later packet of a longer message. With one QP alone a turn of one-packet WQEs costs the
next WQE's round trip through the descriptor cache per WQE.

Measured (enclosure-100g, MAC always ready): ``top/tput_64b_256qp_enc``, 256 QPs with 8 64-byte
Writes each, 4.14 cycles per packet against the target of at most 5; ``top/tput_64b_db_enc``, one
Write per QP on 256 QPs with the doorbells written back to back while the block sends, 4.76
(seed 1; 4.69 to 4.79 on seeds 2 to 6), against the same target. That case takes, per packet,
2.77 one-beat DMA reads (its descriptor refill, started by the doorbell's hint, 0.95; its payload
gather 0.98; the ACK handling's WQE re-read 0.84) and 4.44 context requests (the register file's
``sq_pi`` write, the segmenter's turn read and the word-6 write that carries the turn's end, the
ACK handling's read and write; no class lookup, as the scheduler's class cache holds every QP's
class after its warm-up turn); the DMA engine's AR queue issues one burst per cycle (DMA engine
document, "Latency and throughput"), and the sending instance's context cache, busy in 96 % of
the cycles, is the bound (measured on a build with a private probe of the DMA read clients and
the context cache's client ports, outside the repository). The segmenter alone does the same
case at 2.00 to 2.38 cycles per packet (smoke run above).

Counter events
--------------

=== ===========================================================================
Bit Event
=== ===========================================================================
0   packet command accepted by the TX frame builder
1   word-6 write accepted by the context cache
2   turn done accepted by the scheduler
3   turn ended for lack of rate-limiter tokens
4   descriptor cache answered ``hit`` 0 without ``err`` (turn ends with RETRY)
5   turn stopped by the QP's state: not ready-to-send at turn start, or ended by a QP
    notice (counted the cycle after its turn done is taken)
6   invalid or unsupported WQE, or a refill error (turn ends with STOPPED)
7   burst ended in mid-message (message carried to a later turn)
=== ===========================================================================

Checks
------

Bound checkers (``dv/assertions``): ``omr_segmenter_chk`` (handshake rules on every stream,
packet command shape: payload within ``MAX_MTU`` and the message, slices exactly when there is
payload, valid opcode, no zero-length slice; turn reasons 0 to 5; a WQE response with ``hit`` 0
is one beat and ``err`` comes only without ``hit``; no overflow of the output FIFOs; context and
WQE responses only for allocated slots and tags below ``SLOTS``), ``omr_seg_engine_chk`` (slices
of each packet adding up to its payload with ``last`` on the final one and ``nslices`` their
count; a word-6 write pushed only with a command marked to hold, that is one with ``ack_req``)
and ``omr_seg_out_chk`` (a held command accepted only after its word-6 write was accepted or
dropped, the release count within 4, writes never ahead of held commands, a write dropped only
while no earlier one waits in the context port; slices taken never ahead of the commands taken
and presented, an ended command never presented and dropping its slices only once every
released slice was taken); ``omr_segmenter_chk`` also checks the timer arm's handshake and the
QP notice rule from the ports: from the cycle after a notice of the reset or init state is
served, no context write, WQE request, packet command, timer arm or QP error report of its QP
starts until the QP is handed out again, and a turn done of it that starts then is ``STOPPED``
with ``more`` 0 (the latest such notice is followed). The arbiters' one-hot grants are checked by ``omr_arb_rr_chk``.

What was run
------------

The QP notice ending (this round): ``make lint`` and ``make elab`` clean on both configurations,
with the notice rule checked at the ports by ``omr_segmenter_chk`` in every top-level run below.
These runs were made while the notice register ended the work at every state other than
ready-to-send (the error state included); the rule of the reset or init state only was run in
the cases listed at the end of this paragraph.
At enclosure-100g ``write_basic``, ``write_random``, ``write_imm_multiseg``, ``write_dup_reorder``,
``write_loss``, ``retx_random``, ``read_recreate_race``, ``resp_recreate_wb`` and
``tput_64b_256qp`` (4.14 cycles per packet against at most 5, with the slices released only with
their command) pass. At boot-25g the 40 runs of ``write_*``, ``retx_*``, ``sched_*`` and of the
re-creation tests (``park_recreate_*``, ``read_recreate_*``, ``resp_recreate_*``,
``ack_recreate_flush``): 37 pass (``sched_drr`` with shares 0.1082 / 0.1999 / 0.2983 / 0.3936
against quanta 1:2:3:4), and ``retx_recreate``, ``resp_recreate_serr`` and ``ack_recreate_flush``
fail as listed known failures (the retransmit timer wheel, the responder, the ACK handling). ``seg_recreate`` and ``seg_recreate_same`` (a
128-packet Write turn of QP 20, the reset write once 16 of its commands had reached the TX frame
builder; new SQ rings, and the same ring; run on a tree with that test added): in both, after the notice the segmenter handed on one more
command of the earlier life (the one presented then) and B sent one frame more than the 16; the
earlier turn's turn done came 28 cycles after the notice with ``STOPPED`` (21 packets pushed, the
ended ones included); words 6 to 8 read back as firmware wrote them; the new life's Write went
out from its initial PSN and completed. That version of the test counted the new life's three
commands as the earlier life's and so failed the run (its control case too). With the rule of
the reset or init state and the test's count mended, at boot-25g ``seg_recreate``,
``seg_recreate_same``, ``seg_recreate_ctrl``, ``write_basic``, ``park_recreate`` (a and b),
``read_recreate_race`` and ``resp_recreate_wb`` pass.

The turn-end words with the last word-6 write (an earlier round): ``make lint-verilator lint-slang``
clean; top-level runs at enclosure-100g ``tput_64b_256qp`` (4.20 cycles per packet, 4.28 before),
``rate_limit`` (4.0012, 5.9950 and 8.0017 bytes per cycle) and ``write_random`` pass,
``tput_64b_db`` (5.70 cycles per packet against at most 5, 6.65 before) and ``lat_doorbell`` (74.5
cycles against 60, unchanged) miss their targets as listed known failures; at boot-25g ``sched_drr``
(shares 0.1062 / 0.2024 / 0.2934 / 0.3981 against quanta 1:2:3:4), ``park_recreate`` (cases a and
b), ``write_basic`` and ``retx_sr`` pass. Yosys census of ``omr_segmenter`` alone (as below:
word-level cells after ``synth -run :fine``, flop bits), before and after: enclosure-100g 1,957 and
5,911 against 1,970 and 6,463; boot-25g 1,493 and 5,669 against 1,506 and 6,217 (the word-6 FIFO's 4
entries grew from 78 to 187 bits at enclosure-100g and from 70 to 178 at boot-25g, the context
port's record register and a 1-bit per-slot flag). The per-slot arrays and the FIFO sit in flops.

The selective-repeat rewind while the Read fence is set (an earlier round): ``make lint-verilator
lint-slang`` clean; top-level runs at boot-25g ``sr_rnr_resend``, ``write_basic``, ``rdsmoke_mix``
and ``read_req_directed`` pass; ``read_fence_sr`` now completes every message with the fence held
(nothing after the first Read left before its responses) but fails the scoreboard's responder check:
the reference model records an out-of-sequence ``READ_REQ`` as received in the selective-repeat
bitmap and so predicts the gap-filling ACK one PSN too far (the responder document discards it). At
enclosure-100g ``tput_sr_loss`` passes (goodput 92.57 % of loss-free, target at least 90 %).
``retx_sr`` at boot-25g passes.

The Read fence kept by a one-packet selective-repeat replay and the selective-repeat rewinds (an
earlier round): ``make lint-verilator lint-slang`` clean, and the segmenter alone elaborates in
Yosys at both configurations' sizes; top-level runs at boot-25g ``retx_gbn``, ``retx_sr``,
``sched_drr`` (shares 0.1089 / 0.1895 / 0.3038 / 0.3978 against quanta 1:2:3:4), ``send_rnr``,
``rate_limit``, ``write_basic``, ``rdsmoke_mix`` and ``read_req_directed`` pass on this tree; at
enclosure-100g ``write_basic``, ``tput_sr_loss`` (goodput 92.57 % of loss-free, target at least 90
%) and ``tput_64b_256qp`` (4.28 cycles per packet) pass on the tree before the one-packet replay for
a Write with immediate and the wake slot's QPN multiplexer, not run again on this tree. By hand,
``tput_64b_256qp`` with one Write per QP (``+wqes=1``) measured 6.59 cycles per packet against at
most 5 (missed; the scheduler's class lookup and the descriptor cache's ``hit`` 0 answers that cost
a second turn are unchanged). No run yet sends a Read behind a selective-repeat replay, or meets an
RNR NAK or a lost packet of a multi-packet Send under selective repeat, so neither mend is exercised
by a test of its own.

An earlier round (replay, word-6 ordering, timer arm, ``sent`` removed): ``make lint`` and
``make elab`` clean on both configurations. A private smoke bench (``/tmp``, not in the
repository; the segmenter alone, 16 QPs, 4 slots, MTU 1,024, a context model applying masked
writes in order and answering reads after 4 cycles, a descriptor model, one QP, the segmenter's
bound checkers on)
posted four Write WQEs of 1 to 6 SGEs (some of zero length, up to about 9 KB) with the first
PSN just below 2^24, ran a turn, then set ``una_psn`` to a random packet's PSN, ``una_wqe_psn``,
``sq_done`` and ``msn_done`` to its WQE's and stepped ``replay_seq``, and ran the replay turn and
one more turn. It checked, on 30 seeds for each policy, without backpressure and with random
backpressure on every output and on the context and descriptor request ports (120 runs, all
passed): Go-Back-N sends
again exactly the packets from that PSN on, with the same PSN, opcode, remote address, payload
length and gather slices (address and length) as the first time, and leaves word 6 as it was;
selective repeat sends exactly that one packet, with ``ack_req``, and leaves words 6 and 7 as they
were; ``replay_seen`` equals ``replay_seq`` afterwards; the third turn sends nothing; at every
packet command with ``ack_req`` the model's word 6 already holds a ``next_psn`` past it; a timer
arm at the end of each turn that sent packets. At the top level replay runs in the
retransmission tests of the merged tree (``top/retx_*``, ``top/tput_sr_loss_enc``; results in the
README). Before the merge, with the ``sent`` records restored by a private shim (a copy of the
tree outside the repository), 24 top-level runs passed:
``write_basic``, ``write_imm``, ``write_random`` at boot-25g, ``write_basic_enc``,
``write_random_enc``, ``write_basic_16sge_boot``, ``write_imm_s1_boot``,
``write_random_long_boot``, the ``write_backpressure`` and ``write_reset`` runs, ``write_loss_boot``,
``write_dup_reorder_boot``, ``rate_limit_boot`` (1.0030, 1.4972, 1.9989 bytes per cycle),
``sched_drr_boot`` and ``regs_check_boot``, with the bound checkers, the timer wheel's included.

Earlier rounds:

Verilator ``--lint-only -Wall`` and slang (``-Werror``) of ``omr_segmenter`` alone with
enclosure-100g and boot-25g parameters and of ``omr_top`` (``make lint``): clean. ``make elab``:
clean. There is no unit testbench for the segmenter. The top-level runs listed in the README
(Writes with 1 to 16 SGEs, Write with immediate, random Writes, backpressure, resets under
traffic, register check, doorbell latency, 64-byte throughput) exercise it end to end with the
scoreboard; they stay within the reset send window, so ``WINDOW`` is not reached there, and
they use rate 0 and Write WQEs only, except ``top/rate_limit_boot`` (Test plan, "Targets"):
three QPs at 1, 1.5 and 2 bytes per core_clk cycle (RATE_TICK 64, bucket 35) beside an unlimited
QP, 4 KB Writes, MAC always ready, measured 1.0037, 1.4967 and 2.0015 bytes per cycle of frame
bytes (within 2 %), the unlimited QP 7.51. Run by hand (seed 2): 0.625, 1.5625 and 2.344 bytes
per cycle measured 0.6259, 1.5619 and 2.3369. ``top/rate_limit_enc`` (RATE_TICK 16): 4, 6 and 8
bytes per cycle measured 3.9988, 5.9974 and 8.0032, the unlimited QP 31.41.

A private smoke bench (kept outside the repository) drove ``omr_segmenter`` alone (16 QPs, 8
slots, all bound checkers on) with a context model answering out of order across QPs, a
descriptor model answering out of order with ``hit`` 0 and ``err`` responses, a scheduler model
and an ACK model moving ``una_psn`` per packet and ``sq_done`` per WQE, with random
backpressure on every output. It checked every packet's PSN, length, remote address and
opcode against the WQEs, slices adding up to each payload, sent-record order, every packet
inside ``psn_window`` and every WQE inside ``seg_limit`` of the ACK state, the turn-done
``sq_next`` for ``STOPPED``, and with a rate set that each QP's wire bytes stay within the
bucket plus the rate over the run plus one frame. It passed with Write WQEs of 0 to 16 SGEs
and up to 20,000 bytes, windows from 1 to 300 PSNs and limits from 1 to 200 segments (and
both off), 0 to 30 % ``hit`` 0 and 5 % ``err`` responses, and rates of 40 and 200 bytes per
tick: 12 runs on seeds 1 to 12. Not run anywhere: Read and Send WQEs, invalid WQEs, VLAN frames
(the 78-byte header charge).

Census (Yosys ``read_slang``, ``proc; flatten; opt; memory -nomap`` for flops and arrays, then
``synth -flatten -run :fine; stat`` for cells), of ``omr_segmenter`` alone, this round and (in
parentheses) the same census of the previous round's files:

=================== ============== ============== ============================================
Configuration       Cells          Flop bits      Arrays (``$mem_v2``)
=================== ============== ============== ============================================
enclosure-100g (16) 1,869 (1,780)  5,958 (5,933)  42, 33,904 bits (39, 34,784): SGE RAM 80 x
                                                  256, per-slot arrays 13,424 bits (14,304)
boot-25g (8)        1,437 (1,348)  5,740 (5,739)  42, 16,888 bits (39, 17,328): SGE RAM 80 x
                                                  128, per-slot arrays 6,648 bits (7,088)
=================== ============== ============== ============================================

Cells are Yosys's word-level cells after ``synth -run :fine``; the per-slot arrays (up to 143 x
16 bits) are flops in the flow, the SGE RAM goes through ``omr_ram_1r1w``. The storage the flow
lays out in flops (flops plus per-slot arrays) went down by 855 bits at enclosure-100g and 439 at
boot-25g (the ``sent`` FIFO of 154-bit records and the per-slot ``wr_id`` gave way to a 70-bit
word-6 FIFO, an 11-bit arm FIFO and 9 bits per slot of replay and timer state), so the
segmenter is not larger than the flow's 135,874 cells at boot-25g. ``make synth`` of the current
unit alone at boot-25g (``syn/synth_units.sh 1 <build>/syn seg``), with the QP notice input and
the ended FIFOs: 130,757 cells, 19,560 flip-flops, 4 macros, 18,218 um\ :sup:`2`; worst setup
slack on core_clk +60.3 ps at the slow corner before placement, from ``u_core/u_engine.eng_slot``
to the output ``evt[3]``; combinational input-to-output paths -696.9 ps (``cfg_psn_window`` to
``evt[3]``, 5 failing endpoints). The same run on the tree before the QP notice input gave
129,957 cells, 19,496 flip-flops, 18,089 um\ :sup:`2`, -35.7 ps (1 failing endpoint, the same
path) and -736.0 ps (5 failing endpoints). Enclosure-100g was not run through the flow.
The per-slot arrays were not moved into ``omr_ram_*`` wrappers: they are read combinationally at
up to four slots per cycle (engine, WQE request, loader, retire), which needs a RAM copy per
read port and a registered read in each path; not done this round.

Defines
-------

``omr_defs.vh`` (replay block): ``OMR_CTX_REPLAY_SEEN_LSB`` (word 8 bits 49:48),
``OMR_CTX_ACKCNT_LSB`` (word 8 bits 63:56, moved from 55:48 to make room for ``replay_seen``),
and the ACK handling's ``OMR_CTX_UNA_WQE_PSN_LSB``, ``OMR_CTX_MSN_DONE_LSB``,
``OMR_CTX_REPLAY_SEQ_LSB`` and ``OMR_REPLAY_SEQ_W`` with the values of the ACK handling's own
block. ``OMR_CTX_SQ_DONE_LSB`` is the ACK handling's (word 9 bits 63:48).

Not built
---------

- The scheduler handing out the SQ index with the QP, so the first WQE request runs in parallel
  with the context read (today the request waits for the context response, which holds
  ``sq_next``).
- Parking on tokens until the token-bucket eligibility time: a QP without tokens ends its turn
  with ``TOKENS`` and is re-queued, so it asks again (polls) until the bucket has refilled.
- The window's ``una_psn`` and ``sq_done`` are read once per turn; an ACK during the turn opens
  the window only for the next turn (the scheduler's wake covers it).
- A status of its own for a WQE failing a check other than the length (reported as 8); the key
  check of local SGE keys (the key unit); fence handling (WQE flag bit 2 is ignored); Read
  responses and their gather (responder side).
