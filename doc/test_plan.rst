Test plan
=========

What is tested, where, with which checks, and which of the specification's corner cases,
cover points and targets each test reaches. The environment itself is described in
:doc:`verification`. ``make test`` runs every run of every ``dv/tests/**/tests.list`` through
``dv/scripts/run_tests.py`` and ends with one line ``N passed, M failed``; runs known to fail are
listed in ``dv/tests/known_failures.txt`` and in the README's known issues, and stay in the suite.

Verdict of a run
----------------

A run passes only when the simulation exits 0, prints ``TEST PASSED`` and prints no
``TEST FAILED``, ``%Error`` or ``%Fatal``. Every run starts from random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``) on a fixed seed, with
assertions on (``--assert``): the bound protocol checkers of every ``omr_top`` port and the
checkers of every unit stop the simulation at the first failure. A cycle watchdog ends a hung
test as a failure, and the runner adds a wall-clock limit.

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
are enclosure-100g, ``_boot`` runs boot-25g).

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
``lat_doorbell``        doorbell to first TX beat with context and descriptor warm   enc
``lat_ack``             last RX beat of a request to the first beat of its ACK       enc
``tput_4k_64qp``        4 KB Writes on 64 pairs, warm, MAC paced at 100 Gb/s         enc
``tput_64b_256qp``      64-byte Writes on 256 pairs, MAC always ready                enc
``tput_ctx_miss``       4 KB Writes on 1,024 pairs against the context cache, memory enc
                        latency 200 cycles, compared with 64 warm pairs
``rate_limit``          three QPs limited to 1, 1.5 and 2 bytes per core_clk cycle   both
                        (rates 64, 96, 128 bytes per tick, RATE_TICK 64, bucket 35)
                        and an unlimited QP, 4 KB Writes, MAC always ready;
                        ``_enc``: RATE_TICK 16 (4, 6 and 8 bytes per cycle)
``sched_drr``           quanta 1:2:3:4, 12 QPs per class with burst 1, one-packet    boot
                        64-byte Writes, MAC always ready; then SCHED_CTRL freeze,
                        Writes rung on six QPs, and single steps
======================= ============================================================ ==========

Corner cases of the specification
---------------------------------

=============================================== ===============================================
Corner case                                     Where
=============================================== ===============================================
message lengths 0 B to several MB               ``write_imm`` (0, MTU +- 1), ``write_random``
                                                (0 B to 256 KB), ``write_random_long_enc`` (up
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
an ACK arriving in the cycle its timer fires    not reached: the retransmit timer is not built
a context write-back racing a new miss on the   context cache unit test (``ctx_race``); at the
same QP                                         top level ``tput_ctx_miss`` evicts, without a
                                                directed race
a duplicate Read while its response is sent     not reached: Read is not built
an SLVERR in mid-gather while other QPs' CQEs   not reached at the top level: error completion
are bound for the same CQ                       is not built; the DMA engine unit test injects
                                                SLVERR and DECERR
=============================================== ===============================================

Cover points
------------

``omr_top_cov`` (``dv/env/cov/``), sampled in every top-level test:

- ``cg_msg``: WQE opcode (Write, Write with immediate) x MTU (256 to 4,096) x SGE count (0, 1,
  2, 3-6, 7-10, 11-14, 15-16), one sample per posted message;
- ``cg_pkt``: packet opcode (first, middle, last, last with immediate, only, only with
  immediate) x MTU, one sample per request packet seen on the wire;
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

The measurement tests print ``MEASURE <name>: <figure> <unit> (target <op> <figure>)``, with
``MISSED`` when the figure misses the target; a miss does not fail the run (its functional checks
do) and goes into the README's known issues with its figure. The targets are the
specification's (requirements, Targets), at enclosure-100g:

- ``lat_doorbell_0B``: doorbell to first TX beat with context and descriptor hits, at most 40
  core_clk cycles plus one memory read latency. The descriptor cache learns of a WQE only from
  the segmenter's request after its doorbell, so the WQE read is always the one memory read: the
  target is applied to a zero-length Write, whose path has no payload gather; the 64-byte Write
  (WQE read and gather) is printed without a target;
- ``lat_ack``: last RX beat to the first beat of the ACK, at most 60 core_clk cycles;
- ``tput_4k_64qp_tx_idle``: TX idle on under 3 % of the mac_clk cycles in which the MAC is ready
  and request packets remain;
- ``tput_64b_256qp``: at least one packet every 5 core_clk cycles;
- ``tput_ctx_miss_ratio``: throughput with 1,024 QPs against 512 context entries at least 90 %
  of the all-hit case;
- selective repeat at one drop per 1,000 packets, goodput at least 90 % of the loss-free rate:
  not measured, retransmission is not built.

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

Unit tests
----------

``dv/tests/unit/<unit>/`` holds a testbench of its own for the hardest units and for the common
cells: ``ctx_cache``, ``desc_cache``, ``dma_engine``, ``responder``, ``doorbell_sched`` and the
common cells (arbiters, FIFOs, multi-queue, priority encoder, RAM wrappers, skid buffer,
synchronizers, checksum tree, CRC-32, Toeplitz hash, clock gate), and ``dv_selftest``, which
runs the environment without the DUT (:doc:`verification`, "Self-tests of the environment").

What was run
------------

``rate_limit`` and ``sched_drr``, built from this tree, as the test runner starts them: every
boot-25g run of ``tests.list`` passed, and ``rate_limit_enc``, ``write_basic_enc`` and
``regs_check_enc`` passed (wall time: ``rate_limit_boot`` 28 s, ``sched_drr_boot`` 68 s,
``rate_limit_enc`` 36 s); the figures are in the README. The other enclosure-100g runs were not rerun with these two tests.

boot-25g, built from the tree of about 00:20 UTC, each run as the test runner starts it
(``+verilator+rand+reset+2``, the seed of ``tests.list``, assertions on), with the runner's
second frame check on ``write_basic`` and ``regs_check``:

- passed: ``write_basic_boot``, ``write_basic_16sge_boot``, ``write_imm_boot``,
  ``write_random_boot`` (169 messages, 4,130 request frames, 746 ACKs and 3 sequence-error
  NAKs), ``write_backpressure_boot``, ``rx_malformed_boot`` (28 frames, 25 drops checked),
  ``regs_check_boot``;
- failed: ``write_reset_core_b_boot`` (the RX FIFO's handshake checker stopped the run after the
  core_clk reset: the RX parser ignored the FIFO's ready) and ``write_reset_mac_a_boot`` (after
  the mac_clk reset the TX stream sent the tail of a cut frame as a frame of 62 bytes), both
  faults of the reset of one domain in the design, since changed and not yet rerun.

enclosure-100g: ``lat_ack`` measured 55 cycles for each of its samples (target at most 60) on an
earlier build whose scoreboard still reported false stray writes. The other runs of this
configuration, and so the other measurement tests, were not completed in this round.
