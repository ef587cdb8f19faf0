Retransmit timer wheel
======================

``rtl/retx/omr_retx_timer.v``. One timer per QP for the requester's retransmission. The wheel
keeps on chip only what orders the timers in time: an armed bit per QP and the QP's link in a
slot list. The timer's fields (state, kind, round group, RNR exponent) are in QP context word
15, written by the requester ACK handling (:doc:`ack`, "Timer"), and the decisions are the ACK
handling's: a visit of a slot hands every QP linked there to the ACK handling as a *timer check*
(the ``tmr_fire`` stream), and the check job reads the context and decides: a timeout (or an
RNR wait over), a link again for the remaining time, or nothing (the window is empty: the timer
stops). Nothing polls; the segmenter arms, the ACK handling links again. The wheel observes
the QP notice and ends what it holds of a QP's earlier life ("QP notice" below). Uses
``omr_ram_1r1w`` and ``omr_qp_notice`` from ``rtl/common``, and its check FIFO
``omr_retx_fire_fifo`` (``rtl/retx``).

The replay decisions (retry counts, ``replay_seq``, the wake with ``kick``) are the ACK
handling's (:doc:`ack`); the replay itself is the segmenter's (:doc:`seg`, "Replay").

Parameters
----------

================= =====================================================================================
Parameter         Meaning
================= =====================================================================================
``QPN_W``         QP number width, 5 to 14 (``NUM_QP = 2^QPN_W``, at least 32 = two armed words)
``SLOTS``         wheel slots, power of two, 16 to 4,096. ``omr_top`` sets 1,024 at enclosure-100g
                  (the specification's figure) and 64 at boot-25g (chosen: one slot per QP of that
                  configuration, the Configurations document's ``TIMER_SLOTS``)
``FIRE_DEPTH``    check (fire) FIFO entries, 2 to 16 (``omr_top``: 4)
``LINK_K``        longest link ``2^LINK_K`` ticks, 2 to ``log2(SLOTS) - 2`` (``omr_top``: 8 at
                  enclosure-100g, 4 at boot-25g; the ACK handling's ``TMR_LINK_K`` is the same
                  figure); "The longest link" below
``STALE_ENTRIES`` stale table entries, 1 to 8 (``omr_top``: 4); "QP notice" below
================= =====================================================================================

Each is checked at elaboration.

Interfaces
----------

All streams follow the valid/ready rules of the Architecture document, "Streams between units".

================================= ==========================================================================
Ports                             Function
================================= ==========================================================================
``clk``, ``rst``                  core clock, synchronous reset
``cfg_retx_tick[15:0]``           core_clk cycles per wheel tick, from the register ``RETX_TICK`` (reset
                                  value: ``omr_top``'s parameter ``RETX_TICK``); 0 stops the wheel (no tick,
                                  no check); else at least 4 (``OMR_RETX_TICK_MIN``, see "Shortest tick")
``s_tmr_arm_valid``, ``_ready``   arm from the segmenter, at the end of a turn that sent packets
``s_tmr_arm_qpn[QPN_W]``          QP
``s_tmr_arm_code[5]``             timeout code of context word 0 (0: no timer, the arm links nothing);
                                  the link is for ``k = code - 1``
``s_tmr_cmd_valid``, ``_ready``   link command from the requester ACK handling (the result of a check)
``s_tmr_cmd_qpn[QPN_W]``          QP
``s_tmr_cmd_k[5]``                exponent: link for ``2^k`` ticks (0 to 30)
``m_tmr_fire_valid``, ``_ready``  timer check to the requester ACK handling
``m_tmr_fire_qpn[QPN_W]``         QP
``s_qpcfg_valid``, ``_ready``     QP notice (each write of context word 0, from the register file's
                                  ``qpcfg`` stream): ``omr_top`` passes ``qpcfg_valid &&`` the
                                  scheduler's ready, and ANDs this ready with the scheduler's into
                                  ``qpcfg_ready``
``s_qpcfg_qpn[QPN_W]``            QP
``s_qpcfg_state[3]``              state field of the word 0 written (``OMR_QPS_*``)
``now[31:0]``                     tick position (ticks counted since reset, modulo 2^32), for the ACK
                                  handling's round groups
``evt[3:0]``                      counter events (below), registered
``init_done``                     the slot heads and the armed bits are cleared; until then
                                  ``s_tmr_arm_ready`` and ``s_tmr_cmd_ready`` are low
================================= ==========================================================================

``s_tmr_arm_ready`` and ``s_tmr_cmd_ready`` are grants of the issue arbiter (below) and depend
on their valid; neither waits for a QP's state or for the fire FIFO. ``m_tmr_fire_*`` comes
from the fire FIFO's registers and the notice register (a check of the QP of the notice served
in that cycle is not presented, "QP notice" below). ``s_qpcfg_ready`` is a register and does
not depend on ``s_qpcfg_valid``; it is low during the init walk. ``omr_top`` gives every other
observer of the notice ``qpcfg_valid && qpcfg_ready``; the register file keeps ``QP_CMD`` busy
until the notice is taken (Registers, ``QP_CMD``), so firmware's next command comes after the
wheel took the notice.

Codes
-----

The wheel holds every timeout as a power of two of ticks, ``T = 2^k`` ticks:

============================ ====================================== ==============================
Code                         ``k`` (timeout ``T = 2^k`` ticks)      At the default tick (2.56 us)
============================ ====================================== ==============================
timeout code 0               no timer: an arm links nothing, a
                             check stops the timer
timeout code ``c``, 1 to 31  ``c - 1``: 1 to 2^30 ticks             2.56 us to 2.7 x 10^6 s
RNR code ``c``, 0 to 31      ``2 + (c >> 2)``: 4 to 512 ticks       10.24 us to 1.31 ms
============================ ====================================== ==============================

The RNR table follows the transport's RNR timer (10 us x 2^(code/4)) in steps of four codes,
each rounded down to a power of two of ticks, at the default tick. The longest timeout is
what the fields hold: ``k`` at most 30 (the round group is bits ``k+1:k`` of the 32-bit tick
position), 2^30 ticks; the RNR exponent is kept as the code's bits 4:2 (3 bits in word 15),
so RNR waits are 4 to 512 ticks. The tick is the register ``RETX_TICK`` (Registers), so a test
or firmware can shorten every timeout at once; its reset value is ``omr_top``'s parameter
``RETX_TICK`` (default 1,024 cycles, 2.56 us at 400 MHz).

Armed bit and links
-------------------

Each QP has an armed bit: set while the QP is linked into a slot list, at most one at a time.

- Arm (segmenter, code != 0) or link command (ACK handling): a QP that is not armed is armed and
  linked into slot ``t + 2^min(k, LINK_K) + 1`` (mod ``SLOTS``), where ``t`` is the slot of the
  tick position (the count of ticks taken, which the visits follow; see pending ticks below).
  The entry is pushed at the head of the slot list. For an armed QP both are dropped (``evt``
  bit 1): the QP is already linked, and its check comes.
- Visit: the visited slot's list is taken whole and walked; each entry is unarmed and handed
  to the ACK handling as a check (into the fire FIFO). The wheel keeps nothing of it: the QP is
  linked again only by the check's link command or by the next arm.

A check is not yet a timeout: the ACK handling decides from word 15 (:doc:`ack`, "Timer"):

- the window is empty (``una_psn`` = ``next_psn``), the QP is in error or has no timer: no
  link; the timer state becomes idle. The ``next_psn`` is that of a context read the ACK
  handling issues after it took the check (:doc:`ack`, "Timer", "A check's context read"), so
  the stop never loses packets the segmenter has handed out: an arm the wheel dropped because
  the QP was linked came before the visit, after the segmenter's write of words 6 to 8 for those
  packets, which the read then sees; packets of a turn still running at the read are followed
  by that turn's arm, which comes after the visit and links the QP (not armed then);
- the timer was touched (an ACK advanced the window, a replay, an RNR NAK) since the last check:
  the lazy re-arm: linked again for the full time ``2^k`` from the check;
- a timer with ``k <= LINK_K``, linked for its full time: due;
- a longer timer: due when its age (bits ``k+1:k`` of ``now`` less the round group stamped when
  it started, modulo 4) is 2 or 3, else linked again (for ``2^LINK_K`` ticks);
- due: a timeout (kind 0: the retry decisions) or the end of an RNR wait (kind 1), then linked
  again for the full timeout unless the retry limit was passed. A timeout found while the
  segmenter has not yet taken the last replay (``replay_seen`` in word 8 differs from
  ``replay_seq``) is not counted: the QP is woken with ``kick`` again and linked for the full
  timeout, so the wait for the segmenter ends at its turn or is woken again by the next check.

QP notice
---------

A QP created again shares nothing with its earlier life (Data structures, QP context): a link
made in the earlier life must not check the new one. The wheel observes the QP notice
(Architecture, "QP notice") through ``omr_qp_notice``: a notice whose state is reset
or init is registered and served the cycle after it is taken; a ready-to-send notice (a
class change, or the last step of a creation) or an error one ends nothing. A served notice
takes stage S0 in
its serving cycle (before a visit, a walk step, an arm or a link command), reads the QP's armed
word like every operation, and ends in S1:

- *A link of the earlier life.* A QP that is armed is linked in one slot list, and a list can
  only be taken whole by its visit (no per-QP record of the slot, no unlinking): the notice puts
  the QPN into the *stale table* (``STALE_ENTRIES`` entries of flops: QPN, a pending-link bit
  and its ``k``). The QP stays armed. The walk step that reaches a QPN of the table frees the
  entry and pushes no check. A notice for a QP that is not armed adds nothing; a notice for a
  QP already in the table adds nothing and clears its pending link (an arm or link taken between
  the two notices is work of a life that the second notice ends as well).
- *An arm or link of the new life taken meanwhile.* An arm (code not 0) or a link command for a
  QPN of the table is not dropped: it records its ``k`` as the entry's pending link (the latest
  wins). The walk step that frees the entry then links the QP again, armed, for
  ``2^min(k, LINK_K) + 1`` slots from the tick position, through the slot-head path a link
  uses (S2 reads the head, S3 writes the next pointer and the head); without a pending link it
  unarms the QP, and the QP's next arm links it. A pending link is not counted as a drop: it is
  applied at the visit. Only ``k`` is kept, which sets when the check comes; the check's
  decision is taken from word 15 as for every check (:doc:`ack`, "Timer").
- *Checks in the fire FIFO.* Each entry of the fire FIFO has an ended bit beside its QPN. The
  served notice ends every held check of its QPN; a check pushed while the notice is in S0 or S1
  (its walk step was ahead of the notice, which then found the QP not armed) is pushed ended. An
  ended check is popped at the head without being presented to the ACK handling. A check that
  was presented (``m_tmr_fire_valid`` high) is never withdrawn: the notice ready is low unless
  the fire FIFO is empty, so no check is presented in the cycle a notice is taken, and in the
  serving cycle a head of the notice's QPN (pushed in the cycle before) is not presented.
- *An arm or link command of the earlier life presented at the input.* The segmenter's last
  turn of the earlier life may have raised its arm before it served the notice (a transfer once
  begun completes, Architecture, "QP notice"), and likewise the ACK handling's link command.
  Taken before the notice (in S0 in an earlier cycle, so in S1 before it), it is applied as
  any other: it links the QP or is dropped for an armed QP, and the notice then finds the QP armed
  and puts it into the stale table. Presented, not taken, in the notice's serving cycle (when
  the notice has S0, so nothing is taken) with the notice's QPN: the wheel remembers that the
  transfer presented belongs to the earlier life (one bit per input, kept until the transfer is
  taken, its payload stable by the handshake rules) and ends it when taken: it links nothing
  and records no pending link. An arm or link presented only after the serving cycle comes
  from a unit that served the notice itself, so it is of the new life (the segmenter and the
  ACK handling end their own work of the QP).
- *A check already taken by the ACK handling* is the ACK handling's to end (:doc:`ack`).

Recorded: ``evt`` bit 1 pulses for an arm or link ended by a notice and for a walk step of a
stale QP (its check ended), as for a dropped link. A check ended in the fire FIFO is not
counted (at most ``FIRE_DEPTH`` per notice; the wheel has no other drop event).

The notice ready (``s_qpcfg_ready``, a register) is high when a notice taken now finds a free
stale entry in its S1 (one notice is in flight at a time: the ready is low from a notice's take
to its S1; firmware's notices come one per ``QP_CMD`` command, far apart) and the fire FIFO is
empty. While a notice waits with a free entry, walk steps hold (from the cycle after it is first
presented), so the fire FIFO drains as the ACK handling takes its at most ``FIRE_DEPTH`` + 2
checks (two walk steps may be in flight). A full stale table holds the notice, and so
firmware's ``QP_CMD`` busy and every further register write, until a walk step frees an
entry:

- wheel running: the stale QPs were linked at most ``2^LINK_K + 1`` slots past the tick
  position of their link, so the first of them is visited within ``2^LINK_K + 1`` ticks of the
  notice that filled the table (257 ticks, 658 us at enclosure-100g at the default tick; 17
  ticks at boot-25g) when the wheel keeps up with its ticks, plus the pending ticks
  (``min(255, SLOTS / 2 - 2)`` at most) when it has fallen behind, plus the walk of that slot
  (2 cycles per entry before it);
- wheel stopped (``RETX_TICK`` 0): no tick comes, and firmware could not write ``RETX_TICK``
  while the notice holds its writes, so the wheel frees an entry by itself: when the wheel is
  stopped, has no pending tick and no walk running, and a notice waits for a stale entry, it
  runs a *sweep round*: ``SLOTS`` visits of the slots in order, back to back, starting after
  the last one visited, each of which takes the list whole and walks it; a walk step of a QP
  not in the table links it again into the same slot (armed, no check), one of a stale QP
  frees its entry as above. The round ends with ``cur`` where it started and every list as it
  was less the stale entries, so no timer is moved; it takes at most ``4 x SLOTS`` cycles plus
  2 per armed QP (36,864 cycles at enclosure-100g, 384 at boot-25g). Ticks that come during a
  round (``RETX_TICK`` written non-zero meanwhile) are counted as pending and visited after it.

The hold cannot close a cycle: what frees an entry is a visit and its walk, which need the
tick divider or the sweep round (nothing outside the wheel), stage S0 (the notice in flight is
the only operation ahead of them) and room in the fire FIFO, which the ACK handling takes
without waiting for a QP notice or a register write (:doc:`ack`, "Waits between units"); the
notice holds only the register file's further writes. The notice waiting for the fire FIFO to
empty likewise needs only the ACK handling to take checks, and holds no walk step while the
table is full.

When it fires
-------------

With ``T = 2^k`` ticks, counted from the tick position when the timer was started (the arm, or
the check that applied a touch), and the wheel keeping up with its ticks:

- ``k <= LINK_K``: the check comes on the visit of the slot ``2^k + 1`` past the tick
  position, between ``T`` and ``T + 1`` ticks, and the timeout is decided there.
- ``k > LINK_K``: checks come every ``2^LINK_K + 1`` ticks at most; the timeout is decided at
  the first check with an age of 2 or more units of ``T``: between ``T`` and ``2T + 2^LINK_K +
  1`` ticks after the stamp (the stamp rounds the start down to a multiple of ``T``, so at least
  ``T`` ticks have passed when the age reaches 2; the age stays at 2 or 3 for ``2T`` ticks,
  longer than the link, so no check misses it).

Re-arm is lazy: an ACK that advances the window only writes the state *touched* into word 15
(no command to the wheel); the check that finds it links the QP for a full ``T`` from there. A
QP whose timer was last touched at tick ``a`` is therefore timed out no earlier than ``a + T``
and no later than ``a + T' + 1 + T + 1`` ticks for one-round timeouts, ``T'`` the time it was
linked with (``T`` except after an RNR wait), and within ``a + 2^LINK_K + 1 + 2T + 2^LINK_K + 1``
for longer.

A QP created again while its earlier life's link is in a slot list: its first arm (or an RNR
link command) is recorded in the stale table and applied at the visit of the earlier link, at
most ``2^LINK_K + 1`` ticks later (with the wheel keeping up), so the new life's first check
comes ``2^min(k, LINK_K) + 1`` slots after that visit: its first timeout is later than from the
arm by up to ``2^LINK_K + 1`` ticks, never earlier. An arm taken after that visit links the QP
as usual.

A link made by an arm of the segmenter while a check of the QP is at the ACK handling (the QP is
not armed then) makes the check's link command a drop: the QP times out from the arm instead,
which is up to the check's latency (tens of cycles) earlier than from the check's decision;
with ticks of hundreds of cycles or more, never earlier than the ``T`` ticks counted from the
decision less one tick.

When the walk falls behind its ticks (a full fire FIFO, or more entries in a slot than a tick
walks), ticks are counted as pending and slots are visited back to back until the count is used
up. The cap on pending ticks is ``min(255, SLOTS / 2 - 2)`` (the 8-bit count, and half a round
less two slots): 255 at enclosure-100g (1,024 slots), 30 at boot-25g (64 slots), 6 with 16 slots. Links are made
from the tick position, not from the last visit, so checks then come late, never early; the
cap keeps every one-round link within the visits still to come. A tick beyond the cap is lost
(``evt`` bit 2) and makes timeouts later still.

The wheel registers ``cfg_retx_tick`` (a change applies one cycle later; no path runs from it
to an output). A tick ends when the cycle count within it reaches ``cfg_retx_tick - 1`` or more,
so a tick changed to a value below the running count ends at once (the next tick is then a full
one of the new length); a raised tick takes effect within the tick running.

Shortest tick
-------------

A visit takes 4 cycles from its issue to the next visit's issue for an empty slot (S0 to S3), and
2 cycles more for each entry of the slot's list (one walk step every second cycle), or longer
while the fire FIFO is full. The shortest tick is therefore 4 cycles: below it (2 or 3 cycles)
the visits fall behind the ticks at every tick, the pending count reaches its cap and ticks are
lost all the time. At 4 cycles only an empty wheel keeps up; a tick of ``4 + 2n`` cycles keeps up
with ``n`` entries walked per slot on average, and any shorter one makes the wheel fall behind
(late checks, then lost ticks) under that load. ``omr_top`` checks its parameter ``RETX_TICK``
at elaboration (0, or 4 to 65,535); the register and the wheel's ``cfg_retx_tick`` input are not
checked (a value of 1 to 3 loses ticks as said, it does not hang the wheel). Every linked QP
costs one check (a job of the ACK handling and a context read and write) per ``T`` ticks, or per
round for longer timeouts; at the default tick that is far below the ACK rate.

Pipeline
--------

One operation per cycle enters stage S0, chosen in this order: the init walk, a served QP
notice, a slot visit (a tick is pending and the previous walk is done; or a visit of a sweep
round, "QP notice" above), a walk step (the next entry's QPN is in its register, the fire FIFO
has room for every walk step in flight, and no notice waits with a free stale entry), then a
link command or an arm (round-robin between the two streams).

====== ==============================================================================================
Stage  Work
====== ==============================================================================================
S0     read the armed word (``omr_ram_1r1w``, 16 QPs' armed bits per word); a walk step also reads
       the entry's next pointer (``omr_ram_1r1w``, ``NUM_QP`` x ``QPN_W``); a served notice
       ends the fire FIFO's checks of its QPN
S1     armed word from the RAM, forwarded from the operations in S2 and S3 (the RAM returns the old
       word when read and written in one cycle); a link of a QP not armed sets its bit, a walk
       step clears it; the stale table is compared with the QPN (flops) and applied: a notice
       fills an entry, a link of a stale QP records its pending link, a walk step of one frees it
       and sets the bit again for a pending link, a sweep's walk step keeps the bit; the new word
       and the target slot (``2^min(k, LINK_K) + 1`` past the tick position, the visited slot for
       a sweep's walk step) are registered. A walk step registers the next pointer (end of list: the entry
       points to itself); the next walk step issues the cycle after, so no RAM output addresses
       a RAM in the same cycle and a walk takes 2 cycles per entry
S2     write the armed word; read the slot head (``omr_ram_1r1w``, ``SLOTS`` x ``1 + QPN_W``)
       for a link, a link again of a walk step or a visit; push a check into the fire FIFO
       (``omr_retx_fire_fifo``: ``FIRE_DEPTH`` QPNs and ended bits in flops), ended when a notice
       of its QPN is in S0 or S1
S3     slot head from the RAM, forwarded from the slot written in the cycle before; a link writes
       the entry's next pointer (the old head, or itself into an empty slot) and the slot head;
       a visit takes the list (its head into the walk register) and writes the slot empty
====== ==============================================================================================

Latency: a link accepted in cycle 0 is in the armed RAM at the end of cycle 2 (later operations
see it through forwarding from cycle 1). A notice taken in cycle 0 is served (S0) in cycle 1
and applied to the stale table in cycle 2; its ready is low from cycle 1 to cycle 3. A tick to the first check of its slot: visit S0 to S3
(4 cycles), walk step S0 to S2 (3 cycles), fire FIFO (1 cycle): 8 cycles. Links and arms take
one cycle each when no walk runs, every second cycle during a walk.

A full fire FIFO holds only the walk (and so the visits); links and arms keep being applied. A
served notice delays a visit or a walk step by its one cycle in S0.

The longest link
----------------

``LINK_K`` (parameter, 2 to ``log2(SLOTS) - 2``; ``omr_top``: 8 at enclosure-100g, 4 at
boot-25g): a timer of ``2^k`` ticks with ``k > LINK_K`` is linked for ``2^LINK_K`` ticks and
checked at that interval, and timed by its round group (the ACK handling's ``TMR_LINK_K`` is the
same figure). It bounds how late a touch takes effect: an RNR wait, or a re-arm after an ACK,
starts at most ``2^LINK_K + 1`` ticks after the ACK handling wrote it (256 ticks, 655 us at
enclosure-100g; 16 ticks, 41 us at boot-25g, at the default tick), and it sets the check load:
one check per armed QP every ``2^LINK_K`` ticks at most (with all 16,384 QPs armed at
enclosure-100g, one check every 16 cycles on average at the default tick).

An ACK in the cycle its timer fires
-----------------------------------

The wheel takes no decision: a visit hands the QP over as a check and unarms it. The ACK and the
check meet in the ACK handling, which takes the ACK first and applies it before any decision of
the check (:doc:`ack`, "Timer": the ACK touches the timer, so the check links the QP again for a
full timeout and no replay follows). In the wheel, a link command of the check and an arm of the
segmenter for the same QP are ordered by stage S0; the second finds the QP armed and is dropped,
so the QP is linked once.

On-chip state per QP
--------------------

======================== ================================= ============================ ========
Array                    enclosure-100g                    boot-25g                     Bits/QP
======================== ================================= ============================ ========
armed bit (16 QPs per    1,024 words x 16 bits             4 words x 16 bits            1
word)
next pointer             16,384 x 14 bits                  64 x 6 bits                  ``QPN_W``
slot heads (per slot)    1,024 x 15 bits                   64 x 7 bits                  (0.9)
======================== ================================= ============================ ========

15 bits per QP at enclosure-100g (7 at boot-25g) in QPN-indexed arrays (the link 14 and the
armed bit 1), plus 15,360 bits of slot heads (per slot, not per QP). The QP notice adds no
QPN-indexed bit: the stale table is ``STALE_ENTRIES`` x (``QPN_W`` + 1 + 1 + 5) flops (valid,
QPN, pending bit, ``k``: 84 bits at enclosure-100g, 52 at boot-25g, with 4 entries), the fire
FIFO one ended bit per entry, and the notice register, the two end bits of the inputs and the
sweep count a few more. The timer's own fields (8
bits: state 2, kind 1, round group 2, RNR exponent 3) are in context word 15, written by the
ACK handling only (Data structures, QP context).

After reset an init walk clears one slot head and one armed word per cycle:
``max(SLOTS, NUM_QP / 16)`` cycles (1,024 at enclosure-100g, 64 at boot-25g). The next-pointer
RAM needs no init: it is read only for an entry in a list, after the link that wrote it.

Counter events
--------------

=== ===========================================================================
Bit Event
=== ===========================================================================
0   timer check taken by the ACK handling (the cycle after its handshake)
1   link or arm dropped (the QP was armed already) or ended (presented when a notice of its QP
    was served), or a walk step of a stale QP (its check ended): 2 cycles after the handshake of
    the link or arm, or the walk step's issue; one operation enters S1 per cycle, so the pulse
    names it. A pending link recorded for a stale QP is not counted
2   tick lost (the pending-tick count was at its maximum)
3   walk held for a full fire FIFO (one pulse per held cycle)
=== ===========================================================================

Checks
------

Bound checker ``omr_retx_timer_chk`` (``dv/assertions``, bound in the top-level testbench):
handshakes of the three streams, no accept during the init walk, one operation per cycle into
S0 (a served notice included), a check pushed only with room in the fire FIFO, a walk step only
for an armed entry, the pending-tick count within its cap; the notice ready low during the init
walk, no check presented in a cycle a notice is taken, a free stale entry for every notice that
needs one, each QPN at most once in the stale table and a QP found there armed.

Timing
------

The longest stage by reading is S1: armed-RAM output, the two-way forward multiplexer, the
16-to-1 lane select and the new word; in parallel the stale table's QPN compare (flops), the
exponent multiplexer and the exponent to the link slot (a clamp, a shift and a
``log2(SLOTS)``-bit add) into a register. No RAM output addresses a RAM in the same cycle: the
next pointer and the link slot are registered first. The combinational paths from an input to
an output are the arbiter grants (``s_tmr_arm_valid`` and ``s_tmr_cmd_valid`` to
``s_tmr_arm_ready`` and ``s_tmr_cmd_ready``); ``m_tmr_fire_valid`` comes from registers (the
fire FIFO and the notice register, through the head's QPN compare).

The stock flow's synthesis of the unit alone (``syn/synth_units.sh``, 400 MHz, the unit port
budgets of the Synthesis document; worst setup slack at the slow corner before placement, reset
inputs left out):

=================== ====== ====== ====== ================== =====================================
Configuration       Cells  Flops  Macros Worst slack        Input to output (the grants)
=================== ====== ====== ====== ================== =====================================
enclosure-100g      8,734  452    144    -3,160 ps          -169 ps
boot-25g            7,157  1,228  0      +632 ps            -145 ps
=================== ====== ====== ====== ================== =====================================

At enclosure-100g the failing paths (1,792 endpoints) are the unbuffered nets from the S3
registers to the write address and data of the 128 macros of the next-pointer RAM (16,384 x
14); timed again after ``repair_design -pre_placement`` (buffer trees only, no wires) the worst
slack is +482 ps, so they are fanout, which placement buffers, not logic depth. At boot-25g the
arrays are flops (hence the flop count). An input-to-output path has no time of its own under
the unit budgets, so its slack is minus its delay: the grants' chain is 145 to 169 ps.

The timer decision's logic is in the ACK handling's decision stage (:doc:`ack`).

Census
------

Yosys (``read_slang``; ``proc; flatten; opt; memory -nomap`` for flops and arrays;
``synth -flatten -run :fine; stat`` for cells), ``omr_retx_timer`` alone:

=================== ====== ========= ==========================================================
Configuration       Cells  Flop bits Arrays (all through ``omr_ram_1r1w``)
=================== ====== ========= ==========================================================
enclosure-100g      387    441       armed 1,024 x 16, next pointer 16,384 x 14, slot heads
                                     1,024 x 15 (260,096 bits)
boot-25g            390    289       armed 4 x 16, next pointer 64 x 6, slot heads 64 x 7
                                     (896 bits)
=================== ====== ========= ==========================================================

Measured on this design with ``LINK_K`` 8 and 4, ``FIRE_DEPTH`` 4 and ``STALE_ENTRIES`` 4. The
flop bits count the small flop arrays too (the fire FIFO's QPNs, the stale table's QPNs and
exponents: 132 bits at enclosure-100g, 68 at boot-25g).

What is built and what was run
------------------------------

Built: everything above. ``omr_top`` wires ``tmr_arm`` from the segmenter, ``tmr_cmd`` and
``tmr_fire`` to the requester ACK handling (which keeps the timer's fields in word 15 and takes
the decisions, :doc:`ack`, "Timer"), ``now`` to the ACK handling's ``tmr_now``, and the tick from
the register ``RETX_TICK``, and the QP notice from the register file with the wheel's ready
ANDed into ``qpcfg_ready``. Its ``evt`` goes to the counter block at indices 104 to 107
(``OMR_EVT_RETX_LSB``) and its ``init_done`` to ``STATUS.unit_init_done`` bit 5.

Run: ``make lint`` and ``make elab`` on both configurations. The unit testbench
(``dv/tests/unit/retx_timer``, its model ``tmr_model`` written from this document) plays the
segmenter and the ACK handling (arms, link commands, checks answered by links, check ready with
back-pressure) and checks every check against its window (``2^min(k, LINK_K)`` to that plus one
tick after the link, plus the pipeline and the lateness this document allows), that none is lost
or doubled, that a link of a QP with no check outstanding is taken and one of a QP whose check is
not near is dropped (resolved by ``evt`` bit 1), the tick position's steps, and the event counts;
its runs are listed in its ``tests.list`` (both configurations and a 16-slot wheel). Its
``notice_*`` runs drive QP notices of every state value at armed and unarmed QPs (only reset
and init end a link; the model checks that the other states end nothing) and fill the stale
table (``notice_full_*``); an arm presented in the cycle a notice is served is not driven. The
QP notice is run at the top level by ``retx_recreate_boot`` (a QP
created again 200 cycles after its first send: the new life's first resend comes 1,293 cycles
after its send, against a 1,024-cycle timeout; a fresh QP's 1,131), and by the re-creation runs
of the other units (``read_recreate_*``). Not recorded by a test: whether the sweep round of a
stopped wheel, a check ended in the fire FIFO and an arm ended at the input are reached.
