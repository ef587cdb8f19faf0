Retransmit timer wheel
======================

``rtl/retx/omr_retx_timer.v``. One timer per QP for the requester's retransmission: armed by
the segmenter at the end of a turn that sent packets, re-armed, disarmed or set to an RNR wait
by the requester ACK handling, and fired back to the ACK handling when it expires. The timers
sit on a wheel of ``SLOTS`` slots; one slot is visited per tick and its list of QPs is walked;
nothing polls. Uses ``omr_ram_1r1w`` and ``omr_fifo_sync`` from ``rtl/common``.

The replay decisions (retry counts, ``replay_seq``, the wake with ``kick``) are the ACK
handling's (:doc:`ack`); the replay itself is the segmenter's (:doc:`seg`, "Replay").

Parameters
----------

============== =====================================================================================
Parameter      Meaning
============== =====================================================================================
``QPN_W``      QP number width, 5 to 14 (``NUM_QP = 2^QPN_W``, at least 32 = two entry words)
``SLOTS``      wheel slots, power of two, 16 to 4,096. ``omr_top`` sets 1,024 at enclosure-100g
               (the specification's figure) and 64 at boot-25g (chosen: one slot per QP of that
               configuration, the Configurations document's ``TIMER_SLOTS``)
``FIRE_DEPTH`` fire FIFO entries, 2 to 16 (``omr_top``: 4)
============== =====================================================================================

Each is checked at elaboration.

Interfaces
----------

All streams follow the valid/ready rules of the Architecture document, "Streams between units".

=============================== ==========================================================================
Ports                           Function
=============================== ==========================================================================
``clk``, ``rst``                core clock, synchronous reset
``cfg_retx_tick[15:0]``         core_clk cycles per wheel tick; 0 stops the wheel (no tick, no fire);
                                else at least 4 (``OMR_RETX_TICK_MIN``, see "Shortest tick")
``s_tmr_arm_valid``, ``_ready`` arm from the segmenter, at the end of a turn that sent packets
``s_tmr_arm_qpn[QPN_W]``        QP
``s_tmr_arm_code[5]``           timeout code of context word 0 (table below; 0: no timer)
``s_tmr_cmd_valid``, ``_ready`` command from the requester ACK handling
``s_tmr_cmd_qpn[QPN_W]``        QP
``s_tmr_cmd_op[2]``             0 re-arm (restart the timeout), 1 disarm, 2 RNR wait; 3 is
                                treated as disarm (the bound checker flags it)
``s_tmr_cmd_code[5]``           op 0: timeout code; op 2: the RNR NAK's timer code; op 1: ignored
``m_tmr_fire_valid``, ``_ready`` fire to the requester ACK handling
``m_tmr_fire_qpn[QPN_W]``       QP
``m_tmr_fire_kind``             0 timeout, 1 RNR wait over
``evt[3:0]``                    counter events (below), registered
``init_done``                   the slot heads and the entry states are cleared; until then
                                ``s_tmr_arm_ready`` and ``s_tmr_cmd_ready`` are low
=============================== ==========================================================================

``s_tmr_arm_ready`` and ``s_tmr_cmd_ready`` are grants of the issue arbiter (below) and depend
on their valid; neither waits for a QP's state or for the fire FIFO. ``m_tmr_fire_*`` comes
from the fire FIFO's registers.

Codes
-----

The wheel holds every timeout as a power of two of ticks, ``T = 2^k`` ticks, where ``k`` is
taken from the code when the command is accepted:

============================ ====================================== ==============================
Code                         ``k`` (timeout ``T = 2^k`` ticks)      At the default tick (2.56 us)
============================ ====================================== ==============================
timeout code 0 (arm, op 0)   no timer: an arm does nothing, a
                             re-arm disarms
timeout code ``c``, 1 to 31  ``c - 1``: 1 to 2^30 ticks             2.56 us to 2.7 x 10^6 s
RNR code ``c``, 0 to 31      ``2 + (c >> 2)``: 4 to 512 ticks       10.24 us to 1.31 ms
============================ ====================================== ==============================

The RNR table follows the transport's RNR timer (10 us x 2^(code/4)) in steps of four codes,
each rounded down to a power of two of ticks, at the default tick. ``omr_top`` drives
``cfg_retx_tick`` from its parameter ``RETX_TICK`` (default 1,024 cycles, 2.56 us at
400 MHz); it is not in the register map (a testbench sets the parameter; moving it into the
register file is a later change of that unit).

Entries
-------

Each QP has one entry; a QP is linked into at most one slot list at a time.

=========== ==================================================================================
Field       Meaning
=========== ==================================================================================
``st[2]``   0 IDLE (not linked), 1 ARMED, 2 TOUCHED (armed; restart the timeout when the slot
            is visited), 3 DISARMED (still linked; dropped when the slot is visited)
``kind``    0 timeout, 1 RNR wait
``k[5]``    exponent of the timeout, from the last accepted code
``grp[2]``  for ``k >= log2(SLOTS)``: bits ``m+1:m`` of the round count when the entry was
            armed, ``m = k - log2(SLOTS)``
``next``    next QP of the slot list (``QPN_W`` bits); the last entry points to itself
=========== ==================================================================================

Commands, applied to the entry in the order the wheel accepts them:

========== ============================== =================================== ===================
Entry      arm (code != 0)                re-arm (op 0, code != 0), RNR (op 2) disarm (op 1, or
                                                                              op 0 with code 0)
========== ============================== =================================== ===================
IDLE       link: ARMED, kind 0            link: ARMED, kind, ``k``            none
ARMED      none                           TOUCHED, kind, ``k``                DISARMED
TOUCHED    none                           TOUCHED, kind, ``k``                DISARMED
DISARMED   TOUCHED, kind 0, ``k``         TOUCHED, kind, ``k``                none
========== ============================== =================================== ===================

Link: into slot ``t + 2^k + 1`` (mod ``SLOTS``) for ``k < log2(SLOTS)`` (one round), into slot
``t`` for longer timeouts, where ``t`` is the slot of the tick position (the count of ticks
taken, which the visits follow; see pending ticks below); ``grp`` takes bits ``m+1:m`` of the
tick position's round count. The entry is pushed at the head of the slot list.

Visit and walk, per entry of the visited slot's list:

- DISARMED: IDLE, not linked again.
- TOUCHED: ARMED, linked again as above from the visited slot, with a new ``grp`` (the lazy
  re-arm: the timeout restarts at the visit).
- ARMED with ``k < log2(SLOTS)``: fires (``kind``), IDLE.
- ARMED with ``k >= log2(SLOTS)``: fires when ``(round[m+1:m] - grp) mod 4 == 2``, else it is
  linked again into the visited slot. ``round`` counts the visits' wheel revolutions (it steps
  when slot 0 is visited); each visit of a slot sees the next count, so the difference reaches
  2 at the first visit more than ``2^m`` rounds of visits after the tick position at the arm.
  As visits never run ahead of the ticks, that is at least ``T`` ticks.

A fired QP is IDLE: the next arm or re-arm links it again. The ACK handling re-arms after it
acts on a timeout (ROUND decisions, :doc:`ack`).

When it fires
-------------

With ``T = 2^k`` ticks, measured from the command that armed or linked the entry, and the wheel
keeping up with its ticks:

- ``k < log2(SLOTS)``: on the visit of the slot ``2^k + 1`` past the tick position, between
  ``T`` and ``T + 1`` ticks.
- ``k >= log2(SLOTS)``: between ``T`` and ``2T + SLOTS`` ticks.

Re-arm is lazy: a re-arm (or RNR wait) of a linked entry takes effect when the entry's slot is
visited, and the new timeout starts there. That visit comes within the timeout the entry was
linked with, ``T'``, plus one tick (within one round, ``SLOTS`` ticks, when ``T'`` is a round or
more). So a QP whose timer was last re-armed at tick ``a`` fires no earlier than ``a + T`` and
no later than ``a + min(T' + 1, SLOTS)`` plus the bound above. The ACK handling re-arms with the
QP's one timeout code, so ``T' = T`` except after an RNR wait: ``a + 2T + 2`` ticks at most for
one-round timeouts.

When the walk falls behind its ticks (a full fire FIFO, or more entries in a slot than a tick
walks), ticks are counted as pending and slots are visited back to back until the count is used
up. The cap on pending ticks is ``min(255, SLOTS / 2 - 2)`` (the 8-bit count, and half a round
less two slots): 255 at enclosure-100g (1,024 slots), 30 at boot-25g (64 slots), 6 with 16 slots. Links are made
from the tick position, not from the last visit, so timeouts then fire late, never early; the
cap keeps every one-round link within the visits still to come. A tick beyond the cap is lost
(``evt`` bit 2) and makes timeouts later still.

A tick ends when the cycle count within it reaches ``cfg_retx_tick - 1`` or more, so a tick
changed to a value below the running count ends at once (the next tick is then a full
one of the new length); a raised tick takes effect within the tick running.

Shortest tick
-------------

A visit takes 4 cycles from its issue to the next visit's issue for an empty slot (S0 to S3), and
2 cycles more for each entry of the slot's list (one walk step every second cycle), or longer
while the fire FIFO is full. The shortest tick is therefore 4 cycles: below it (2 or 3 cycles)
the visits fall behind the ticks at every tick, the pending count reaches its cap and ticks are
lost all the time. At 4 cycles only an empty wheel keeps up; a tick of ``4 + 2n`` cycles keeps up
with ``n`` entries walked per slot on average, and any shorter one makes the wheel fall behind
(late fires, then lost ticks) under that load. ``omr_top`` checks its parameter ``RETX_TICK`` at
elaboration (0, or 4 to 65,535); the wheel's ``cfg_retx_tick`` input itself is not checked (a
value of 1 to 3 there loses ticks as said, it does not hang the wheel).

Pipeline
--------

One operation per cycle enters stage S0, chosen in this order: the init walk, a slot visit (a
tick is pending and the previous walk is done), a walk step (the next entry's QPN is in its
register and the fire FIFO has room for every walk step in flight), then a command or an arm
(round-robin between the two streams).

====== ==============================================================================================
Stage  Work
====== ==============================================================================================
S0     read the entry word (``omr_ram_1r1w``, 16 entries of 10 bits per word); a walk step also
       reads the entry's next pointer (``omr_ram_1r1w``, ``NUM_QP`` x ``QPN_W``)
S1     entry word from the RAM, forwarded from the operations in S2 and S3 (the RAM returns the old
       word when read and written in one cycle); apply the command or the walk rule; the new word
       and the target slot are registered. A walk step registers the next pointer (end of list:
       the entry points to itself); the next walk step issues the cycle after, so no RAM output
       addresses a RAM in the same cycle and a walk takes 2 cycles per entry
S2     write the entry word; read the slot head (``omr_ram_1r1w``, ``SLOTS`` x ``1 + QPN_W``)
       for a link or a visit; push a fire into the fire FIFO
S3     slot head from the RAM, forwarded from the slot written in the cycle before; a link writes
       the entry's next pointer (the old head, or itself into an empty slot) and the slot head;
       a visit takes the list (its head into the walk register) and writes the slot empty
====== ==============================================================================================

Latency: a command accepted in cycle 0 is in the entry RAM at the end of cycle 2 (later
operations see it through forwarding from cycle 1). A tick to the first fire of its slot: visit
S0 to S3 (4 cycles), walk step S0 to S2 (3 cycles), fire FIFO (1 cycle): 8 cycles. Commands
and arms take one cycle each when no walk runs, every second cycle during a walk.

A full fire FIFO holds only the walk (and so the visits); commands and arms keep being applied.

An ACK in the cycle its timer fires
-----------------------------------

The ACK handling sends its command (re-arm, disarm or RNR wait) after it has processed the ACK.
In the wheel the command and the walk step that would fire the same QP are ordered by stage S0
and the second sees the first's result through forwarding:

- the command first: the entry is TOUCHED or DISARMED when the walk reaches it, so it does not
  fire (a re-arm restarts the timeout at that visit; a disarm drops the entry);
- the walk step first: the QP fires and becomes IDLE; the re-arm that follows links a new
  entry with a full timeout, a disarm finds it IDLE and does nothing.

Each arming fires at most once, and no command is lost. The ACK handling takes the fire and the
ACK in its per-QP job order: a fire taken after the ACK that emptied the window finds nothing
outstanding and is dropped; a fire taken after an ACK that advanced ``una_psn`` with packets
still outstanding is a timeout of the packets after the new ``una_psn``, counted against the
retry limit once (its re-arm restarts the timer), so no replay is doubled and no ACK lost.

On-chip state per QP
--------------------

======================== ================================= ============================ ========
Array                    enclosure-100g                    boot-25g                     Bits/QP
======================== ================================= ============================ ========
entry word (st, kind, k, 1,024 words x 160 bits            4 words x 160 bits           10
grp; 16 QPs per word)
next pointer             16,384 x 14 bits                  64 x 6 bits                  ``QPN_W``
slot heads (per slot)    1,024 x 15 bits                   64 x 7 bits                  (0.9)
======================== ================================= ============================ ========

24 bits per QP at enclosure-100g (16 at boot-25g) in QPN-indexed arrays, plus 15,360 bits of
slot heads. With the scheduler's 19 bits once its producer index moves into the context, the
block holds 43 bits per QP against the specification's budget of 32: **over by 11**. What could
close it, not built: take ``k`` and ``kind`` from the ACK handling again at every visit of a
TOUCHED entry instead of keeping them (a request stream back to the ACK handling), or keep the
entries in a pool of armed QPs only.

After reset an init walk clears one slot head and one entry word per cycle:
``max(SLOTS, NUM_QP / 16)`` cycles (1,024 at enclosure-100g, 64 at boot-25g). The next-pointer RAM needs no init: it is read only
for an entry in a list, after the link that wrote it.

Counter events
--------------

=== ===========================================================================
Bit Event
=== ===========================================================================
0   timeout fire accepted by the ACK handling
1   RNR-wait fire accepted by the ACK handling
2   tick lost (the pending-tick count was at its maximum)
3   walk held for a full fire FIFO (one pulse per held cycle)
=== ===========================================================================

Checks
------

Bound checker ``omr_retx_timer_chk`` (``dv/assertions``, bound in the top-level testbench):
handshakes of the three streams, no accept during the init walk, command op 3 never used, one
operation per cycle into S0, a fire pushed only with room in the fire FIFO, a walk step only for
a linked entry, the pending-tick count within its cap.

Timing
------

Not timed in the flow. The longest stage by reading is S1: entry-RAM output, the two-way
forward multiplexer, the 16-to-1 lane select, the 32-to-1 round-group select and a 2-bit
compare to the new word and the fire; and in parallel the exponent to the link slot (a shift and
a ``log2(SLOTS)``-bit add) into a register. No RAM output addresses a RAM in the same cycle: the
next pointer and the link slot are registered first.

Census
------

Yosys (``read_slang``; ``proc; flatten; opt; memory -nomap`` for flops and arrays;
``synth -flatten -run :fine; stat`` for cells), ``omr_retx_timer`` alone:

=================== ====== ========= ==========================================================
Configuration       Cells  Flop bits Arrays (all through ``omr_ram_1r1w``)
=================== ====== ========= ==========================================================
enclosure-100g      314    640       entry 1,024 x 160, next pointer 16,384 x 14, slot heads
                                     1,024 x 15 (408,576 bits)
boot-25g            317    536       entry 4 x 160, next pointer 64 x 6, slot heads 64 x 7
                                     (1,472 bits)
=================== ====== ========= ==========================================================

The flops are mostly the two 160-bit forwarded entry words (stages S2 and S3).

What is built and what was run
------------------------------

Built: everything above. ``omr_top`` wires ``tmr_arm`` from the segmenter; ``tmr_cmd`` and
``tmr_fire`` are tied off (``tmr_cmd_valid`` 0, ``tmr_fire_ready`` 1) until the ACK handling
drives them, so in this tree the wheel only ever takes arms, and no fire reaches anyone. Its
``evt`` goes to the counter block at indices 104 to 107 (``OMR_EVT_RETX_LSB``) and its
``init_done`` to ``STATUS.unit_init_done`` bit 5.

Run: ``make lint`` and ``make elab`` on both configurations, clean. A private smoke bench (kept
outside the repository; not the unit testbench) drove the wheel at boot-25g sizes (64 QPs, 64
slots, fire FIFO of 4) with random arms, re-arms, disarms and RNR waits on both streams, codes 0
to 12, the fire output ready 7 cycles in 8, ticks of 8, 40 and 200 cycles, for 200,000 cycles,
then 2^13 ticks more without commands, against a model applying the commands in the wheel's
order. It checked that every fire is of an armed QP, of the right kind, and at least ``T`` ticks
after the command that last started its timeout; that every armed QP fires in the end; that
fires leave in push order; and, with ticks of 40 and 200 cycles, that each fire comes within the
bounds of "When it fires" (with ticks of 8 cycles the walk falls behind and fires come up to 29
cycles after those bounds, as stated there): 3 to 12 seeds per tick, about 1,800 to 21,000
fires per run, all passed, most with the bound checker on. The same bench at enclosure-100g sizes
(1,024 slots, QPNs 0 to 63 of 16,384, ticks of 40 cycles, codes up to 13, so timeouts of one to
four rounds), 3 seeds: passed. Not run: a full fire FIFO holding the walk for long, the
pending-tick cap (no tick was lost in any run), reset under traffic.

The unit testbench is written by someone other than the designer (``dv/tests/unit/retx_timer``)
from this document. After the tick fix (a tick ends at a count of ``cfg_retx_tick - 1`` or more)
its 30 runs, both configurations, passed (``tick_enc`` and ``tick_boot`` failed before: a tick
lowered from 64 to 5 cycles stalled the wheel until the 16-bit count wrapped). Ticks below 4
cycles are not in its lists.
