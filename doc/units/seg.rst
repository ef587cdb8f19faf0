WQE parser and segmenter
========================

``rtl/seg/``. Turns a scheduled QP into packet commands and gather slices for the TX frame
builder, sent-WQE records for the requester ACK handling and a turn-done record for the
scheduler.

=========================== ======================================================================
File                        Function
=========================== ======================================================================
``omr_segmenter.v``         slot allocation and phase flags, the turn's QP and producer index,
                            wiring, counter events
``omr_seg_ctx_port.v``      context reads and write-backs, response capture (C1), turn-start
                            decision, per-slot context configuration, rate-limiter tick
``omr_seg_rate_refill.v``   token-bucket refill (4 stages)
``omr_seg_wqe_req.v``       WQE requests to the descriptor cache
``omr_seg_core.v``          WQE loader, SGE RAM, position table, engine arbiter, packet engine
``omr_seg_wqe_loader.v``    WQE parser: WQE fields, SGE RAM writes, checks, walk start,
                            first-packet plan
``omr_seg_pos.v``           per-slot position table
``omr_seg_engine.v``        packet engine: LOAD, PLAN, EMIT
``omr_seg_out.v``           packet-command, slice and sent-record FIFOs with sent-record
                            ordering, turn done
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
``s_sched_*``                     scheduled QP: ``qpn``, ``sq_pi``, ``class``
``m_turn_*``                      turn done: ``qpn``, ``sq_next``, ``pkts[9]``,
                                  ``reason[OMR_TURN_REASON_W]`` (``OMR_TURN_*``)
``m_ctx_req_*``, ``s_ctx_rsp_*``  context cache client (segmenter port), tag = slot
``m_wqe_req_*``                   WQE request, tag = slot
``s_wqe_rsp_*``                   WQE response: ``tag``, ``hit``, ``err``, ``seg``, ``last``
``m_pkt_*``                       packet commands, with the destination bundle
``m_slice_*``                     gather slices: ``addr``, ``len``, ``last``
``m_sent_*``                      sent WQEs: ``qpn``, ``last_psn``, ``wqe_idx``, ``nseg``,
                                  ``wr_id``, ``opcode``, ``signaled``, ``byte_len``
``cfg_rate_tick[15:0]``           core_clk cycles per rate-limiter tick (0 = 256)
``cfg_ack_req_interval[7:0]``     ack request on every Nth packet too (0 = last packets only)
``cfg_psn_window[15:0]``          ``SEND_WINDOW.psn_window``: PSN window (0 = no window)
``cfg_seg_limit[15:0]``           ``SEND_WINDOW.seg_limit``: outstanding SQ segments (0 = no limit)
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
                 |                  -> pkt FIFO (4), slice FIFO (16), sent FIFO (4)
                 |               <- end of WQE with burst left: next WQE request
                 +-- retire: m_ctx_req (write words 6-8) -> m_turn -> slot free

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

Words 0-9 are read at the start of the turn (state, class, MTU code, burst, VLAN, peer address,
SQ base and size, rate and bucket, next PSN, ``sq_next``, SSN, message position, tokens,
``una_psn``, ``sq_done``). Only words 6, 7 and 8 are written back, with ``wmask`` bits 6-8, at
the end of a turn that sent packets; the turn-done record is sent only after the context cache
has accepted that write, so the next turn of the QP (which the scheduler hands out only after
turn done) reads the new position. A turn without packets writes nothing: the token refill is
recomputed from the same stored state next time.

C1 (the cycle after the response) decides the turn start, in this order: not ready-to-send:
``STOPPED``; ``sq_next`` equal to the handed ``sq_pi``: ``DRAINED``; outside the send window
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
with ``STOPPED``. For ``STOPPED`` the turn done reports ``sq_next`` equal to the handed
``sq_pi``, so the scheduler does not serve the QP again until a new doorbell; the position of
packets already sent in the turn is still written back.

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
for a packet without payload; a WQE's sent record is pushed with its last command. The slice
FIFO holds 16 slices (the most one packet can have), so slices queued ahead of their command
never block the TX frame builder. After the packet: next packet (PLAN), or end of WQE
(``sq_next += nseg``, SSN + 1, position reset) with burst left, SQ not drained and the segment
limit not reached: the slot asks for the next WQE and the engine takes another slot; otherwise
the turn ends.

Sent-record ordering
--------------------

The last packet command of a WQE is released on ``m_pkt`` only after that WQE's sent record
has been accepted on ``m_sent`` (``omr_seg_out``): the record leaves the sent FIFO as soon as
it is at the FIFO head, and a count of records accepted ahead of their last command lets the
command FIFO's head go when it is a WQE's last command. While ``m_sent_ready`` is low that
command waits; commands ahead of it and the non-last commands of the same WQE are not held.

This cannot deadlock: ``m_sent`` depends only on the ACK handling's record pool, which ACKs
and NAKs free without waiting for the segmenter; a held command waits only for its own record;
the commands and slices behind it wait only for it and for the TX frame builder, which never
waits for ``m_sent``. Every record in the pool belongs to a WQE whose last command is either
sent or at the head waiting for nothing but the TX frame builder, so the pool's records are
always on their way to being acknowledged. A peer that never acknowledges holds at most its
own window (``seg_limit`` segments, ``psn_window`` PSNs) of records.

Packet fields
-------------

- ``psn``: next PSN from context word 6, +1 per packet, 24-bit wrap. A Read request takes
  ``max(1, ceil(length / MTU))`` PSNs (the response packets' PSNs).
- ``raddr``: Write: WQE remote address + message offset of the packet; Send: message offset;
  Read: WQE remote address. ``rkey``: WQE key (0 for Send). ``msg_len``: WQE length.
- ``msn``: SSN from context word 6 (the sequence of the message, starting at the value firmware
  wrote, +1 per message). ``imm``: on the last packet of a ``_IMM`` opcode, 0 otherwise.
- ``solicited``: WQE flag bit 1 on the last packet.
- ``payload_len``: ``min(MTU, remaining)``; MTU = ``128 << code`` from context word 0, clamped to
  256 .. ``MAX_MTU``. First and middle packets carry one MTU.
- ``ack_req``: on the last packet of a message and when ``cfg_ack_req_interval`` is N > 0 on
  every Nth packet of the QP counted since the last ack request (the count is kept in context
  word 8 bits 567:560, written by the segmenter; see the request below).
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
1 DRAINED   ``sq_next`` reached the handed ``sq_pi`` (after a WQE, or at turn start)
2 TOKENS    no rate-limiter tokens before a packet (the QP is re-queued and asks again)
3 RETRY     the descriptor cache answered ``hit`` 0 without ``err``; ``sq_next`` is the real one
4 WINDOW    the PSN window or the segment limit is reached (before a packet, before a WQE, or
            at turn start); the scheduler parks the QP until the ACK handling's wake
5 STOPPED   not ready-to-send, invalid WQE (opcode above 4, ``nsge`` above 16, ``nseg`` not
            matching ``nsge`` or the segments delivered, SGE lengths not covering the length),
            or a refill error (``err``); ``sq_next`` reported equal to the handed ``sq_pi``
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

Measured (enclosure-100g, ``top/tput_64b_256qp_enc``, MAC always ready): 256 QPs with 8
64-byte Writes each, 3.97 cycles per packet (seed 1; 4.02 with seed 2) against the target of
at most 5; with one Write per QP (``+qps=256 +wqes=1``, run by hand) 5.59, missed: each packet
then takes two turns (the first WQE request after the warm-up misses in the descriptor cache
and ends with ``RETRY``), so the scheduler, whose single per-QP event pipeline takes one
hand-out, turn done or doorbell per cycle, has about 1,280 events for 256 packets (1,425
cycles). The segmenter alone does the same case at 2.00 to 2.38 cycles per packet (smoke run
above).

Counter events
--------------

=== ===========================================================================
Bit Event
=== ===========================================================================
0   packet command accepted by the TX frame builder
1   sent-WQE record accepted
2   turn done accepted by the scheduler
3   turn ended for lack of rate-limiter tokens
4   descriptor cache answered ``hit`` 0 without ``err`` (turn ends with RETRY)
5   QP not in ready-to-send at turn start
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
count; a sent record pushed only with a WQE's last command) and ``omr_seg_out_chk`` (a WQE's last
command accepted only after its record, the release count within 4, records never ahead of last
commands). The arbiters' one-hot grants are checked by ``omr_arb_rr_chk``.

What was run
------------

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
``synth -run :fine; stat`` for cells), of ``omr_segmenter`` alone:

=================== ====== ========= ===========================================================
Configuration       Cells  Flop bits Arrays (``$mem_v2``)
=================== ====== ========= ===========================================================
enclosure-100g (16) 1,734  5,933     39, 34,784 bits: SGE RAM 80 x 256, 38 per-slot arrays
                                     (14,304 bits)
boot-25g (8)        1,302  5,739     39, 17,328 bits: SGE RAM 80 x 128, 38 per-slot arrays
                                     (7,088 bits)
=================== ====== ========= ===========================================================

Cells are Yosys's word-level cells after ``synth -run :fine``; the per-slot arrays (up to 143 x
16 bits) are flops in the flow, the SGE RAM goes through ``omr_ram_1r1w``.

Requests to other files
-----------------------

Context word 8 bits 567:560 (packets since the last ack request, segmenter) are not in
``omr_defs.vh`` yet; the segmenter uses the local constant ``CTX_ACKCNT_LSB = 560``.

Not built
---------

- The scheduler handing out the SQ index with the QP, so the first WQE request runs in parallel
  with the context read (today the request waits for the context response, which holds
  ``sq_next``).
- Parking on tokens until the token-bucket eligibility time: a QP without tokens ends its turn
  with ``TOKENS`` and is re-queued, so it asks again (polls) until the bucket has refilled.
- The window's ``una_psn`` and ``sq_done`` are read once per turn; an ACK during the turn opens
  the window only for the next turn (the scheduler's wake covers it).
- Moving the QP to the error state and flushing its WQEs (invalid WQE, refill error, local
  length error); the key check of local SGE keys (the key unit); fence handling (WQE flag bit 2
  is ignored); Read responses and their gather (responder side).
