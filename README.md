# Omaha-RNIC

RDMA NIC datapath IP for Ethernet-attached SSD controllers: reliable connections over a
proprietary transport in UDP/IPv4 on one 100 Gb/s Ethernet MAC client port, a 512-bit AXI4
memory port, an AXI4-Lite register port and eight level interrupts. Hand-written Verilog-2005,
core_clk 400 MHz and mac_clk 312.5 MHz, ASAP7. The specification is in `doc/`
(reStructuredText, start at `doc/index.rst`).

This release runs RDMA Write and Write with immediate end to end, and has the responder side of
RDMA Read (read-request table and read responses; the requester side is not built). Send,
retransmission and the other features in the known-issues list below are specified but not yet
built.

## Block diagram

```
                AXI4-Lite (core_clk)                                   irq[7:0]
                     |                                                    ^
             +-------v-------+ doorbells +-----------+            +-------+------+
             | register file |---------->| doorbell  |            |  completion  |<- CQE requests
             | counters      |           | scheduler |            |     unit     |
             +---+-----------+           +-----+-----+            +-------+------+
                 | QP setup, debug             | QPN                      | CQE writes
   +-------------v-----+  contexts  +----------v------------+   WQEs  +---------------+
   | context cache     |<---------->| WQE parser, segmenter |<--------| descriptor    |
   | non-blocking      |            | rate limiter          |         | cache         |
   +---------+---------+            +----------+------------+         +-------+-------+
             | fills, write-backs              | packet commands              | refills
   +---------v-------------------------------+ |  +-------------------+       |
   | DMA engine: weighted clients, 1 KB /    |<+--| TX frame builder  |<- ACKs from responder
   | 4 KB burst split, read reorder buffer   |    | headers, checksums|
   +---------+-------------------------------+    | CRC-32, arbiter   |
             |           ^ scatter writes          +---------+---------+
      AXI4 manager       |                                   | async FIFO (mac_clk)
      (core_clk)   +-----+------+  +----------------+        v
                   | responder  |<-| RX parser,     |   AXI4-Stream TX
                   | PSN check  |  | steering, 64 KB|
                   +-----+------+  | store and fwd  |<- async FIFO <- AXI4-Stream RX (mac_clk)
                         | ACKs    +-------+--------+
                         v                 | ACK/NAK frames
                 TX frame builder  +-------v--------+
                                   | requester ACK  |--> completion unit
                                   | handling       |
                                   +----------------+
```

## Features built

- Doorbell pages with a 64-deep doorbell FIFO, coalescing through a per-QP state in RAM (eight
  QPs per word, 2,048-cycle init walk), intrusive per-class ready lists linked by QPN, deficit
  round-robin over four service classes and round-robin within a class, an empty-class bypass
  (doorbell to hand-out in 3 cycles), turn-done rules per reason, parking on the send window
  with wake-ups from the ACK handling, burst
  re-queue, scheduler freeze and single-step.
- Descriptor cache of cells and slots with owner tags and threshold refill; stale refills dropped;
  a request whose refill is in flight waits in the cache and is answered when its WQE lands
  (responses matched by tag), a refill error is answered with `err`, and each doorbell starts
  the refill of its QP's cell (prefetch).
- WQE parser and segmenter: up to 16 SGEs, MTU 256 to 4096 bytes, messages up to 2 GB,
  zero-length Writes, 16 turns in flight (8 at boot-25g) with WQE responses taken in any order,
  one-packet WQEs planned at load, per-QP send window and outstanding-segment limit
  (`SEND_WINDOW`), sent records accepted before their WQE's last packet leaves, per-QP
  token-bucket rate limiter charging wire bytes (headers, payload, CRC trailer).
- Non-blocking context cache: hit and miss FIFOs, logical queues only for QPs with requests
  waiting (a pool of queue descriptors, no per-QPN state), a spill queue so that a shortage of
  miss resources holds only the misses that need them, reorder buffer, miss merging, one fill
  per set, dirty write-back with bounded retry, poisoned QPs after a failed fill or
  write-back, read-modify-write.
- DMA engine: one AXI4 manager for the descriptor, context, gather, scatter and completion
  clients, INCR bursts up to 1 KB never crossing 4 KB, out-of-order read data by ID, read reorder
  space reserved at issue, SLVERR/DECERR reported to the issuing client.
- TX frame builder: packet buffer, Ethernet (optional 802.1Q), IPv4 and UDP headers with
  checksums from a pipelined checksum tree, transport header, CRC-32 trailer, ACKs ahead of
  read responses ahead of requests at frame boundaries, read responses with their own gather
  client and taken first by the writer at message boundaries (one CRC and checksum engine),
  Gray-pointer FIFO to mac_clk.
- RDMA Read responder (`rtl/rdrsp`): the responder checks a `READ_REQ`, advances `epsn` by the
  response count and hands it over; a read-request table (256 entries, 16 at boot-25g) records
  it, segments the response at the QP's MTU (`READ_RESP_FIRST/MIDDLE/LAST/ONLY`), answers
  duplicate Reads from the table (restart from the duplicate's PSN), and answers a Read that
  finds the table without room with an RNR NAK, so RX never waits for TX (Transport document,
  RDMA Read). Checked in private smoke benches and by the top-level Read tests run privately
  against this RTL (unit document, What was run); the duplicate-Read corner case was reached
  there, not yet in `make test`.
- RX parser: Gray-pointer FIFO from mac_clk, store-and-forward buffer with header credits sized
  from the buffer, checks of every header field (runts fail LENGTH), checksum and the CRC-32
  trailer, dispatch by QPN, tail drop with a counter per reason and a last-drop record (frames
  received while disabled and requests the responder refuses included).
- Responder for Write and Write with immediate: PSN check (expected, duplicate, out of sequence
  with one sequence-error NAK per episode), refusal of invalid requests (opcode sequence, MTU,
  message length, 48-bit address) with a NAK, placement by DMA, ACK coalescing, receive WQE and
  receive CQE for the immediate.
- Requester ACK handling: cumulative ACKs and NAKs for a QP with a job in flight merge into it,
  eight jobs in a staged pipeline (3.15 cycles per ACK across QPs with context hits at
  enclosure-100g, 3.25 at boot-25g, `unit/ack_handler` tput runs), wake stream to the scheduler.
- Completion unit: CQ contexts with overflow detection, CQEs
  written only after their message's payload write responses.
- Register file: AXI4-Lite map from one SystemRDL source (`rtl/regs/omr_regs.rdl`; the C header
  `sw/omr_regs.h` and `doc/registers.rst` are generated by `sw/gen_regs.py`), 64 48-bit
  counters with snapshot-and-clear.

## Configurations

`omr_top` parameter `CONFIG`: `0` enclosure-100g (main: 512-bit paths, 16,384 QPs, 512-entry
4-way context cache, 256 descriptor cells of 8 slots) or `1` boot-25g (128-bit paths, 64 QPs,
16-entry 2-way context cache, 8 cells of 4 slots, 1 KB MTU). Every size: `doc/configurations.rst`.
File list: `rtl/omr.f`.

## Running

First command: one RDMA Write between two instances at boot-25g, with a transcript:

    make sim

It builds the two-instance testbench (the build `make test` uses; the first build takes several
minutes), runs `top/sim_write_boot` (one 3,000-byte Write in three SGEs from QP 3 on instance A
to QP 5 on instance B) and prints lines `SIM ...`: the QPs and CQs created, the WQE posted and
its doorbell, the send CQE, and every frame on the link as `check_frames.py -v` decodes it
(opcode, PSN, QPN, lengths), then the run's pcap files (A's and B's TX frames) and log.
`make sim WAVES=1` also writes the waveform `tb_top.fst` (a separate build with
`--trace-fst`).

Test command (what CI runs, through `.ci/run`, which installs what it uses first):

    make lint test elab

- `make lint`: Verilator -Wall and slang on both configurations (waivers with reasons in
  `lint/verilator.vlt`), Verible format check, register outputs against the SystemRDL source.
- `make test`: the frame checker's self-test, then every run in `dv/tests/**/tests.list`
  (unit and two-instance top-level tests, fixed seeds, random initial state, assertions on).
  Each result is printed as it finishes, with a running count; the last line is
  `N passed, M failed`. `PARALLEL=N` sets the builds and runs at a time (default half the
  cores). A measurement test fails on a missed target or on too few samples; a hung run ends
  at its cycle limit (`+max_cycles` in `tests.list`) or the top-level progress watchdog.
  Known failures (`dv/tests/known_failures.txt`) are matched by the signature of their first
  error; any other failure of a listed run fails.
- `make elab`: Yosys reads the whole design through slang on both configurations and fails on a
  latch, combinational loop, undriven or multiply driven net.
- One run or a group: `python3 dv/scripts/run_tests.py --build build/tests <substring>`
  (for example `top/write_basic_boot` or `unit/ctx_cache`).
- `make coverage` (outside CI for now): coverage builds with Verilator line, branch and user
  coverage, every run (or `COVERAGE_SEL=<substring>`), merged and reported per RTL unit against
  90 %, with the covergroup bins never hit; it fails when a run fails or a figure is below the
  goal. Run here on two priority-encoder runs only.

Tools: Verilator 5, slang, Verible, Yosys with read_slang, Python 3 with scapy,
systemrdl-compiler and peakrdl-cheader.

## Measured results

Cycle counts printed by the tests (`MEASURE` lines of `make test`; a missed target fails its
run, listed as a known failure), enclosure-100g unless named, beside the specification's
targets. Figures from one `make test` of the merged tree on the shared 8-core machine, except
where a line names another run:

| Target (specification) | Measured | Test |
|---|---|---|
| Last RX beat to the ACK's first beat: at most 60 core_clk cycles | 55.0 cycles (worst of 8) | `top/lat_ack_enc` |
| Doorbell to first TX beat, descriptor and context hits: at most 40 cycles plus one memory read (20) | 75.2 cycles (worst of 6, zero-length Write; the doorbell starts the WQE refill): **missed** | `top/lat_doorbell_enc` |
| 4 KB Writes on 64 QPs, all hits, MAC paced at 100 Gb/s: TX idle under 3% of ready cycles with work pending | 0.13% idle (256 frames) | `top/tput_4k_64qp_enc` |
| 64-byte Writes across 256 QPs, MAC always ready: at least one packet every 5 cycles | 3.88 cycles per packet (256 QPs, 8 Writes each, 2,048 packets); by hand with one Write per QP: 5.59 on the segmenter's branch (**missed**, see known issues) | `top/tput_64b_256qp_enc`, and with `+qps=256 +wqes=1` |
| 1,024 QPs against 512 context entries, 200-cycle memory latency: 4 KB throughput within 10% of all-hit | 100.0% of all-hit (99.95 against 99.95 Gb/s, 2,048 frames) | `top/tput_ctx_miss_enc` |
| Selective repeat, one drop per 1,000 packets: goodput at least 90% of loss-free | not measured (retransmission not built) | none |

Unit-level figures: context cache hit latency 8 cycles and one request accepted per cycle all-hit
(`unit/ctx_cache` tput runs); descriptor cache hit latency 2 cycles and doorbell hint to refill
request 4 cycles (`unit/desc_cache`); the DMA engine reaches 64 reads and 32 writes outstanding
(`unit/dma_engine`); the requester ACK handling takes 3.15 cycles per ACK at enclosure-100g
(510 ACKs on 255 QPs) and 3.25 at boot-25g (126 on 63), context hits of 8 cycles, against the
unit document's goal of at most 4 (`unit/ack_handler/tput_enc`, `tput_boot`); the doorbell scheduler hands out a doorbell for an idle QP 3 cycles after
its handshake with every list empty (the unit document's figure) and, with four classes at
quanta 4:8:12:24, gives packet shares within 0.02 of deficit round-robin (`unit/doorbell_sched`).
At the top level (boot-25g, MAC always ready): three QPs limited to 1, 1.5 and 2 bytes per
core_clk cycle send 1.0037, 1.4967 and 2.0015 bytes of frames per cycle (within 2 %) beside an
unlimited QP at 7.51 (`top/rate_limit_boot`; at enclosure-100g 4, 6 and 8 bytes per cycle
measured 3.9988, 5.9974 and 8.0032, `top/rate_limit_enc`); four classes at quanta 1:2:3:4 with burst 1 get
packet shares of 0.1066/0.1971/0.2966/0.3998 on the wire (within 0.02), and a frozen scheduler
lets one turn through per step (`top/sched_drr_boot`). All are printed by `make test`.

Synthesis, each unit alone (`make synth`, boot-25g, OpenROAD flow on ASAP7, slow corner, before
placement; table and what each figure was run on in `doc/synthesis.rst`): all eleven units meet
400 MHz on core_clk and 312.5 MHz on mac_clk with positive slack (worst +70.7 ps, the context
cache), but seven are past the 40,000 cells per unit that the layout flow takes: segmenter
135,874, context cache 115,080, TX frame builder 112,367, register file 69,221, responder
67,600, RX parser 58,362, DMA engine 43,332. The enclosure-100g table was not run. The whole
boot-25g netlist (`make synth-boot`, before this round) was 711,330 cells.

## Known issues

Features not yet built (specified in `doc/`):

- Key and translation unit (key cache, page cache, walks): remote addresses are used as DRAM
  addresses and keys are not checked.
- Requester retransmission (retransmit timer wheel, retry limit, Go-Back-N and selective-repeat
  replay, implied NAK): a lost or corrupted frame leaves its WQE outstanding for good, so the
  link model drops and corrupts frames only of QPs whose messages a test marks as possibly lost
  (`top/write_loss_*`: nothing wrong placed, the drop reasons counted); the selective-repeat
  goodput target is not measured.
- RDMA Read, requester side (the segmenter's Read request, checks and scatter of the responses,
  implied NAK, the Read's CQE): a Read's responses are sent but nothing on the block consumes
  them. No top-level test of Read is in `make test` yet. Send / Send with immediate (the responder answers them with NAK invalid
  request); RNR retry on the requester.
- QP error state and flush with error CQEs on access violations, retry exhaustion and AXI
  errors: errors are counted only. A gather SLVERR/DECERR drops the frame; a scatter write
  error still gives a success receive CQE. The context cache reports its QP errors (failed
  fills, write-backs that failed every retry) on its QP error stream, which ends in `omr_top`
  until the completion unit's error path is built.
- Raw Ethernet queues with Toeplitz steering (the hash cell is built and tested, not wired).
- Trace buffer; the debug window reads context lines only (not descriptor cells, timers, keys).
- Write with immediate does not read its receive WQE: the receive CQE carries wr_id 0 and a
  one-segment WQE is assumed.
- CI targets coverage (`make coverage` exists outside CI), formal and mutants; `make pnr`
  (boot-25g is far past the flow's whole-design size, and the unit-by-unit layout flow is not
  built: `make synth` synthesizes and times the units alone but lays none out), the gate-level
  test and the Icarus reset-from-X check.
- Corner cases not reached (their features are not built): an ACK in the cycle its timer fires,
  an SLVERR in mid-gather with other QPs' CQEs bound for the same CQ. A duplicate Read during its
  response is reached by the top-level Read test run privately against the RDMA Read responder,
  not yet by `make test`. A PSN wrap inside a selective-repeat window is reached in the responder unit
  test only; a context write-back racing a miss on the same QP in the context-cache unit test
  only.
- Functional coverage from the covergroups is sampled but not collected by `make test`;
  `make coverage` collects line, branch and covergroup coverage but has been run on two unit
  runs only, and has no exclusions with reasons yet.
- No check of unknown values runs: Verilator simulates two states, and no four-state run is
  built; the former `$isunknown` checks are replaced by valid-low-in-reset checks where one
  exists (the Verification document, "Protocol checkers").
- The testbench's MAC RX source keeps `tvalid` high through a mac_clk reset in the middle of
  a frame (AXI4-Stream requires it low in reset); the RX port's reset check is off until the
  model is changed.

Known weaknesses (found by review or tests, not fixed):

- Doorbell scheduler: the latest SQ producer index is kept on chip per QP (16,384 x 16 bits),
  so the scheduler alone holds 35 bits per QP in QPN-indexed arrays at enclosure-100g (5 state
  and class, 14 list link, 16 producer index) against the specification's budget of 32 for the
  whole block; the producer index belongs in the QP context.

- Context cache: no lock between a client's read and its later write of the same line, so two
  clients updating one word from their own reads can lose an update.
- Requester ACK handling keeps per-QP queue state indexed by QPN (16,384 queues; its 45 bits
  per QP at enclosure-100g alone exceed the specification's budget of 32 for the whole block):
  hundreds of register-file macros at enclosure-100g, and a 16,384-cycle init walk after
  reset.
- Context cache: while its spill queue holds requests (blocked-miss table or descriptor pool
  exhausted), spilled requests come back about one per 10 cycles, and requests of QPs whose
  line keeps a stale spill mark spill too, hits included, for as long as the episode lasts (in
  the unit spill test, before its hot lines' marks were cleared, such hits waited behind held
  fills for over 2,000 cycles); a write of the whole line is still filled first.
- Requester ACK handling: the outstanding-WQE pool has no per-QP limit, so one QP that is
  never acknowledged can stop TX for all QPs; the ACK's MSN is not used (records are kept on
  chip instead of re-reading WQEs from the send queue).
- Requester ACK handling, found by its unit test (the specification reads two ways; the test
  accepts both and counts the case): a job whose boundary passes `una_psn` while `lim` holds
  `una_psn` and releases nothing writes word 9 unchanged and sends a wake (12 times in
  `unit/ack_handler/random_enc`), where the unit's document also says a job that changed
  nothing writes nothing, and the wake stream is specified for ACKs that moved `una_psn` or
  released a WQE.
- Requester ACK handling: its input takes a second ACK header while the one in the input
  register waits for a job slot (a two-entry skid buffer), where the unit's document drops
  `s_rxrsp_hdr_ready` when the input register is full; that header reaches the job table late
  and can miss a merge with its QP's job.
- Requester ACK handling, measured by its unit test (as specified, but it delays the send
  window): while one QP receives an ACK or NAK every 1 to 5 cycles, each merge that moves the
  job's boundary sends the job back to its queue head, so its `una_psn` is written back and its
  wake sent only about every 70 to 105 cycles (boot-25g, context hits of 8 cycles: 39
  write-backs for 2,877 responses at one per 1.1 cycles, 213 for 2,871 at one per 5.4;
  `unit/ack_handler` `+test=wake +wake_pct=100 +lat_max=8 +rsp_pct=90`, or `20`), against 20
  cycles from an ACK to its write-back on an idle unit (L + 12 in the unit's document).
- Requester ACK handling unit test: not run are reset under traffic, NAK codes 4 to 31 and ACKs
  with a non-zero syndrome value (the specification does not define them), and PSNs exactly half
  the range apart; the input's hold rule is checked only through its effects (merges, the
  255-response limit).
- Responder: packets are processed in arrival order, so a context miss holds other QPs'
  packets behind it.
- Segmenter: a QP without rate-limiter tokens ends its turn (`TOKENS`) and is re-queued, so it
  polls until its bucket has refilled (parking until the eligibility time is not built); a QP
  whose WQE request the descriptor cache answers with hit 0 (no refill credit, no room to wait,
  its cell held by another QP) ends with `RETRY` and polls the same way; the
  scheduler does not hand out the SQ index, so the first WQE request waits for the context
  read. The window's `una_psn` and `sq_done` are read once per turn.
- TX frame builder: an ACK can wait behind one request frame already started (up to about 134
  core_clk cycles for 4 KB), beyond the 60-cycle ACK target under two-way traffic; a read
  response likewise, and at the writer behind the request message being written (one MTU).
- TX frame builder area: the read-response gather path (second slice sequencer and DMA request
  slice, per-class job queues) adds flip-flops instead of removing them: Yosys census of the unit
  alone (generic gates, not the flow) 50,628 cells and 20,302 flip-flops at boot-25g and 87,872
  and 32,579 at enclosure-100g, against 50,033 / 20,169 and 86,065 / 31,899 before (+133 and
  +680). The flow (`syn/synth_units.sh 1`) ran only on an intermediate version (129,242 cells,
  23,733 flip-flops at boot-25g, +636.7 ps core_clk slack); the unit stays far past 40,000
  cells. The RDMA Read responder: 10,985 cells at boot-25g in the flow (+1,068.6 ps).
- RDMA Read responder: the read-response gather client has a 1/16 share of the read reorder
  buffer (1 KB at enclosure-100g, 256 bytes at boot-25g), about 2 GB/s of read responses at
  200 cycles of memory latency; to give it that share the descriptor and context shares went
  from 4 and 2 to 2 and 1 sixteenths, and boot-25g's reorder buffer from the requirements'
  2 KB to 4 KB (six clients of at least 256 bytes each). Not measured.
- RDMA Read responder: a duplicate Read looks up its QP's entries one by one (2 cycles each)
  while new Reads wait behind it; a duplicate that finds no entry is only counted (event), not
  recorded in a drop record; an entry left by an earlier life of a QPN can answer a duplicate;
  under selective repeat, packets placed out of order after a Read that was still missing are
  not absorbed into `epsn` when it arrives (and an out-of-order last packet's `rmsn` count can
  repeat when it is sent again).
- Paths read as deep for 400 MHz but not yet timed after placement: context-cache lookup stage 2
  (tag compare to the hit FIFO push and tag word; its enqueue, job, fill and release outputs are
  registered), descriptor-cache stage 2 (it now decides from the cell record only, without the data RAM),
  multi-queue next-pointer RAM to RAM address (context cache and ACK handling), responder PSN
  stage 1, completion stage 1.
- RX parser: the request and response partitions have fixed equal sizes, and an ACK never
  supersedes a queued ACK of its QP; the response queue holds at most 512 headers (64 at
  boot-25g), and an ACK beyond them is dropped as BUF_FULL.
- Responder: the address of a Write packet is not compared with the previous packet's of its
  message (the 48-bit start would not fit in the context word); after a refusal the responder's
  own QP stays ready-to-send (the QP error path is not built).
- Descriptor cache: cells are still chosen by the low QPN bits (storage that follows active
  QPs is not built; `doc/units/desc.rst` gives the arithmetic), so with 1,024 active QPs every
  turn refills its cell and waits one memory read latency. The cache is not told
  when a QP is created again, so a new QP with the QPN of one whose window is still cached can
  be served from that window. After a DMA error on the last segment of a WQE longer than the
  cell (boot-25g), the window restarts behind the consumer index, and a later doorbell hint can
  refill from there a ring slot firmware has since reused (seen in `unit/desc_cache` random runs;
  the segment is never handed).
- `omr_tx_builder` (about 770 lines, mostly instance wiring) and `omr_responder` (about 700)
  are past the 600-line split guideline.
- Area: at boot-25g seven units are each past the 40,000 cells that one layout run takes
  (segmenter 135,874, context cache 115,080, TX frame builder 112,367, register file 69,221, responder 67,600, RX
  parser 58,362, DMA engine 43,332; `make synth`, first measurement, not yet worked on): the
  segmenter's per-slot arrays, the TX frame builder's records and the 64 flop counters sit in
  flops; the RX parser's header FIFOs grew to 512 x 366 bits per partition (enclosure-100g) when
  its credits were sized from the buffer.
- Before this round's testbench changes, `top/write_random_boot` (seed 2) on the merged RTL sent
  its last frame and then never finished (ended by the runner's wall-clock guard; run again
  alone, it stopped at the same frame): undiagnosed. With the current testbench, whose
  stimulus for the same seed differs, seeds 2 to 8 complete. A hang in the requester flow
  (parked QPs and wakes, waiting descriptor requests) that today's stimulus does not reach is
  not ruled out. One suspect, found by reading: the ACK handling caps `una_psn` at the
  context's `next_psn`, which the segmenter writes only at the end of a turn, so an ACK that
  lands during a long turn moves `una_psn` only to the turn's start; if no later ACK follows,
  a QP parked on its send window (`WINDOW`) would wait for a wake that never comes.
- `make lint`'s format check: `verible-verilog-format --verify` exits 0 on a file it cannot
  parse (the top-level test classes with the `OMR_TB_VIFS_T` macro in a constructor), so those
  files are not format-checked.

Failing or unfinished tests (listed in `dv/tests/known_failures.txt` with the signature of
their failure, reported as KNOWN; any other failure of these runs fails `make test`):

- `top/write_imm_multiseg_enc` (signature `ERROR SB_CQE: sb: observed/expected: wqe_idx`): the
  responder does not read the receive WQE, so a multi-segment receive WQE gets the wrong
  `wqe_idx` in its receive CQE.
- Missed target in the one-Write-per-QP variant of the 64-byte case: 256 QPs with one 64-byte
  Write each (`top/tput_64b_256qp_enc` run by hand with `+qps=256 +wqes=1`) reach 5.59 cycles
  per packet against 5, measured by hand on the segmenter's branch before the other units of
  this round were merged, not measured again (the listed run, 8 Writes per QP, reaches 3.88
  on the merged tree). Each packet takes two
  segmenter turns (its first WQE request misses in the descriptor cache and ends with `RETRY`),
  and the scheduler's one-event-per-cycle pipeline then carries about 1,280 hand-outs, turn
  dones and doorbells for 256 packets; the segmenter alone sustains 2.0 to 2.4 cycles per
  packet in this case (WQE parser and segmenter document, "Slot count").
- Missed target: doorbell to first TX beat, 75.2 cycles against 60 (`top/lat_doorbell_enc`,
  signature `MISSED lat_doorbell_0B`: the run fails on the miss alone). The doorbell now starts the WQE refill at once and
  the WQE request waits for it, so the path is one refill: about 4 cycles from the doorbell to
  the refill request, the DMA engine's 4 + 5 cycles around the 20-cycle read, 4 cycles from the
  landing to the WQE response, then the segmenter (about 8 cycles to the packet command) and
  the TX frame builder (about 16 cycles plus the MAC FIFO crossing); the units' pipeline
  latencies still add up past the budget.
- `top/axi_err_*` (SLVERR and DECERR on the descriptor, context, gather and scatter clients of
  one QP): the QP error path and error flush are not built, so the victim's WQEs get no error
  CQE (gather: the frames are dropped and the WQEs stay outstanding; context: the fill error is
  not reported) and a scatter write error gives a success CQE: silent data corruption
  (`AXI_ERR_SUCCESS`). A descriptor refill SLVERR stops the victim QP and the other QPs
  complete, but the victim's WQEs get no error CQE (`top/axi_err_desc_boot`). A CQE write error
  (`top/axi_err_cmpl_boot`) is reported as specified.
- `make test` is not yet within the ten-minute aim: `.ci/run` (lint, test, elab) in a clean clone
  of the merged tree took 19.5 minutes of wall time on this 8-core machine (103 CPU-minutes;
  `make test` 231 passed, 0 failed, 9 known; a niced synthesis job ran beside it). From the CPU
  time, about 55 to 60 minutes on 2 cores (an estimate, not measured). Where the time goes: the
  two top-level builds (about 3 to 6 minutes each), 71 builds in all, and the enclosure-100g
  runs, each starting with a 16,400-cycle init walk (the ACK handling's per-QPN queues); still
  to do: fold the remaining unit sweeps into fewer builds and remove that init walk.
