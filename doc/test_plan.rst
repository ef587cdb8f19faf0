Test plan
=========

What is tested, where, with which checks, and which of the specification's corner cases,
cover points and targets each test reaches. The environment itself is described in
:doc:`verification`. ``make test`` runs every run of every ``dv/tests/**/tests.list`` through
``dv/scripts/run_tests.py`` and ends with one line ``N passed, M failed``; runs known to fail are
listed in ``dv/tests/known_failures.txt``, each with the signature of its failure, and in the
README's known issues, and stay in the suite (:doc:`verification`, "Test runner").

Verdict of a run
----------------

A run passes only when the simulation exits 0, prints ``TEST PASSED`` and prints no
``TEST FAILED``, ``%Error`` or ``%Fatal``. Every run starts from random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``) on a fixed seed, with
assertions on (``--assert``): the bound protocol checkers of every ``omr_top`` port and the
checkers of every unit stop the simulation at the first failure. A hung run ends as a failure
in simulation time: at its cycle limit (``+max_cycles`` in ``tests.list``) or, at the top level,
when neither instance has made an AXI4 handshake or a MAC stream beat for 100,000 core_clk
cycles while messages are outstanding (the progress watchdog, which prints the outstanding WQEs
per QP and the messages not completed). The runner's wall-clock guard is a last resort and is
reported as such. A measurement test fails on a missed target and on too few samples.

A top-level run (``dv/tests/top``) passes only when, in addition:

- the end-to-end scoreboard found no difference: every request frame field by field against the
  reference model's packet, every ACK (addressing, acknowledged PSN within the packets sent, MSN),
  every CQE against the model's, every destination buffer byte for byte with 64 guard bytes on
  each side never written, no memory write outside a registered buffer, CQ ring or context
  area, and every receive CQE written only after the write responses of its message's payload;
- every expected message completed (all packets seen, every expected CQE seen);
- both instances' TX dumps (pcap) exist and pass ``dv/scripts/check_frames.py`` (scapy:
  Ethernet, 802.1Q, IPv4 and UDP fields and checksums; ``zlib``: the CRC-32 trailer; with
  ``--sequence`` the PSN, MSN and remote-address progression per connection). The test runs the
  check at its end, and the runner runs it again on the dumps the run left, with the options
  the test wrote beside each dump; a missing dump fails the run.

Top-level tests
---------------

Two ``omr_top`` instances, A and B, of the same configuration, each with its own AXI4 memory
model and firmware agent, joined by the link model (``dv/tests/top/tests.list``; ``_enc`` runs
are enclosure-100g, ``_boot`` runs boot-25g). The functional tests run at boot-25g, with a smoke
set at enclosure-100g (``write_basic``, ``write_imm_multiseg``, ``write_random``,
``write_reset_core_a``, ``rx_malformed``, ``regs_check``); the measurement tests run at
enclosure-100g. Runs moved from enclosure-100g to boot-25g kept their stimulus (plusargs and
seed): ``write_imm_s1_boot``, ``write_random_long_boot``, ``write_backpressure_s1_boot``,
``write_reset_mac_b_boot``; ``write_basic_16sge_enc`` was the same stimulus as
``write_basic_16sge_boot`` and was dropped. ``sim_write_boot`` is the run of ``make sim``: one
Write of 3,000 bytes in three SGEs with a transcript.

======================= ============================================================ ==========
Test                    Stimulus                                                     Configs
======================= ============================================================ ==========
``write_basic``         one signaled Write of 1,000 bytes in one SGE; ``_16sge``:    both
                        3,000 bytes in 16 SGEs of at least one byte
``write_imm``           Writes with immediate mixed with Writes on one pair: lengths both
                        0, 1, 63, MTU - 1, MTU, MTU + 1, 3 MTU + 17, 0 to 4 SGEs,
                        unsignaled sends; ``_multiseg``: receive WQEs of 0 to 6 SGEs
``write_random``        random Writes and Writes with immediate in both directions   both
                        over 12 pairs: 0 B to 256 KB (``_long``: up to 4 MB), 1 to
                        16 SGEs with zero-length SGEs, every MTU of the
                        configuration, Go-Back-N and selective repeat, PSNs near the
                        wrap, service classes, bursts, DSCP, UDP source ports, 802.1Q
                        tags; duplicated frames; reordered frames and one reorder
                        across the PSN wrap on a selective-repeat pair
``write_backpressure``  random traffic with latency, reordering, ready and valid     both
                        gaps on every AXI4 channel, random MAC TX ready, RX beat
                        gaps, random AXI4-Lite response acceptance
``write_reset``         reset of one domain (core or mac, A or B) for 40 cycles      both
                        under traffic, then new QPs and CQs whose traffic must
                        complete exactly; the cut messages are matched leniently
``rx_malformed``        every frame of ``dv/tests/cases/rx_malformed`` (one per      both
                        check on receive, built by ``make_rx_cases.py``) into B:
                        the expected drop reason in the drop record and counters, no
                        memory write or ACK; passing frames placed and acknowledged
``regs_check``          the register map against the table generated from the        both
                        SystemRDL source: reset values, read-write patterns, read-only
                        and write-1-to-clear bits, strobes, unmapped addresses
``trace``               the trace buffer of A over Writes of two QPs: filtered to one   boot
                        QP and the Write opcodes, triggered on its first WRITE_LAST
                        after 4 records, 4 after it; the read-out against the request
                        frames the MAC sink saw from that QP (opcode, PSN, length, in
                        order), state, trigger index, count, no loss
``sim_write``           one Write of 3,000 bytes in 3 SGEs, with a transcript        boot
``driver_write``        the shipped driver (``sw/omr_driver.c``) in the loop through boot
                        DPI-C: init, CQ and QP creation, receive and send posting,
                        doorbells and CQ polling all by the driver's functions (its
                        register accesses as AXI4-Lite transactions); 3 pairs, 12
                        random Writes and Writes with immediate; the context line
                        read back equals the layout's, the driver's producer indices
                        follow the segment counts
``lat_doorbell``        doorbell to first TX beat, context warm: a zero-length       enc
                        Write; its one memory read is the WQE refill that the
                        doorbell starts
``lat_ack``             last RX beat of a request to the first beat of its ACK       enc
``tput_4k_64qp``        4 KB Writes on 64 pairs, warm, MAC paced at 100 Gb/s         enc
``tput_64b_256qp``      64-byte Writes on 256 pairs, MAC always ready, each QP's     enc
                        doorbell written back to back while the block sends
``tput_ctx_miss``       4 KB Writes on 1,024 pairs against the context cache, memory enc
                        latency 200 cycles, compared with 64 warm pairs
``rx_fields``           ``rx_malformed`` with ``fields.txt``: fields that are not    both
                        checked (IPv4 TTL 0, ECN, DSCP, identification, DF and
                        reserved flags, transport reserved flags and request
                        syndrome, other source addresses) must pass; 802.1ad and
                        double 802.1Q tags are dropped as ``ETHERTYPE``
``rx_runt``             ``rx_malformed`` with ``runts.txt``: every length from 1     both
                        byte to one short of the end of the headers (73 untagged,
                        77 tagged), each after two of five frame kinds (passing,
                        CRC, IPv4 checksum, IPv4 header, EtherType), rotating with
                        the length: reason ``LENGTH``, last-drop QPN 0
``rx_protocol``         frames built by the test into B: ``QP_STATE`` (init, reset,  both
                        error), ``BUF_FULL`` under a 40-frame burst with B's write
                        addresses held (some must drop; each frame dropped or placed
                        and acknowledged), ``tuser`` on a middle beat, a ``tkeep``
                        hole, a missing ``tlast``, duplicate PSNs (e - 1, e - 2^23)
                        and far-future ones (e + 2^23 - 1) on Go-Back-N, window and
                        beyond-window PSNs on selective repeat; responses, memory,
                        drop records and counters
``rx_refuse``           the refused requests of the Transport document: a Send       both
                        offset, a Read request with a payload, opcode sequence, MTU
                        and message length, remote address beyond 48 bits, the
                        check order, the refused flag, a
                        refused Write with immediate, selective repeat, recovery by
                        an accept at e and by creating the QP again: NAK syndrome,
                        PSN and MSN, nothing placed, no CQE, ``REFUSED`` drop record
                        and counters
``write_dup_reorder``   random Writes with duplicated frames on every QP and         both
                        reordered ones on selective-repeat QPs, targeted duplicates
                        (both directions) and a targeted reorder; the responders'
                        counters and ACK/NAK frames against the reference model's
                        prediction from the link's history; fails unless each rule
                        fired and its effect was seen
``write_loss``          link drops and corruptions (payload bit: ``UDP_CSUM``; MAC   both
                        error flag: ``MAC_ERR``) on three lossy QPs, targeted and
                        random, while clean QPs complete exactly; lossy messages may
                        be lost but place nothing wrong; the RX drop counters per
                        reason against the model
``axi_err``             SLVERR or DECERR by address range on one client (descriptor, boot (one
                        context, gather, scatter, completion) of a victim QP while   enc run)
                        other QPs run: every victim WQE must complete with an error
                        CQE, none with success; a CQE write error must set CQ_ERR
                        and the event queue; an unreadable send-queue ring: one
                        CQE with flags bit 2 up to ``sq_pi`` and one QP error
                        event; an unreadable context line: no CQE and a QP context
                        lost event (Completion unit, "Flush outcomes"); fails
                        unless the range was hit
``cq_overflow``         a 4-entry send CQ left unconsumed and 7 CQEs: 4 written as   both
                        predicted, 3 dropped without overwrite, CQ_STATE, CQ_ERR, one
                        event-queue entry, the full-CQ counter; the CQ created again
``irq_aeq``             the interrupt outputs: count moderation (no fire before the  both
                        count, a fire within 16 cycles of the last CQE's write
                        response, IRQ_STATUS, clear, IRQ_ENABLE masking), timer
                        moderation at IRQ_MOD_TICK 250 and 1,000 inside the
                        specified window; the event queue ring in DRAM: entries,
                        owner bit on both passes, overflow without overwrite,
                        AEQ_PI, AEQ_CI, clear_lost, its own vector, a CQ overflow
                        event through the ring
``write_reset_cut``     a reset of one domain timed to cut work in flight: an        boot (one
                        AXI4-Lite access and AXI4 bursts (core), a frame being       enc run)
                        received (mac); fails unless it cut them; phase 2 traffic
                        completes exactly
``rate_limit``          three QPs limited to 1, 1.5 and 2 bytes per core_clk cycle   both
                        (rates 64, 96, 128 bytes per tick, RATE_TICK 64, bucket 35)
                        and an unlimited QP, 4 KB Writes, MAC always ready;
                        ``_enc``: RATE_TICK 16 (4, 6 and 8 bytes per cycle)
``sched_drr``           quanta 1:2:3:4, 12 QPs per class with burst 1, one-packet    boot
                        64-byte Writes, MAC always ready; then SCHED_CTRL freeze,
                        Writes rung on six QPs, and single steps
``sched_cls_change``    quanta 0:1:1:1, burst 1, one-packet 64-byte Writes; two QPs  boot
                        whose classes the scheduler cached get them rewritten by
                        firmware (1 to 0, 0 to 1) and are rung behind 20 class-1
                        QPs with 10 Writes each: each served in its new class
``send_basic``          Send and Send with immediate mixed with Writes and Writes    boot
                        with immediate on a Go-Back-N pair (A to B) and a selective-
                        repeat pair (B to A, initial PSN 0xFFFFF0): lengths 0, 1,
                        63, MTU - 1, MTU, MTU + 1, 3 MTU + 17, 16 KB + 5, 0 to 4
                        send SGEs, receive WQEs of 1 to 16 SGEs (zero-length SGEs
                        included) up to 64 bytes longer than the message
``send_random``         random Writes, Writes with immediate, Sends and Sends with   both
                        immediate on the same pairs, both directions, 8 pairs (4
                        at enclosure-100g): 0 B to 64 KB (16 KB), 1 to 16 send and
                        receive SGEs, every MTU, both policies, PSNs near the wrap,
                        duplicated frames
``send_rnr``            Sends, a Send with immediate, a three-packet Send and a      boot
                        Write with immediate posted with no receive WQE: the RNR
                        NAK, then the receive WQE posted after the first or second
                        RNR NAK, and completion by the requester's retry; Writes
                        on two more pairs meanwhile; one pair with rnr_limit 1 and
                        no receive WQE ends with status 7 and WR_FLUSH
``retx_random``         random Writes and Writes with immediate under random drops,  both
                        corruptions, duplicates and reorders of request frames and
                        drops of ACK frames in both directions, every QP with a
                        short timeout: ``retx_gbn_boot`` all Go-Back-N,
                        ``retx_sr_boot`` all selective repeat (plus the PSN-wrap
                        pair), ``retx_random_enc`` both policies; full delivery,
                        byte-exact memory, every CQE once
``retx_exhaust``        one pair's peer unplugged (every frame to it dropped),       boot
                        retry limit 2: status 6 on its first WQE, WR_FLUSH on the
                        others and on one posted after the error, the first PSN
                        resent exactly twice, nothing sent after the error CQE; four
                        other pairs complete exactly
``tput_sr_loss``        4 KB Writes on 8 fresh pairs per phase (125 each), MAC       enc
                        paced at 100 Gb/s: selective repeat loss-free, selective
                        repeat with one drop per 1,000 request frames, Go-Back-N
                        with the same drops; goodput of each phase
``read_resp``           the test as B's requester peer: READ_REQ frames into B on    both
                        three QPs (MTU 256 Go-Back-N, 1,024 selective repeat across
                        the PSN wrap, the largest MTU), lengths 0 to 64 KB + 7, a
                        Write after some Reads, pipelined Reads; ``_boot``: a burst
                        of 400 one-MTU Reads (read-request table full) and the
                        resent Reads after its RNR NAK
``read_dup``            a 48-packet Read duplicated after 1, 2 and 3 of its          boot
                        responses have left B (while it is being sent); a duplicate
                        of a completed Read; a new Read after the duplicates
``read_req``            RDMA Read end to end, requester and responder: ``directed``  both
                        on four pairs (MTU 256 Go-Back-N across the PSN wrap, the
                        largest MTU selective repeat, MTU 512, MTU 1,024 from B):
                        Reads of 0, 1, MTU - 1, MTU, MTU + 1, 3 MTU + 5 and 5,000
                        bytes over 1 to 16 local SGEs (zero-length ones included),
                        each between Writes and Sends on the same QP, then one Read
                        of 1 MB + 3 bytes into 16 SGEs; ``random``: Reads, Writes
                        with and without immediate, Sends at random on 6 pairs (4
                        at enclosure-100g) both ways, 0 B to 256 KB (64 KB), both
                        policies, PSNs near the wrap, duplicated frames;
                        ``lossy_boot``: responses dropped at random and by rules (a
                        middle response, a last response), fails unless an implied
                        NAK was counted and a shortened ``READ_REQ`` seen
======================= ============================================================ ==========

``read_req`` checks, from the Transport document ("RDMA Read", "RDMA Read, requester"): the
model predicts each Read's one ``READ_REQ`` (span ``n = max(1, ceil(L / MTU))`` PSNs, the next
request at ``p + n``), the responder's ``n`` response frames (opcode by position, PSN, offset,
length, MSN, payload from the source in the peer's memory, addressing) and the send CQE
(opcode READ, ``byte_len L``, status 0); every response frame is the requester QP's next
predicted response or one already sent (a duplicate Read answered from the table), compared
field by field; a resent ``READ_REQ`` inside a Read must be the shortened one (PSN ``p + k``,
address ``+ k x MTU``, length ``L - k x MTU``); the requester's memory along the WQE's SGEs is
checked byte for byte at the send CQE and at the end, with the guard bytes around each SGE
unwritten, and the CQE's write must be issued after every placement write of the Read is
answered; every response frame must be seen and every CQE once.

Every top-level test also compares the responders with the reference model's responder
prediction (``dv/env/model/omr_ref_resp.sv``), fed by every frame the link delivers: at the end
the duplicate, out-of-sequence, in-order, NAK and RNR NAK counters of each responder and the RX
drop counters (``MAC_ERR``, ``UDP_CSUM``, ``QP_STATE``, ``QPN`` and the total) must equal the
prediction, and the predicted responses (NAKs, RNR NAKs, duplicate ACKs, ACKs of packets with
the ack-request bit or filling a gap) must appear in order among each QP's ACK frames, with no
other NAK; a sequence-error NAK is an error at once for a QP whose request frames the link
never reordered, dropped or corrupted. These comparisons are skipped once a test abandons QPs
(resets) or a QP leaves the model (an RNR NAK, a Send or Read request), and in tests that read
no counters at the end (``rx_*``, ``regs_check``, ``read_*``), which judge B's responses
themselves. Every targeted rule of the link model must fire.

The runs of this round's features (``send_*``, ``retx_*``, ``tput_sr_loss_enc``, ``read_*``)
switch the environment to the features they need, and every run does so when the RTL under test
has them (the environment looks for the definitions the units add to ``omr_defs.vh``:
``OMR_RWQE_SLOT_W`` for the receive-WQE path, ``OMR_TMR_NOW_W`` with ``OMR_EVT_RETX_LSB`` for
retransmission): ``enable_recv()`` (the responder serves Send; a Write with immediate's receive
CQE carries its receive WQE's wr_id, where an RTL without the receive-WQE path gives 0) and
``enable_retx()`` (the scoreboard
accepts resends: a request frame is either the next PSN never sent of its connection, in the
model's order, or a PSN already sent, compared field by field with its prediction, the
ack-request bit judged only on last packets; the model lets a message that needs a receive WQE
wait for one posted later; the responder model keeps predicting a QP through an RNR NAK, which
starts a NAK episode). A run in which the scoreboard saw a resend runs check_frames.py without
``--sequence`` (a resend breaks the PSN progression it checks; the scoreboard checks the order
of new PSNs instead). Error
completions (``retx_exhaust``, ``send_rnr``): every WQE of the victim QP, signaled or not,
completes with an error CQE, the first with the cause and the rest with WR_FLUSH, compared in
every field but byte_len; its packets may stop anywhere and its destination must be unwritten
or correct.

Error, recovery and ordering cases
----------------------------------

One run per case, each reproducing a defect's input and judging the specification's outcome
(expected values from the scoreboard, the reference model or the rule itself); a failure names
the cause.

=================================  ==============================================================
Run                                Case and check
=================================  ==============================================================
``read_dup_release_*``             a duplicate Read response after its Read's release: the next
                                   WQE (a Send, every copy lost) must end with status 6, never 0
``park_recreate_a/b_boot``         a QP parked on its Read fence (a) or send window (b) errs and is
                                   created again: its next doorbell is served
``retx_arm_lost_boot``             ACKs held while a turn is planned: every WQE completes by timeout
                                   and replay (a timer check within 256 cycles of an arm required)
``retx_exhaust_many_boot``         retry exhaustion on more QPs than ACK-handling jobs: every QP
                                   flushed with status 6, the other pairs complete
``read_long_loss_boot``            one lost response of a 30-response Read: one recovery episode,
                                   the Read completes
``read_long_linerate_enc``         a 256 KB Read whose responses arrive at line rate, loss-free:
                                   completes with no ``BUF_FULL`` drop
``read_long_loss2_boot``           a lost response whose replay loses it again: two shortened
                                   ``READ_REQ``\ s, the Read completes before one timeout
``read_long_linerate_loss_boot``   a 16 KB Read at line rate with the loss2 case: responses
                                   merged into jobs, two replays, completes
``read_fence_sr_boot``             a selective-repeat replay before a Read: nothing after the Read
                                   leaves while it is outstanding
``sr_rnr_resend_boot``             a 4-packet Send under selective repeat answered by an RNR NAK:
                                   completes after the RNR wait, not one timeout per packet
``tput_64b_db_enc``                64-byte Writes on 256 QPs, one doorbell each from a pipelined
                                   AXI4-Lite manager: at most 5 cycles per packet (Targets)
``resp_serr_multi_*_enc``          scatter write errors on several QPs at once: one NAK 0x63, the
                                   error state, ``rsp_err`` and status-8 receive CQEs per QP
``rwqe_slot_leak_boot``            receive-WQE slots of abandoned Sends and of QPs created again
                                   are taken back: a new QP's Send completes
``rwqe_slot_live_enc``             16 open Sends whose requesters wait (one SEND_LAST resent
                                   30,000 cycles later) keep their slots: a 17th QP's Send is RNR
                                   NAKed until one completes; no flush CQE, no NAK 0x61
``send_sr_resync_boot``            Send packets past the receive buffer while the open message
                                   resynchronizes: nothing written outside any buffer
``resp_err_cqe_boot``              a status-8 receive CQE: byte_len 0, flags 0x02, immediate 0
``read_after_write_boot``          a Read right behind a Write of the same bytes, write responses
                                   600 to 900 cycles late: the Read returns the Write's bytes
``read_gather_err_boot``           a Read response's data read fails: NAK 0x63, the QP in error,
                                   event {4, 8, QPN}
``resp_recreate_psn_boot``         out-of-sequence packets to a QP created again with a new epsn:
                                   NAKs with the new e, and no false checker report
``resp_recreate_rwqe_*``           a QP errs (NAK 0x61 to its Write) after a Send, with its next
                                   receive WQE posted, and is created again with the same RQ ring:
                                   Sends land in the new WQEs' buffers with their wr_ids
``read_recreate_*``                Reads of a QP created again (reset word 0, the whole line in
                                   reset, ready-to-send): a duplicate is answered with the new
                                   life's bytes (``_enc``, ``_boot``; ``_wrap_boot`` with the
                                   table's ring wrapped between the lives); a duplicate at a PSN
                                   only the earlier life used gets no response and counts as not
                                   found (``_old_boot``); a word-0 write in ready-to-send (class
                                   changed) keeps the Reads answerable (``_live_boot``); a
                                   re-creation while a 64-packet response is sent stops it
                                   (``_stop_boot``)
``read_reset_stop_*``              a QP's word 0 written with the reset state while its 48-packet
                                   Read is sent and three more are queued: at most the TX frame
                                   builder's read-response frames plus 6 more of it, none of the
                                   queued ones, another QP's Reads all answered; duplicates of the
                                   earlier life unanswered after the QP is created again
``read_recreate_race_*``           a Read of the earlier life inside the responder's slots (its
                                   context fill after the notice) or in the table's input FIFO
                                   when the reset write is taken (corner judged by probes): never
                                   answered; the new life's Read and its duplicate carry the new
                                   bytes (``_early_boot``: created again before that Read retires)
``resp_recreate_wb_*``             an earlier-life Send waiting for its receive WQE while the QP is
                                   created again (12 delays): words 10 and 12 stay as firmware
                                   wrote them and the new life's first Write is ACKed
``retx_recreate_boot``             the new life's first resend no earlier than its timeout (the
                                   earlier life's timer link hands out no check)
``resp_recreate_serr_boot``        an earlier-life scatter write error answered after the
                                   re-creation: no error state, no NAK
``ack_recreate_flush_boot``        an earlier-life ACK job and flush finishing after the
                                   re-creation: words 9 and 15 as firmware wrote them, no CQE
``seg_recreate_*``                 a requester QP reset and created again during a 128-packet
                                   turn (new rings; ``_same``: the same ring, index 0 rewritten;
                                   ``_enc``): no earlier-life packet command after the reset
                                   notice but the one presented, words 6 to 8 as firmware wrote
                                   them, the new life's Write from its initial PSN completes;
                                   ``_ctrl``: the reset after the earlier turn ended
``txb_recreate_boot``              frames of the earlier life queued in the TX frame builder (MAC
                                   ready held low) at the reset: none sent after it, a gather
                                   error of the earlier life reports no QP error on the new life
``desc_recreate_boot``             a WQE request of the earlier life waiting on its refill at the
                                   reset: the new life's WQEs come from its own ring (wire and
                                   CQE wr_id)
``cmpl_recreate_*_boot``           a QP error of the earlier life inside the completion unit at
                                   the re-creation, its context write (``state``, known failure:
                                   the probe holds its acceptance across the whole re-creation)
                                   or its flush (``flush``, known failure: the presented flush is
                                   still handed over, and dropped) held by the probe: the new
                                   life stays ready-to-send and its WQEs complete successfully
``rdq_recreate_boot``              a Read response of the earlier life accepted, its placement
                                   waiting for its WQE read at the reset: nothing written to the
                                   earlier Read's buffer after it; the new Read at the same SQ
                                   index lands in its own buffer
``rx_cut_boot``                    an RX frame cut by ``mac_rst`` after 1, 2 or 3 beats: one
                                   ``MAC_ERR`` drop each time
``aeq_full_*_boot``                a full on-chip event queue (QP errors, the other QP against a
                                   baseline run; context read errors), a ring with room and a ring
                                   with CQE write errors: flushes and other QPs go on, events lost
                                   only when full
``ctx_poison_boot``                context write-backs failing on ten QPs: none of them sends or
                                   completes again
``ctx_poison_fill_boot``           context fills failing on 11 QPs: none is filled from DRAM, sends
                                   or completes once DRAM answers; a QP created again runs
``ctx_poison_set_*``               context fills failing on six QPs of one set (more than its
                                   ways), a doorbell each, never rewritten: another QP of the set
                                   and one of the next set complete four Writes each, the six send
                                   nothing
``unit/ctx_cache/*poison_many*``   fills failing on more QPs of one set than its ways (16 of 4, 6
                                   of 2): the set's other QPs are read and written, the poisoned
                                   ones never filled again; write-backs failing every attempt on
                                   more QPs than write-back entries (36, 48): every eviction still
                                   starts its write-back
``rdsmoke_naks_boot``              Reads on a loss-free link: ``nak_count`` stays 0
``unit/ack_handler/chk_read_*``    a timer check after its QP's job read the context and after a
                                   later ``next_psn`` write: the timer keeps running
``unit/desc_cache/*cwait*``        WQE requests waiting for a refill credit: woken in order
``unit/doorbell_sched/cache_*``    the scheduler's class cache (both configurations): a cached
                                   QP rung while others wait is queued in its class with no
                                   context read; a miss is read once and cached; QPs of one entry
                                   evict each other and keep their classes; a class written by
                                   firmware is served from the first turn after the write
=================================  ==============================================================

Corner cases of the specification
---------------------------------

=============================================== ===============================================
Corner case                                     Where
=============================================== ===============================================
message lengths 0 B to several MB               ``write_imm`` (0, MTU +- 1), ``write_random``
                                                (0 B to 256 KB), ``write_random_long_boot`` (up
                                                to 4 MB)
1 to 16 SGEs, zero-length SGEs                  ``write_basic_16sge``, ``write_random``
MTU 256 to 4,096 (1 KB in boot-25g)             ``write_random`` (random per pair),
                                                ``write_imm`` (512), ``lat_doorbell`` (4,096)
PSN wrap inside a message and at its start      ``write_random`` (initial PSNs within 40 of
                                                2^24 on about half the QPs)
PSN wrap inside a selective-repeat window       ``write_random``: pair 9/11 starts at
                                                0xFFFFFC and the frame of PSN 0xFFFFFF is held
                                                back behind PSN 0
many QPs at once                                ``write_random`` (12 pairs, both directions),
                                                ``tput_*`` (64 to 1,024 pairs)
an ACK arriving in the cycle its timer fires    ``retx_gbn_boot``, ``retx_sr_boot`` (fail
                                                unless reached): the probe bound into the ACK
                                                handling (``dv/tests/top/omr_tb_probes.sv``)
                                                counts the cycles in which ``s_rxrsp_hdr_valid``
                                                and ``s_tmr_fire_valid`` are both high with the
                                                same QPN (an ACK presented in the cycle its QP's
                                                timer fires, whichever is taken first); without
                                                the timer stream in the RTL the probe is not
                                                bound and the runs fail. Stimulus: after the
                                                random traffic a race phase sets A's
                                                ``RETX_TICK`` to 4 cycles and runs one-packet
                                                Writes on four loss-free pairs, so their timer
                                                checks come every few tens of cycles while
                                                their ACKs arrive
PSN wrap inside a selective-repeat window with  ``retx_sr_boot`` (fails unless reached): pair
a loss inside it                                9/11, initial PSN 0xFFFFF0, a 32-packet Write,
                                                PSN 0xFFFFFE dropped by a rule; reached when its
                                                resend is seen on A's TX after a PSN past the
                                                wrap was sent; exactly one resend required
a context write-back racing a new miss on the   context cache unit test (``ctx_race``); at the
same QP                                         top level ``tput_ctx_miss`` evicts, without a
                                                directed race
a duplicate Read while its response is sent     ``read_dup_boot`` (fails unless reached): the
                                                duplicate READ_REQ's last beat went into B with
                                                at least one and fewer than all of the Read's
                                                response frames seen on B's TX stream
retry exhaustion while other QPs complete       ``retx_exhaust_boot``
the read-request table full                     ``read_resp_boot``: RNR NAK at the first Read
                                                refused, none for those behind it
a receive WQE posted after the RNR NAK          ``send_rnr_boot``
PSN 2^23 behind and 2^23 - 1 ahead of e         ``rx_protocol`` (duplicate and out of sequence)
runts of every length after other frames        ``rx_runt``
reset cutting AXI4-Lite and AXI4 in flight      ``write_reset_cut`` (checked to have cut them)
an SLVERR in mid-gather while other QPs' CQEs   not reached at the top level: error completion
are bound for the same CQ                       is not built; the DMA engine unit test injects
                                                SLVERR and DECERR
=============================================== ===============================================

Cover points
------------

``omr_top_cov`` (``dv/env/cov/``), sampled in every top-level test:

- ``cg_msg``: WQE opcode (Write, Write with immediate, Send, Send with immediate) x MTU (256 to 4,096) x SGE count (0, 1,
  2, 3-6, 7-10, 11-14, 15-16), one sample per posted message;
- ``cg_pkt``: packet opcode (Write and Send: first, middle, last, last with immediate, only,
  only with immediate) x MTU, one sample per request packet seen on the wire (its first
  transmission);
- ``cg_resend``: resends on the wire x retransmission mode x first packet of its message or
  not, one sample per resent request packet;
- ``cg_psn``: PSN wrap (none, inside a message, at a message start) x retransmission mode;
- ``cg_ack``: ACK and NAK kinds (ACK, RNR NAK, sequence error, invalid request, remote access,
  remote operational), one sample per ACK frame on the wire;
- ``cg_ctx``: context cache hits, misses and evictions (none, some), from the counters at the
  end of a test.

Verilator's ``get_coverage()`` returns 0, so each test also prints one ``COVER <bin>: <count>``
line per bin it reached; a build with ``--coverage-user`` writes the covergroup bins to
``coverage.dat``.

Targets
-------

The measurement tests print one line per figure, ``MEASURE <name> <figure> <unit> target <op>
<value> : met|MISSED (<samples> samples)``. A missed target fails the run; a run with fewer
samples than the test needs (every ACK or doorbell it times, every frame it expects) fails with
``MEASURE_SAMPLES``, so that a run that measured nothing cannot pass on the figure its empty
counters give. A missed target stays in the suite as a known failure (signature ``MISSED
<name>``) and in the README's known issues with its figure. The targets are the
specification's (requirements, Targets), at enclosure-100g:

- ``lat_doorbell_0B``: doorbell to first TX beat, at most 40 core_clk cycles plus one memory
  read latency (specified with descriptor and context hits). A fresh doorbell never finds its
  WQE in the descriptor cache (the cache learns of a WQE only from the segmenter's request after
  its doorbell), so the case measured is a zero-length Write with its context warm; its one
  memory read is the WQE refill that the doorbell starts. The 64-byte Write (WQE read and
  gather) is printed without a target;
- ``lat_ack``: last RX beat to the first beat of the ACK, at most 60 core_clk cycles;
- ``tput_4k_64qp_tx_idle``: TX idle on under 3 % of the mac_clk cycles in which the MAC is ready
  and request packets remain;
- ``tput_64b_256qp``: at least one packet every 5 core_clk cycles, each QP's doorbell written
  back to back while the block sends;
- ``tput_ctx_miss_ratio``: throughput with 1,024 QPs against 512 context entries at least 90 %
  of the all-hit case;
- ``tput_sr_loss_goodput``: selective repeat with one drop per 1,000 request frames (frames
  1,000, 2,000, ... of the phase dropped by targeted rules), goodput (payload bytes over the
  time from the doorbells to the last message complete) at least 90 % of the loss-free
  selective-repeat phase's, over at least 1,000 4 KB Writes; the Go-Back-N figure under the
  same drops is printed beside it in the MEASURE note (no target).

Two tests measure functions of the specification rather than its Targets, and fail on a miss
(printing ``MEASURE <name> <figure> ... : met`` or ``MISSED``):

- ``rate_limit`` (Segmenter, "Rate limiter"): each limited QP's frame bytes on A's TX stream
  per core_clk cycle (the least-squares slope of its cumulative frame bytes over its frame start
  times, in a steady-state window from 6,000 cycles after the first frame to the last frame of
  the QP that runs out first) within 2 % of rate / RATE_TICK, with at least 20 frames in the
  window. Every frame carries the fixed 74-byte header and the 4-byte CRC trailer the limiter
  charges, so frame bytes are charged bytes. The unlimited QP must get at least the rest of the
  nominal line (25 Gb/s at boot-25g, in frame bytes per cycle, minus the three settings).
  The figures are per core_clk cycle and the rates lie well below either line, so boot-25g
  measures the function at the least simulation time; ``rate_limit_enc`` runs at RATE_TICK 16
  (4, 6 and 8 bytes per cycle) because its 4,174-byte frames at 1 to 2 bytes per cycle leave
  fewer than 20 frames in the window;
- ``sched_drr`` (Doorbell scheduler, "Arbitration", "Hand-out, freeze and step"): each class's
  share of the packets on A's TX, in the window from the first 10 % of the frames to the last
  frame of the first QP to run out (every class backlogged), within 0.02 of quantum / sum of
  quanta: deficit round-robin keeps a class within one round (the sum of quanta, 10 packets)
  of its share and the charge lags by the turns in flight (8 segmenter slots at boot-25g, the
  4-entry hand-out FIFO and the decision register), 23 packets in a window of at least 1,500.
  Then, frozen, no frame leaves in 3,000 cycles after six QPs are rung; each of 12 steps lets
  exactly one frame (one turn of one packet) through, from the head of its class list (doorbell
  order, re-queued at the tail); a 13th step with nothing queued lets none through.

``sched_cls_change`` (Doorbell scheduler, "Class cache" and "Arbitration") checks a rule, not a
measure: X and W have sent one Write each, so the scheduler's class cache holds their classes (1
and 0; no other QP of the run uses their entries, QPN mod 8), when firmware rewrites word 0 with
classes 0 and 1; they are then rung with Z (class 1) behind 20 class-1 QPs of 10 one-packet
Writes each. With quanta 0:1:1:1, class 0 is served only while class 1 has no QP ready: in the
window to the last frame of the first class-1 QP to run out (at least half of their frames), W
and Z must send and X must not. With the QP notice's invalidate removed in a copy of the
scheduler the run fails (X sends at frame 29 of a 143-frame window, W only at frame 183).

Unit tests
----------

``dv/tests/unit/<unit>/`` holds a testbench of its own for the hardest units and for the common
cells: ``ctx_cache``, ``desc_cache``, ``dma_engine``, ``responder``, ``doorbell_sched``, ``ack_handler``,
``key_unit``, ``rdrsp`` and the
common cells (arbiters, FIFOs, multi-queue, priority encoder, RAM wrappers, skid buffer,
synchronizers, checksum tree, CRC-32, Toeplitz hash, clock gate), and ``dv_selftest``, which
runs the environment without the DUT (:doc:`verification`, "Self-tests of the environment").

Requester ACK handling (``ack_handler``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_ack_handler`` (``CONFIG`` 0 and 1 with the unit's defaults: 32 or 4 job slots, 4 KB or 1 KB
``MAX_MTU``, 8 segments per re-read, 4-entry output queues) runs ``omr_ack_handler`` with its
bound checkers and those of its cells. The test plays the segmenter and register file (WQEs of 1
to 5 segments written into each QP's send queue in DRAM, opcodes 0 to 4, lengths 0 to 4 MTUs,
random signaling, ``nseg`` 0 now and then; ``next_psn`` and ``sq_pi`` raised in the context), the
peer (cumulative, partial, duplicate and stale ACKs with their MSN, sequence NAKs, codes above 3,
RNR NAKs, remote error NAKs, Read response headers with payload beats and reserved syndromes),
the timer (fires of both kinds, stale ones too), the completion unit's error path (on each
``qperr`` the QP's state set to error and a flush with the cause; a later doorbell flushed with
status 3), the context cache (random latency, out of order across QPs) and the DMA read client
(``ack_mem``: DRAM holding the send queues, random latency and ready, data in request order,
``err`` on demand), with random ready on every output. PSNs start within 30 of 2^24 and SQ
indices within 12 of 2^16 on most QPs; MTU codes 0 to 5 (clamped as the segmenter does). The
reference model (``ack_model``) is written from :doc:`units/ack` and the streams of
:doc:`architecture`, never from the RTL.

Checks: each context write (mask of words 9 and 15, every bit) against the outcome the document
defines for a job, computed from the line the job read and the events it holds; as merges depend
on timing, the model searches the QP's pending events for a split the document allows (jobs that
wrote nothing on the lines they read, then the writing job), keeps every place the events not yet
taken may start, and fails when none fits. Each send CQE (CQ, QP, ``wr_id``, length, opcode
0/2/4, status 0 or the flush's cause then 3, ``imm``, flags and ``wait_seq`` 0, ``wqe_idx``) in
per-QP order, once; each timer command (op and code) and QP error (status) in order after its
write; each wake after its write, merged ones with ``kick`` ORed, none spurious; one drop report
per response to a QP not in ready-to-send; ``s_ctx_rsp_ready`` and ``s_rxrsp_data_ready``
always high; re-read requests whole segments inside one ring, tags one per job; the header
taken before the fire presented with it; events 3, 4, 5 (MSN check, within bounds) and 6
against the model; at the end every posted WQE completed or flushed and ``una_psn`` at
``next_psn``. Where the document leaves a choice the model accepts each reading: the retry count
written on retry exhaustion; which merged NAK sets the job's kind (the last, or the first in the
decision table) and whose RNR code goes with op 2.

Runs (``tests.list``): ``random_enc``, ``random_boot``, ``random_bp_boot`` (heavy
backpressure); ``merge_enc``, ``merge_boot`` (fail unless a job held several events);
``retry_*`` (qperr 6), ``rnr_*`` (RNR waits, qperr 7, limit 7 infinite), ``remote_*`` (qperr
9, 4, 5), ``axierr_*`` (qperr 8), each reached or failing; ``flush_*``; ``race_*`` (an ACK and
a fire of one QP presented in the same cycle, and merged); ``msn_boot``; ``wrap_*`` (every QP
at the wrap); ``tput_enc``, ``tput_boot``: ``MEASURE ack_rate``, first ACK accepted to last
write-back per ACK, one one-packet WQE per QP, context hits of 8 cycles, 20-cycle DRAM, against
at most 5 cycles (the specification's 64-byte Write rate: one packet, hence one ACK, every 5
cycles); a miss fails.

Shown to fail: with one line of ``omr_ack_decide`` changed in a copy of the tree (retry
exhaustion one retry early, ``>=`` for ``>``), ``retry_boot`` and ``random_bp_boot`` fail
(``ACK_WRITE``), run with the diagnostic knobs ``+diag_flush_una +diag_wake_prog`` (which take
the RTL's reading of the two points where it differs from the document, listed in the known
failures) and passing with them on the unchanged tree.

Doorbell scheduler (``doorbell_sched``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_doorbell_sched`` (``CONFIG`` 0: 16,384 QPs, 32 turn entries, 32 lookups, 256 class cache
entries; 1: 64, 16, 8, 8) runs ``omr_doorbell_sched`` with its bound checkers and those of its
cells. The test plays the register file (doorbells; class writes, each followed by its QP notice
as the QP command sends it), the ACK handling (wakes), the segmenter (turn done of every reason,
the class as the context holds it or, on demand, as read before a class write) and the context
cache client (class lookups read word 0 when requested and answered in order after 3 to 10
cycles, or a latency the test sets); each class lookup read is counted with its QPN. The model
(``sched_model``, from :doc:`units/sched`) checks every hand-out: a cause under the rules per
event, the producer index, and (where the test asks) the class, allowing an old class only
within the class change rule's bound. The scheduler runs (``enc_s1``, ``enc_s2``, ``boot_s1``,
``boot_s2``) cover the rules, list order, freeze and step, ``cfg_enable``, DRR shares and random
traffic with resets (:doc:`units/sched`, "What was run").

The class cache runs (``+test=cache_<case>``, ``_enc`` and ``_boot`` each) count the reads of
each directed step exactly (each event ends before the next starts):

- ``cache_hit``: cached IDLE QPs rung while frozen: no read, each queued in its cached class; a
  cached QP in an idle scheduler: bypassed with its cached class, no read; two hits among two
  misses with lookups in flight (60-cycle reads): reads of the misses only, the four handed out
  in doorbell order; a wake of a cached PARKED QP: no read; a QP notice for a PARKED QP: a read
  while frozen, the bypass with class 0 and no read in an idle scheduler;
- ``cache_miss``: six QPs after the init walk: one read each, then none (filled by the turn
  done); a lookup result replaces the QP of another tag in its entry (that QP is read again); a
  miss in an idle scheduler: bypassed with class 0, no read, then cached by its turn done; after
  a reset every QP is read again;
- ``cache_conflict``: three QPs of one entry (entries 0, ``CC`` - 1 and a random one, the highest
  tag among them): each turn done and lookup result replaces the one before, each replaced QP
  is read again and every hand-out is in the QP's own class; a QP of another entry stays cached;
  a QP notice invalidates the entry whatever QP it holds, one of another entry does not;
- ``cache_change``: a class written with its notice for an IDLE cached QP: read again (or
  bypassed with class 0) and served in the new class; a write during a turn that read word 0
  before it: the turn done caches the old class, the QP is served once more in it (also through
  a re-queue, reason TOKENS), and in the new class after the first turn that starts after the
  write; a lookup read before the write: served once in the old class, then the new; a PARKED
  QP whose class is written: queued by its notice with a read, in the new class;
- ``cache_drr``: 64 QPs (at boot-25g all of them, eight to an entry), quanta 4:8:12:24, classes
  first cached wrong and then written with their notices; every turn ends DRAINED and the QP is
  rung again at once, so that every queueing goes through the cache; the classes of two QPs are
  swapped now and then. Every hand-out's class is checked, the packet shares over 3,000 turns
  must be within 0.02 of quantum / sum of quanta, and the reads are printed
  (``MEASURE sched_cc_reads``).

In every cache run a read of a QP whose entry its own turn done filled, with no QP notice, no
lookup response of another QP of the entry and no other fill since (nor a notice or response
within 64 cycles before that turn done), fails the run (``SCHED_CC_READ``).

Shown to fail: against the scheduler without a class cache (the bench without the
``CLS_CACHE_ENTRIES`` parameter) every cache run fails (``SCHED_CC_READS`` or ``SCHED_CC_READ``:
a read for each cached QP; the bypass of a cached QP with class 0) and the four scheduler runs
pass. In copies of the cache RTL with one line changed: a hit on the valid bit alone (no tag
compare) fails ``cache_miss_*``, ``cache_conflict_*`` and ``cache_drr_boot`` (``SCHED_CLASS``);
no fill from lookup results fails ``cache_miss_*`` and ``cache_conflict_*``; no invalidate by
the QP notice fails ``cache_conflict_*`` and ``cache_change_*``.

Key and translation unit (``key_unit``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_key`` (``CONFIG`` 0: 512-bit data, 128 keys, 256 pages; 1: 128-bit data, 16 keys, 32
pages; 4 walks and 16 request slots in both) runs ``omr_key_unit`` with the checkers of its
cells. The test plays the caller (lookups with random ready on the responses) and DRAM
(``key_mem``: the key table and page tables, random request ready, data in request order after
10 to 120 or 150 to 400 cycles, SLVERR on chosen entries). The model (``key_model``) is written
from :doc:`units/key` ("Lookup") and :doc:`data_structures` ("Key table entry", "Page table
entry"): the first failing check in the document's order, or the translation (contiguous, or
through the page table entry of the address's page, ``xlen`` to the end of the page), and
pass-through. Tables: three times as many keys as the key cache holds, at random indices of a
table four times larger, valid or not, random rights, tags and four protection domains,
contiguous or paged regions (up to 48 pages, a tenth of the page table entries invalid), some
ending at 2^64. Checks: every response by tag against the model (code, address, length; out of
request order allowed), none missing or unexpected; every table read against the lookups in
flight (a key read only for a lookup whose index is in range, a page table read only for one
that passed every key check on a paged entry, never a second read of an entry while one is in
flight, tags below ``WALKS``, lengths 32 and 8); events 4 to 7 against the reads and responses
seen; no read and no event in pass-through. Phases: pass-through, random lookups at both
latencies, one lookup of each code 1 to 9, invalidations (ops 0 to 3 after entries changed in
memory, each followed by lookups that must see the new entries; op 3 under traffic). The run
fails unless four reads were in flight at once, every code 0 to 9 was answered, every cache hit
and miss event pulsed and a key and a page table entry were read again while valid with no
invalidation between (evicted). Runs: ``enc_s1``, ``boot_s1``, ``boot_s2``.

Shown to fail, each with one line of the unit changed in a copy of the tree (``boot_s1``): the
bounds compare ``V + N > S + L`` taken as ``>=`` (``KEY_RSP``: a zero-length access at the
region's end refused with code 6), and entries read with an error written into the cache
(``KEY_RSP``: a later lookup of the key granted instead of code 8).

Retransmit timer wheel (``retx_timer``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_retx_timer`` (``CONFIG`` 0: 16,384 QPs, 1,024 slots, ``LINK_K`` 8; 1: 64 QPs, 64 slots,
``LINK_K`` 4; 4 check FIFO entries, as ``omr_top`` sets them; runs with 16 slots, ``LINK_K`` 2
and 2 entries) runs ``omr_retx_timer`` with its bound checkers. The test plays the segmenter
(arms with a timeout code) and the ACK handling (link commands for ``2^k`` ticks, checks
answered by links, check ready). The model (``tmr_model``, from :doc:`units/retx`) arms a QP at
a link that finds it not armed and expects its check in ``t + L P .. t + (L + 1) P`` plus the
pipeline, ``L = 2^min(k, LINK_K)`` ticks of ``P`` cycles, never early; the end widened by the
stalled check cycles, lost ticks (event 2), a tick of 0, and 2 cycles per armed QP of walk. A
link of a QP with no check outstanding must be taken, one of a QP whose check is not yet near
must be dropped; in between (the walk step that unarms the QP is not visible) either is allowed,
and the drop event (event 1, 2 cycles after the link) tells which. Checks: every check (QPN,
window) matches a link, none lost, none doubled; at most one of arm and command accepted per
cycle; readies low until ``init_done`` and never held over 12 cycles (not even with the check
FIFO full); the check stream's protocol; the tick position (one step per tick of the setting, no
step while the tick is 0); events 0 and 1 against the model's checks and drops.

Runs: ``basic``, ``relink`` (every check answered by a link, exponents also above ``LINK_K``;
arms and links of armed QPs), ``slot_wide`` (many QPs in one slot at a 512-cycle tick),
``slot_walk`` (more entries in a slot than a tick walks), ``long`` (exponents above ``LINK_K``
up to 30, fails unless such a check came), ``tick`` (4, 16, 7, 64, 5 cycles, each phase started
idle), ``stop``, ``bp`` (check ready low for 3,000 and 400 cycles, arms and links going on;
fails unless the stall outlasted the FIFO and event 3 pulsed), ``same`` (an arm and a link for
one QP presented together; links around the QP's check, fails unless both outcomes, dropped and
taken, were seen), ``random``; each ``_enc`` and ``_boot``, plus ``random_small_boot`` and
``bp_small_boot``, and ``basic_t64_*``, ``relink_t64_boot``, ``same_t64_boot`` at a 64-cycle
tick (at 8 cycles the visit-to-check pipeline hides a check one tick early).

Shown to fail, with one line of ``omr_retx_timer`` changed in a copy of the tree (boot-25g): the
link slot one tick short (``cur + 2^k`` instead of ``cur + 2^k + 1``) fails ``basic_t64_boot``
and ``relink_t64_boot`` (``TMR_FIRE_EARLY``) and passes ``basic_boot`` at an 8-cycle tick.

Trace buffer (``trace``)
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_trace`` (``DEPTH`` 256, boot-25g; 4,096, enclosure-100g) drives the seven sources and the
register port of ``omr_trace``. The model (``trc_model``, from :doc:`units/trace`) takes each
cycle's events and register write and keeps the input registers, the ring, the state, the write
and trigger indices and the counts. Each round programs random QPN and opcode filters (values
from small sets so that they hit), a trigger (sometimes none), pre- and post-trigger depths
(sometimes 0 or past the ring), a partial-strobe write, starts, drives event phases from idle to
every source every cycle, sometimes forces the trigger or stops early; then reads the status
registers and every ring entry and compares them with the model, while events keep coming
(ignored outside a capture). The run fails unless some round triggered, some reached DONE and
some record was lost. Runs: ``trace_boot``, ``trace_boot_s2`` (16 rounds each), ``trace_enc``
(4 rounds).

Shown to fail, with one line of ``omr_trace`` or ``omr_trace_src`` changed in a copy of the
tree: the trigger without the pre-trigger condition, the post-trigger end one record late, the
wrapped flag never set, an input register not reloaded in the cycle it is written, and a loss
counted whenever the register is full, each fail ``trace_boot`` and ``trace_boot_s2``. A QPN
filter that also passes QPNs with bit 2 set (so QP 4's requests are recorded) fails
``top/trace_boot`` (``TRC``: trigger index 8, expected 5).

Raw-queue RX steering (``raw_steer``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_raw_steer`` (``CONFIG`` 0: 64 raw queues, 128 table entries, ``MAX_MTU`` 4096, 9-bit tag;
1: 4, 16, 1024, 6, as :doc:`units/raw` gives them) runs ``omr_raw_steer`` with its bound
checker. The model (``raw_model``, from :doc:`units/raw`) classifies each header record from its
bytes, length and error flag in the document's order, hashes it with the testbench's own
Toeplitz (``raw_toeplitz``, written from the Microsoft RSS definition, not from
``omr_toeplitz``) and looks the queue up in
its active table; it keeps the staging and active key and table, written and committed in the
cycle the unit accepts the write. Before any expected value is computed, the testbench's hash is
checked against the ten published IPv4 figures of the RSS verification vectors (with and without
ports), typed in. Checks: every result (class, raw flag, hash, queue, tag) exactly 5 cycles after
its record, in order, none missing or extra; every read one cycle later against the staging copy
(reserved words 0, the commit status, the old word when its write is accepted in the read's
cycle), the read data held between reads; ``s_reg_wr_ready`` low in the 4 cycles after each
commit and in reset, high otherwise; each class 0 to 5 produced at least 20 times.

Records are random frames of every kind: the transport's UDP port (also first fragments), UDP
on other ports, TCP, other IPv4 protocols, first, middle and last fragments, other EtherTypes
(ARP, IPv6, LLDP, a second 802.1Q tag, random), malformed IPv4 (version, IHL below 5), frames
cut at any byte, MAC errors, too long (at the limit and past it), 802.1Q tags on 30 %, IPv4
options, random bytes past the length, lengths beyond the 82 presented bytes.

Runs: ``vectors`` (the verification key committed; TCP, UDP and other-protocol frames of the
published vectors, tagged, untagged, with options: each hash also compared with its published
figure), ``reset`` (reset values read back and used), ``random`` (a random key and table,
idle cycles, the transport port changed between phases with the pipeline empty), ``b2b_boot``
(back to back), ``rewrite`` (back-to-back records while the table, some of its words or the key
are rewritten and committed, words left uncommitted for a while, commits back to back; fails
unless records in a commit's cycle and in the next one had old and new results that differ,
each side at least once, and unless the two read corners above were reached), ``resets``
(resets under traffic and rewrites: results of records before a reset not expected); each
``_enc`` and ``_boot``; ``rewrite`` again with other parameters inside the document's ranges,
``wide_boot`` (256 queues, 4 entries, ``MAX_MTU`` 256, 16-bit tag) and ``narrow_enc`` (2
queues, 128 entries, 1-bit tag), ``boot_e128`` (4 queues, 128 entries, since made
boot-25g's own table size, the requirements' 128) and ``boot_e16`` (4 queues, 16 entries). The
first 14 runs passed against ``omr_raw_steer`` before the table size change; ``boot_e16`` was
added with it.

Shown to fail, each with one line of ``rtl/raw`` changed in a copy of the tree (boot-25g, the
five modes at seed 3): the active table loaded one cycle early (``rewrite``, ``resets``:
``RAW_QUEUE``) and the active key one cycle late (``rewrite``, ``resets``: ``RAW_HASH``); a first
fragment taken as carrying ports (``RAW_CLASS``; survived until the generator made first,
middle and last fragments); the too-long limit one byte short (``RAW_CLASS``); the ports hashed
for class 3 (``RAW_HASH`` in every mode but ``reset``, whose key is 0); a reserved word read as
1 and the commit status read as 0 (``RAW_RD_DATA``); 5 busy cycles after a commit
(``RAW_WR_READY``).

RDMA Read responder (``rdrsp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_rdrsp`` (``CONFIG`` 0: ``QPN_W`` 14, 256 entries; 1: ``QPN_W`` 6, 16 entries; margin 6 in
both) runs ``omr_rdrsp`` with its bound checkers and those of its cells. The test plays the
responder (new and duplicate Reads pushed only while ``s_rdreq_ready`` is high, new ones only
with ``rdreq_room`` 1; the placement's action counts), the DMA engine's scatter write responses
(either every count reached, or actions queued 1 to 8 cycles after they are taken and 0 to 3
write requests each answered 10 to 400 cycles later, the 16-bit counts starting near their
wrap), the register file's QP notices, and the TX frame builder (random ready on commands and
slices, independently, or held, or let through a given number of handshakes). The model
(``rdrsp_model``, from :doc:`units/rdrsp` and :doc:`transport`, RDMA Read) keeps the table in
ring order, the send queue and the entry being sent; it decides each duplicate when the design
reports it (event 1 or 2), in push order, and accepts a restart within the few cycles by which
the design decides before it reports; when nothing is being sent, the head of the send queue
counts as loaded. A notice ends the QPN's entries as "QP notice" states: a queued entry never
sent, the entry being sent completing only the packet it offers in the cycle the notice is
served. Checks: every packet's command (QPN, opcode, PSN, flags, MSN, offset, length, key,
immediate, payload length, slice count, destination bundle) and slice (address, length, last)
against the recorded Read; packets in PSN order per pass and passes in send-queue order; no
packet of a waiting entry before the write responses its wait count asks for; each duplicate's
answer or drop; events 0 to 3 against the model's counts; the room level against the model
while the outputs are held (falling after ``ENTRIES - 5`` Reads).

Phases: ``basic`` (lengths 0, 1, MTU - 1, MTU, MTU + 1, 3 MTU and random, every MTU code, PSNs
across the wrap), ``bp``, ``dup_idle``, ``dup_q`` (start lowered, not raised), ``dup_send``
(held at packet ``m``: before ``m``, at and after it, with the command taken and the slice not,
at the last packet, two duplicates), ``dup_miss`` (no entry, outside the range, reused entry,
the margin after a whole ring), ``room``, ``order`` (write responses 50 to 400 cycles late),
``notice`` (idle, queued, sending, half a packet, random cycles, ready-to-send, the
Read-ordering wait, a restart pending, back to back, look-up in its match, candidate and
evaluation stages of the same and of another QP, a new Read of the QPN pushed 2 cycles before
to 2 after the notice (ended up to the notice's cycle), a new life at the same PSN answering its
duplicate from its own record, also with the earlier entry at the higher index, and a PSN only
the earlier life held dropped; each case printed ``CASE <name>: pass`` or ``FAIL``),
``random`` (600 operations: new Reads, duplicates of idle, queued and sending entries and of
none, notices of every state, ready and ordering lag changed every 40), ``reset`` (the block
reset for 2 to 8 cycles three times with entries queued, one being sent and duplicates in their
look-up; nothing of before a reset may come out after it; then traffic checked in full) and
``dup_boundary`` (a
second duplicate of the entry being sent decided in the cycles around the first one's restart;
not in the default list).

Runs: ``boot_s1`` to ``boot_s3``, ``enc_s1``, ``enc_s2`` (every phase but ``dup_boundary``),
``notice_boot``, ``notice_enc`` (``notice`` alone), ``dup_boundary_boot``,
``dup_boundary_enc``. Each takes 1 to 3 s. ``dup_boundary_*`` fail: a second duplicate decided
in the cycle the packet in progress completes and the first one's restart is applied is kept and
applied one packet later, so the packets between the two PSNs are not sent again after the first
duplicate (:doc:`transport`, RDMA Read, "Duplicate Read": none is lost); the same happens on the
design before the QP notice, and in the random phase of ``enc`` at seed 28.

Shown to fail, in copies of the tree: with the notice input tied off inside ``omr_rdrsp``, every
run fails, and ``notice_boot`` and ``notice_enc`` report every ending case as FAIL (the
ready-to-send case passes); with one line changed: the engine's end input tied off
(``RDRSP_NOTICE``), no end of a look-up by the notice (``RDRSP_DUP``), the Read-ordering gate
removed (``RDRSP_READ_ORDER``), no restart request (``RDRSP_RESTART`` and a stuck
``dup_send``), no margin drop (``RDRSP_DUP``); a new Read taken in the notice's cycle left valid
is caught by the bound checker first.

What was run
------------

The runs of Send, retransmission and the Read responder (``send_*``, ``retx_*``,
``tput_sr_loss_enc``, ``read_*``), on this tree (boot-25g built from the commit that switches
the environment by the RTL's definitions; enclosure-100g from the one after it; later commits
change only formatting, the MSN judging of ``retx_random``'s selective-repeat pairs and its
wrap pair's timeout code): every one fails with the signature listed in
``dv/tests/known_failures.txt`` (KNOWN), beside ``write_basic``, ``write_imm``,
``write_random``, ``write_loss``, ``write_dup_reorder``, ``rx_refuse`` and ``sim_write`` at
boot-25g and ``write_basic_enc``, which passed, and ``write_imm_multiseg_enc``, KNOWN. Against
the designs, in scratch merges not kept (this tree with one design branch, or with the
retransmission pair whose timer streams and wake ``kick`` were connected by hand):

- Read responder: ``read_dup_boot`` passed (the duplicate reached after 1, 2 and 3 responses,
  each time restarted as the Transport document says); ``read_resp_boot`` passed its single,
  pipelined and Write-after-Read phases and failed in the table-full burst on a
  sequence-error NAK after the RNR NAK (that branch alone has no NAK episode after an RNR
  NAK; the receive-WQE branch adds one); the responder's PSN checker had to be relaxed for
  Reads in the scratch copy (it expects e + 1 after an accepted READ_REQ, the specification
  e + n);
- receive-WQE path: ``send_random_boot`` passed; ``send_basic_boot`` failed on a
  sequence-error NAK on a loss-free link; ``send_rnr_boot`` needs retransmission as well;
- retransmission (timer wheel and ACK handling): ``retx_gbn_boot`` delivered every message
  byte-exact through about 3,000 resends, each compared with its prediction, and failed on a
  send CQE built from unwritten send-queue memory and on the ACK/timer race not reached (69
  timer fires and 1,043 ACKs; 153 and 1,248 with timeout code 1; 127 and 1,795 with 4 pairs,
  timeout code 1 and the B to A direction delayed by 1,200 mac_clk cycles, ``+lat``, where every
  message completed; with 8 pairs and ``+lat=600`` the run also stopped with 8 messages
  outstanding, not analysed); ``retx_sr_boot`` delivered
  every message byte-exact through 272 resends and reached the PSN wrap inside a
  selective-repeat window with a loss (one resend of the lost packet), failing only on the
  ACK/timer race (211 fires, 693 ACKs), but the lost packet was resent only at the pair's
  timeout, not on its sequence-error NAK; ``write_random`` there failed on a sequence-error
  NAK on a loss-free link. ``retx_exhaust_boot`` needs the error path as well.

With the timer's fields in context word 15 (the wheel keeping only the armed bit and the link),
the ``RETX_TICK`` register and the race phase of ``retx_random`` (boot-25g, built from this
tree): ``retx_gbn_boot`` and ``retx_sr_boot`` pass and reach the ACK/timer race (3 and 6 hits,
1,142 and 1,129 timer checks), ``send_rnr_boot`` passes (11 RNR NAKs sent and counted), and
``retx_exhaust_boot`` fails on ``RETX_LIMIT`` (one resend of the victim's first PSN for two
counted timeouts; README, known issues). The timer wheel's unit runs (``tests.list``) pass.

With a timeout counted only once the segmenter has taken the last replay (``replay_seen`` in
word 8 equal to ``replay_seq``; before that a timer check only sends the kick wake again, the
Requester ACK handling document, "Timer"), boot-25g, built from this tree:
``retx_exhaust_boot`` passes (the victim's first PSN resent 2 times, its retry limit), and
``retx_gbn_boot``, ``retx_sr_boot`` and ``send_rnr_boot`` pass; the ACK handling's unit runs
pass (``tput_boot`` still misses its target, known issue), among them ``pending_enc`` and
``pending_boot``, which reach timeouts with the replay pending; the timer wheel's unit runs
pass.

On the merged tree (every design merged; the whole suite, 8 runs at a time): ``send_random_boot``,
``send_random_enc``, ``retx_random_enc``, ``tput_sr_loss_enc`` (92.6 % of loss-free),
``read_resp_boot``, ``read_resp_enc`` and ``read_dup_boot`` pass; ``send_basic_boot``,
``send_rnr_boot``, ``retx_gbn_boot``, ``retx_sr_boot`` and ``retx_exhaust_boot`` fail, each listed
with its signature in ``dv/tests/known_failures.txt``. Before the merge, in the scratch merges
above, the ACK/timer race has not been reached (directed
stimulus, e.g. ACK latency near the timeout, is still to add).

On the shared 8-core machine (load average 12 to 37 from the other builds), with the runner as
``make test`` calls it (``+verilator+rand+reset+2``, the seeds of ``tests.list``, assertions
on), ``make test PARALLEL=2 TOP_JOBS=2`` on this tree before its last commits (the reset checks
off by default and on for the block's ports, the cycle limit of ``tput_64b_256qp_enc``, the
texts of the transcript and of the watchdog report, the known-failure reason of
``tput_64b_256qp_enc``):
``rate_limit`` and ``sched_drr``, built from this tree, as the test runner starts them: every
boot-25g run of ``tests.list`` passed, and ``rate_limit_enc``, ``write_basic_enc`` and
``regs_check_enc`` passed (wall time: ``rate_limit_boot`` 28 s, ``sched_drr_boot`` 68 s,
``rate_limit_enc`` 36 s); the figures are in the README. The other enclosure-100g runs were not rerun with these two tests.

boot-25g, built from the tree of about 00:20 UTC, each run as the test runner starts it
(``+verilator+rand+reset+2``, the seed of ``tests.list``, assertions on), with the runner's
second frame check on ``write_basic`` and ``regs_check``:

- boot-25g, passed: ``write_basic``, ``write_basic_16sge``, ``write_imm`` (seeds 1 and 3),
  ``write_random``, ``write_random_long``, ``write_backpressure`` (seeds 1 and 4),
  ``write_reset_core_b``, ``write_reset_mac_a``, ``rx_malformed``, ``regs_check``,
  ``sim_write``; failed: ``write_reset_mac_b_boot``, on the new reset check of the
  AXI4-Stream checker at the RX port (the testbench's MAC RX source keeps ``tvalid`` high
  through a mac_clk reset). With that check limited to the block's TX output (the tree as
  committed), ``write_reset_mac_b_boot``, ``write_reset_mac_a_boot`` and ``sim_write_boot``
  passed in a build of their own;
- enclosure-100g, passed: ``write_basic``, ``write_random``, ``write_reset_core_a``,
  ``rx_malformed``, ``regs_check``, ``lat_ack`` (``MEASURE lat_ack 55.04 cycles target <= 60.00
  : met (8 samples)``), ``tput_4k_64qp`` (0.00 % idle, 256 samples); known, each with its
  signature: ``write_imm_multiseg_enc``, ``lat_doorbell_enc`` (110.94 cycles, ``MISSED
  lat_doorbell_0B``), ``tput_ctx_miss_enc`` (66.10 % over 2,048 samples, ``MISSED
  tput_ctx_miss_ratio``; 1,173 s), ``tput_64b_256qp_enc`` (``WATCHDOG``: the progress watchdog
  ended it at about 155,000 cycles, where it ran into the 30-minute guard before; 19 QPs of A
  wait for the send CQE of their last Write);
- every unit run passed but ``dv_selftest_128_s1``, which the AXI4 manager checker's new
  reset check failed (the self-test's manager keeps a burst through a reset); with the reset
  checks off by default and on for the block's ports (the tree as committed), the four
  ``dv_selftest`` runs and a run each of ``crc32``, ``csum_tree``, ``toeplitz`` and
  ``multi_queue`` passed in a build of their own;
- in all: 187 passed, 2 failed, 4 known, 81 minutes on the shared machine (see the README);
- ``make coverage COVERAGE_SEL=unit/prio_enc/n8``: two runs merged and reported (the flow
  only; coverage of the whole suite was not run).

Receive-side protocol and fault-stimulus runs, and the responder prediction, as run on main's
RTL (boot-25g and enclosure-100g built from the same tree, each run as ``tests.list`` gives it):

- passed on both configurations: ``rx_fields``, ``write_dup_reorder``, ``write_loss``,
  ``cq_overflow``; on boot-25g ``write_reset_cut`` for all four domains and ``axi_err_cmpl``
  (CQ_ERR and the event-queue entry after a CQE write error). With the responder prediction
  and the other new checks in place, these earlier runs passed again: boot-25g
  ``write_basic``, ``write_basic_16sge``, ``write_imm``, ``write_random`` (13 duplicates and one
  out-of-sequence arrival predicted and matched), ``write_backpressure``, ``write_reset_core_b``,
  ``write_reset_mac_a``, ``rx_malformed``, ``regs_check``; enclosure-100g ``write_basic``,
  ``write_basic_16sge``, ``write_imm``, ``write_random``, ``write_backpressure``,
  ``write_reset_core_a``, ``write_reset_mac_b``, ``rx_malformed``, ``regs_check``,
  ``lat_doorbell``, ``lat_ack`` (55.04 cycles), ``tput_4k_64qp`` (0.00 % idle);
- failed, listed in ``dv/tests/known_failures.txt`` with their signatures: ``rx_refuse`` (both:
  refusals not built), ``rx_runt`` (both: a runt's reason depends on the frame before it),
  ``rx_protocol`` (both: the last-drop record keeps the QPN of a ``MAC_ERR`` drop),
  ``axi_err_gather`` (both), ``_gather_decerr`` and ``axi_err_ctx_boot`` (no error CQE),
  ``axi_err_desc_boot`` (the other QPs held: ``E2E_TIMEOUT``),
  ``axi_err_scatter`` and
  ``_scatter_decerr`` (a success CQE after the failed write);
- a copy of the tree with the responder's duplicate class forced off (a duplicate taken as out
  of sequence) fails ``write_dup_reorder_boot`` and ``write_random_boot``: sequence-error NAKs
  from QPs the link never reordered, the duplicate and out-of-sequence counters against the
  prediction (for example B: duplicate 0 of 15 predicted, out of sequence 22 of 7), and predicted
  duplicate ACKs missing.
Checks shown to fail, on copies of the tree with deliberate faults (never in the work tree),
each through the runner:

- a measurement made to miss its target (``lat_ack`` target set to 1 cycle, run at boot-25g):
  ``FAIL`` with ``TEST FAILED: 0 errors, missed targets: MISSED lat_ack``;
- a new failure inside listed runs: ``write_imm_boot`` and ``write_random_boot`` listed with the
  signature ``ERROR SB_CQE: ...`` and failing on the completion checker: ``FAIL``, "listed with
  signature ..., failed otherwise"; a listed run that passes (``write_basic_boot`` listed as
  ``WATCHDOG``): ``FAIL``, "listed as a known failure but passed"; a listed name without a run:
  ``FAIL``;
- a hang: the MAC never ready on A's TX in ``sim_write``: ``ERROR WATCHDOG: progress ...``
  after 100,000 cycles (149 s), with the message not completed;
- the completion unit's receive CQE not waiting for its payload writes (its compare forced
  true): ``omr_completion_chk`` fails in ``write_imm`` (both seeds) and ``write_random``
  (``receive CQE of QP 2 written with scatter_done_seq 0 before its wait_seq 1``);
- duplicates taken as out of sequence in ``omr_resp_psn`` (the fault that passed every
  top-level test before): ``omr_resp_psn_chk`` fails in the responder unit test (``QP 56 PSN
  0x988166 is a duplicate against the last write-back ...; the unit reported out of
  sequence``) and in ``write_random_boot``;
- a measurement with too few samples (``lat_ack`` counting none of its samples):
  ``MEASURE lat_ack ... : MISSED (0 samples)`` and ``ERROR MEASURE_SAMPLES``; listed as
  ``MISSED lat_ack``, the run fails all the same (failed otherwise).

Not run: the full ``make test`` to its end on the committed tree (see the README for the
time), and ``make coverage`` over the suite.
