# Omaha-RNIC

RDMA NIC datapath IP for Ethernet-attached SSD controllers: reliable connections over a
proprietary transport in UDP/IPv4 on one 100 Gb/s Ethernet MAC client port, a 512-bit AXI4
memory port, an AXI4-Lite register port and eight level interrupts. Hand-written Verilog-2005,
core_clk 400 MHz and mac_clk 312.5 MHz, ASAP7. The specification is in `doc/`
(reStructuredText, start at `doc/index.rst`).

This release runs RDMA Write, Write with immediate, Send and Send with immediate end to end,
with Go-Back-N and selective-repeat retransmission, RNR retries and the QP error flush, and
RDMA Read on both sides (requester: Read request, response checks, implied NAK, placement and
the Read's CQE; responder: read-request table and read responses); the firmware driver runs in
the top-level testbench. Protection keys and the other features in the known-issues list below
are specified but not yet built.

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

- Doorbell pages with a 64-deep doorbell FIFO, coalescing through a 2-bit per-QP state in RAM
  (eight QPs per word, 2,048-cycle init walk), intrusive per-class ready lists linked by QPN (16
  on-chip bits per QP in all; the SQ producer index and the service class are read from the QP
  context, the classes that recent turns and lookups read kept in a tagged class cache of 256
  entries, doorbells during a turn kept in a 32-entry turn table), deficit
  round-robin over four service classes and round-robin within a class, an empty-class bypass
  (doorbell to hand-out in 3 cycles), turn-done rules per reason, parking on the send window
  with wake-ups from the ACK handling, a parked QP queued again when firmware rewrites its
  context word 0 (QP notice) or its flush request is issued (flush notice), burst
  re-queue, scheduler freeze and single-step.
- Descriptor cache of cells and slots with owner tags and threshold refill, the cells in sets of
  four (two at boot-25g) chosen by owner tag with a rotating victim per set, so the cells follow
  the active QPs; a QP notice at each write of context word 0 drops the QP's window (a QP created
  again is never served its predecessor's WQEs); stale refills dropped;
  a request whose refill is in flight waits in the cache and is answered when its WQE lands
  (responses matched by tag), a refill error is answered with `err`, and each doorbell starts
  the refill of its QP's cell (prefetch).
- WQE parser and segmenter: up to 16 SGEs, MTU 256 to 4096 bytes, messages up to 2 GB,
  zero-length Writes, 16 turns in flight (8 at boot-25g) with WQE responses taken in any order,
  one-packet WQEs planned at load, per-QP send window and outstanding-segment limit
  (`SEND_WINDOW`), context word 6 written before every packet that requests an ACK is
  released, replay at turn start from the context's `replay_seq` (Go-Back-N rewind to
  `una_psn`, or the one selective-repeat packet there, the position inside the WQE recomputed
  from the PSN offset; a selective-repeat replay after an RNR NAK, or at a Send, rewinds as
  Go-Back-N, since the responder discards what follows; a one-packet replay keeps the Read
  fence), a timer arm at the end of each turn that sent packets, per-QP
  token-bucket rate limiter charging wire bytes (headers, payload, CRC trailer).
- Retransmit timer wheel (`rtl/retx`): 1,024 slots (64 at boot-25g), one slot visited per tick
  (register `RETX_TICK`, reset value 1,024 cycles), on chip only an armed bit and a slot-list
  link per QP (15 bits at enclosure-100g); the timer's fields (state, kind, round group, RNR
  exponent) are in QP context word 15, and every visit hands the QP to the ACK handling as a
  timer check; links of at most 2^8 ticks (2^4 at boot-25g), longer timeouts timed by a round
  group; lazy re-arm; timeouts and RNR waits as powers of two of the tick.
- Non-blocking context cache: hit and miss FIFOs, logical queues only for QPs with requests
  waiting (a pool of queue descriptors, no per-QPN state), a spill queue so that a shortage of
  miss resources holds only the misses that need them, reorder buffer, miss merging, one fill
  per set, dirty write-back with bounded retry, poisoned QPs after a failed fill or
  write-back (one poison bit per QP in an on-chip RAM, so no poisoned QP is ever filled from
  DRAM until firmware rewrites it, and marks take no way, write-back entry or queue room from
  other QPs, however many are poisoned), error reports that never hold
  read data, read-modify-write, atomic set-bits, clear-bits and field writes at the data stage
  for the words with two writers (0 and 11).
- DMA engine: one AXI4 manager for the descriptor, context, gather, scatter and completion
  clients, INCR bursts up to 1 KB never crossing 4 KB, out-of-order read data by ID, read reorder
  space reserved at issue, SLVERR/DECERR reported to the issuing client.
- TX frame builder: packet buffer, Ethernet (optional 802.1Q), IPv4 and UDP headers with
  checksums from a pipelined checksum tree, transport header, CRC-32 trailer, ACKs ahead of
  read responses ahead of requests at frame boundaries, read responses with their own gather
  client and taken first by the writer at message boundaries (one CRC and checksum engine),
  Gray-pointer FIFO to mac_clk.
- RX parser: Gray-pointer FIFO from mac_clk (entries on two-clock RAM macros), store-and-forward
  buffer with header credits sized from the buffer, header records written once into a header RAM
  and passed on as slot handles, checks of every header field (runts fail LENGTH), checksum and the
  CRC-32 trailer, dispatch by QPN, tail drop with a counter per reason and a last-drop record
  (frames received while disabled, requests the responder refuses and a frame cut by `mac_rst`
  after any number of beats included).
- Responder for Write, Write with immediate, Send and Send with immediate: PSN check
  (expected, duplicate, out of sequence with one NAK per episode), refusal of invalid requests
  (opcode sequence, MTU, message length, Send offset, 48-bit address) with a NAK, receive WQEs
  of up to 16 SGEs fetched on its own DMA read client into a pool of slots, Send payloads
  scattered along the receive SGEs (a packet may span SGEs), RNR NAK (with the QP's
  `min_rnr`) when no receive WQE is posted, NAK and local length error CQE for a Send longer
  than its receive buffer, every Send packet checked against its receive WQE in every message
  state (nothing written outside the receive buffer), receive-WQE slots taken back only when
  the transport ends their message (QP created again or out of the ready-to-send state; a
  waiting message keeps its slot, other Sends get RNR NAKs), ACK coalescing, receive CQEs
  (wr_id from the receive WQE) after the message's write responses, scatter write errors on
  any number of QPs to NAK remote operational error, error receive CQEs (byte count 0) and a QP
  error report, without a wait on the write-response count; accepted and duplicate Read
  requests handed to the read-request table (`rdreq`).
- RDMA Read responder (`rtl/rdrsp`): the responder checks a `READ_REQ`, advances `epsn` by the
  response count and hands it over; a read-request table (256 entries, 16 at boot-25g) records
  it, segments the response at the QP's MTU (`READ_RESP_FIRST/MIDDLE/LAST/ONLY`), answers
  duplicate Reads from the table (restart from the duplicate's PSN), and answers a Read that
  finds the table without room with an RNR NAK, so RX never waits for TX (Transport document,
  RDMA Read); a Read's gather reads wait for the write responses of the scatter writes before
  it; a gather error moves the QP to the error state and sends NAK remote operational error;
  a QP notice with a state other than ready-to-send (a QP reset for re-creation, or put in the
  error state) ends the QP's entries and the Reads on their way to the table, so a QP created
  again answers no duplicate from a Read of its earlier life. Checked by the unit bench
  `unit/rdrsp` (a reference model of the table, notice cases in every entry state) and the
  top-level Read tests (`top/read_resp_*`, `top/read_dup_boot`, `top/read_recreate_*`,
  `top/read_reset_stop_*`, `top/read_recreate_race_*`), all in `make test`;
  `top/read_dup_boot` reaches the duplicate-Read-during-its-response corner case.
- QP created again (Architecture document, "QP notice"): firmware's reset write of word 0
  sends a QP notice that every unit holding work of the QP observes (common cell
  `omr_qp_notice`; per-entry QPN copies, no array indexed by QPN), and each ends what it holds
  of the QP's earlier life: the read-request table's entries, the responder's packets in its
  slots (no Read, write-back, QP error, ACK or NAK, placement or CQE), its queued actions, ACK
  requests and CQE records and its scatter writes in flight, the retransmit timer wheel's link
  (a stale table: the earlier link hands out no check, the new life's first arm is applied at
  its visit, so its first timeout is late, never early), the requester ACK handling's jobs and
  queued inputs, the segmenter's turn (no write of words 6 to 8, no further packet; turn done
  `RETRY`), the TX frame builder's frames not yet started, the Read response placement's Read
  records, the descriptor cache's window (also while a request waits), and the QP error
  reports and flushes queued in the completion unit and before it (`omr_fifo_end`); a flush
  that reaches the ACK handling after the re-creation finds the QP out of the error state and
  is dropped. A notice in the error state ends only the read-request table's entries, so a QP
  that firmware moves to the error state keeps its completions and its flush. Checked by the
  top-level re-creation tests (`top/*recreate*`, each failing on the tree before its unit's
  mend: `retx_recreate`, `resp_recreate_serr`, `ack_recreate_flush`, `seg_recreate` (but its
  control run `_ctrl`),
  `txb_recreate`, `desc_recreate`, `rdq_recreate`; `cmpl_recreate_flush` and
  `cmpl_recreate_state` are known failures below), notice cases in `unit/retx_timer`,
  `unit/ack_handler` and `unit/desc_cache`, and `unit/qp_notice` and `unit/fifo_end`.
- RDMA Read requester: one `READ_REQ` per Read WQE (span of its response count), a Read fence
  (nothing more is sent on the QP until the Read is released), response packets checked in the
  requester ACK handling against the context's `una_psn` and `next_psn` (duplicate, unexpected,
  malformed, implied NAK with a Go-Back-N replay of the rest of the Read by a shortened
  `READ_REQ`, one replay per loss episode), payload placed by the Read response placement unit
  (`rtl/rdq`: placement slots, the WQE's SGEs read once per Read into a Read record on the ACK
  handling's read client, writes on DMA write client 3), the
  Read's send CQE only after every placement write of it has its write response, placement
  write or WQE read errors to the QP error state (Transport document, "RDMA Read, requester").
  Checked by `top/rdsmoke_boot`, `top/rdsmoke_enc` (Reads of 0 B to 20,000 B over 1 to 5
  SGEs, memory byte for byte and every CQE), `top/rdsmoke_mix_boot` (30 WQEs, Writes among
  the Reads, PSNs across the 24-bit wrap) and the end-to-end Read runs against the reference
  model, `top/read_req_directed_boot` (up to a 1 MB Read into 16 SGEs) and
  `top/read_req_random_enc`, `top/read_req_random_boot`, `top/read_req_lossy_boot` and
  `top/read_long_loss_boot` (one lost response of a 30-response Read),
  `top/read_long_loss2_boot` (the replay's first response lost too: two shortened
  `READ_REQ`s, `retx_count` 2, `nak_count` 0, well before the retransmit timeout),
  `top/read_long_linerate_loss_boot` (a 16 KB Read at MTU 256 delivered at 25 Gb/s, responses
  merged into jobs, the same response lost in the first pass and in the replay's pass),
  `top/read_long_linerate_enc` (a 256 KB Read delivered at 100 Gb/s, no response dropped) and
  `top/rdsmoke_loss_boot` (a lost middle response: one implied-NAK replay by a shortened
  `READ_REQ`; a lost last response: one timeout replay).
- Requester ACK handling: no state per QP (its position is in context words 9 and 15);
  cumulative ACKs and NAKs for a QP with a job in flight merge into it (a response past the
  job's `next_psn` waits for a fresh job); Read responses in sequence merge into their QP's
  response job (no context read or re-read per response), and an implied NAK at `e + 1` opens
  a new recovery episode (a replay that lost its first response is replayed again); 32 job slots (16 at boot-25g), one of them kept
  for flush requests (so retry exhaustion on many QPs at once cannot deadlock it with the
  completion unit); WQEs released in order by re-reading them from the send queue (own DMA read
  client), with their PSN span from length and MTU, checked against the ACK's MSN; sequence
  NAK, timeout and RNR NAK decisions with retry and RNR limits, remote-error NAKs to the QP
  error stream, error flush of a QP's WQEs; wake (with kick on a replay); timer checks decided
  from context word 15 (timeout, RNR wait over, link again, or stop); an ACK and a timer check
  of one QP in the same cycle: the ACK first, the check then finds the timer touched (no
  replay, no lost ACK); a timer check merges only into a job whose context read is still to
  be issued; a response before `una_wqe_psn` releases nothing.
- Completion unit: CQ contexts with overflow detection, CQEs
  written only after their message's payload write responses; QP error path (reports of the
  context cache, segmenter and TX frame builder merged into one flush episode per QP: error
  state set atomically in the context, one asynchronous event, one flush request to the ACK
  handling; every source holds its report until taken, none is lost); the flush's outcomes when
  the send-queue ring cannot be read (one error CQE naming the SQ index it completes up to) and
  when the context line is lost (an event of its own, code 5, queued apart from the episodes);
  asynchronous event queue on chip or as a ring in DRAM with its own interrupt vector and
  overflow detection (an event that finds the on-chip queue full is lost and counted in
  `AEQ_STATUS.lost` and never holds the QP error path; ring events are staged and CQE
  write-error events wait in a queue with a credit, none lost while the ring has room:
  `top/aeq_full_qperr_boot`, `top/aeq_full_ctx_boot`, `top/aeq_full_ring_boot`,
  `top/aeq_full_ring_werr_boot`); interrupt
  moderation by count and by timer in a programmable time base (`IRQ_MOD_TICK`, holds up to
  10.7 s).
- Register file: AXI4-Lite map from one SystemRDL source (`rtl/regs/omr_regs.rdl`; the C header
  `sw/omr_regs.h`, the IP-XACT (IEEE 1685-2014) memory map `sw/omr_regs.xml` and
  `doc/registers.rst` are generated by `sw/gen_regs.py` and checked in `make lint`), 64 48-bit
  counters in RAM (per-event running totals swept into the counter rows) with snapshot-and-clear.
- Trace buffer (`rtl/trace`, `doc/units/trace.rst`): 4,096 records of 128 bits (256 at
  boot-25g) in one RAM, from seven observed handshakes in `omr_top` (TX request, read-response
  and ACK commands, RX request and response headers, scheduler hand-outs, context cache fills),
  QPN and opcode filters, a trigger with pre- and post-trigger depths and a forced trigger, read
  out through the `TRACE_*` registers at 0x1000; it never holds a source back (a record whose
  input register is still full is counted in `TRACE_LOST`). Unit testbench against a model
  (`unit/trace/*`) and `top/trace_boot` (contents against the frames the MAC sink saw).
- Firmware driver `sw/omr_driver.c` (init, QP and CQ creation, send and receive posting,
  doorbells, CQ polling): compiled warning-free as C11 and C++ in `make lint` and run inside the
  top-level testbench through DPI-C (`top/driver_write_boot`: every firmware step of the run
  through the driver, its register accesses as AXI4-Lite transactions).

## Configurations

`omr_top` parameter `CONFIG`: `0` enclosure-100g (main: 512-bit paths, 16,384 QPs, 512-entry
4-way context cache, 256 descriptor cells of 8 slots) or `1` boot-25g (128-bit paths, 64 QPs,
16-entry 2-way context cache, 8 cells of 4 slots, 1 KB MTU). Every size: `doc/configurations.rst`.
File list: `rtl/omr.f`; FuseSoC (CAPI2) core files `rtl/omr_enclosure-100g.core` and
`rtl/omr_boot-25g.core`, generated from it by `dv/scripts/gen_cores.py` and checked against it in
`make lint` (not run through FuseSoC here: it is not installed on this machine).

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
  `lint/verilator.vlt`), the same on each unit built but not yet in `omr_top` (`LINT_UNITS`),
  alone with each configuration's parameters, Verible format check, register outputs (C
  header, IP-XACT, register reference, testbench table) against the SystemRDL source, FuseSoC
  cores against `rtl/omr.f`.
- `make test`: the frame checker's self-test, then every run in `dv/tests/**/tests.list`
  (unit and two-instance top-level tests, fixed seeds, random initial state, assertions on).
  Each result is printed as it finishes, with a running count; the last line is
  `N passed, M failed`. `PARALLEL=N` sets the builds at a time (default half the cores),
  and the runs at a time while builds remain; then one run per core. The runner compiles the
  Verilator runtime once per flag set and the top-level models' run-time code with -O2. A
  measurement test fails on a missed target or on too few samples; a hung run ends
  at its cycle limit (`+max_cycles` in `tests.list`) or the top-level progress watchdog.
  Known failures (`dv/tests/known_failures.txt`) are matched by the signature of their first
  error; any other failure of a listed run fails.
- `make elab`: Yosys reads the whole design through slang on both configurations, and each unit
  of `LINT_UNITS` alone, and fails on a latch, combinational loop, undriven or multiply driven
  net.
- One run or a group: `python3 dv/scripts/run_tests.py --build build/tests <substring>`
  (for example `top/write_basic_boot` or `unit/ctx_cache`).
- `make coverage` (outside CI for now): coverage builds with Verilator line, branch and user
  coverage, every run (or `COVERAGE_SEL=<substring>`), merged and reported per RTL unit against
  90 %, with the covergroup bins never hit; it fails when a run fails or a figure is below the
  goal. Run here on two priority-encoder runs only.

Tools: Verilator 5, slang, Verible, Yosys with read_slang, Python 3 with scapy,
systemrdl-compiler, peakrdl-cheader and peakrdl-ipxact.

## Measured results

Cycle counts printed by the tests (`MEASURE` lines of `make test`; a missed target fails its
run, listed as a known failure), enclosure-100g unless named, beside the specification's
targets. Figures from the `make test` of `.ci/run` on a clean clone of this tree (8-core machine),
except where a line names another run:

| Target (specification) | Measured | Test |
|---|---|---|
| Last RX beat to the ACK's first beat: at most 60 core_clk cycles | 56.3 cycles (worst of 8) | `top/lat_ack_enc` |
| Doorbell to first TX beat: at most 40 cycles plus one memory read (20), specified with descriptor and context hits; measured on a zero-length Write, whose one memory read is the WQE refill that the doorbell starts | 74.5 cycles (worst of 6, best 74.1): **missed** | `top/lat_doorbell_enc` |
| 4 KB Writes on 64 QPs, all hits, MAC paced at 100 Gb/s: TX idle under 3% of ready cycles with work pending | 0.00% idle (256 frames) | `top/tput_4k_64qp_enc` |
| 64-byte Writes across 256 QPs, MAC always ready, each QP's doorbell written back to back while the block sends: at least one packet every 5 cycles | 4.14 cycles per packet (256 QPs, 8 Writes each, 2,048 packets); one Write per QP with the doorbells written back to back by a pipelined AXI4-Lite manager: 4.76 (seed 1; 4.69 to 4.79 on seeds 2 to 6, run by hand) | `top/tput_64b_256qp_enc`; `top/tput_64b_db_enc` |
| 1,024 QPs against 512 context entries, 200-cycle memory latency: 4 KB throughput within 10% of all-hit | 97.7% of all-hit (97.70 against 99.95 Gb/s, 2,048 frames on 1,024 QPs) | `top/tput_ctx_miss_enc` |
| Selective repeat, one drop per 1,000 packets: goodput at least 90% of loss-free | 92.6% of loss-free (89.97 against 97.11 Gb/s, 1,000 4 KB Writes); Go-Back-N 92.2% (89.53 Gb/s) | `top/tput_sr_loss_enc` |

Unit-level figures: context cache hit latency 8 cycles and one request accepted per cycle all-hit
(`unit/ctx_cache` tput runs); descriptor cache hit latency 2 cycles and doorbell hint to refill
request 4 cycles, and with 256 QPs four to a set (QPNs equal in their low 8 bits) 768 of 768
requests after a doorbell hint were hits without waiting, while 1,024 QPs in turn took one
refill per request (`unit/desc_cache`); the DMA engine reaches 64 reads and 32 writes outstanding
(`unit/dma_engine`); the requester ACK handling takes 2.47 cycles per ACK at enclosure-100g
(256 ACKs on 256 QPs, 32 job slots) and 14.48 at boot-25g with the unit's default of 4 slots,
one kept for flushes (63 on 63; **missed**; 5.86 with 8 slots on a private copy of the bench),
4.63 with the 16 slots `omr_top` sets at boot-25g (`unit/ack_handler/tput_boot16`),
context hits of 8 cycles and 20-cycle DRAM for the WQE re-read, against at most 5, the
specification's 64-byte Write rate (`unit/ack_handler/tput_enc`, `tput_boot`, `tput_boot16`); the doorbell scheduler hands out a doorbell for an idle QP 3 cycles after
its handshake with every list empty (the unit document's figure) and, with four classes at
quanta 4:8:12:24, gives packet shares within 0.02 of deficit round-robin (`unit/doorbell_sched`).
At the top level (boot-25g, MAC always ready): three QPs limited to 1, 1.5 and 2 bytes per
core_clk cycle send 0.9981, 1.5005 and 1.9909 bytes of frames per cycle (within 2 %) beside an
unlimited QP at 7.44 (`top/rate_limit_boot`; at enclosure-100g 4, 6 and 8 bytes per cycle
measured 4.0012, 5.9950 and 8.0017, `top/rate_limit_enc`); four classes at quanta 1:2:3:4 with burst 1 get
packet shares of 0.1062/0.2024/0.2934/0.3981 on the wire (within 0.02), and a frozen scheduler
lets one turn through per step (`top/sched_drr_boot`). All are printed by `make test`.

Synthesis (OpenROAD flow on ASAP7, boot-25g, slow corner, before placement; `doc/synthesis.rst`),
with crossing bounds on every path between the clocks and unit budgets that add up to one
period per interface (50 % outside each port between units; the block's ports 30 %): each unit
alone (`make synth`; the seven units changed this stop measured on the current RTL, the others
before), 12 of the 16 units have no failing core_clk path; the requester ACK handling
(-1,353.5 ps), the context cache (-313.2 ps), the completion unit (-78.4 ps) and the segmenter
(-35.7 ps) miss. Ten units have combinational input-to-output paths, which these budgets leave
no time (-195.7 to -736.0 ps). Measured before this stop's RTL changes: the whole boot-25g
netlist (`make synth-boot`, 729,131 cells) has -895.8 ps on core_clk (235
endpoints, in the ACK handling and the trace buffer) and +1,644.3 ps on mac_clk; its crossings
pass their check (worst Gray pointer +2,375.7 ps against 2,500 ps). Enclosure-100g was not run
with these constraints.

## Known issues

Features not yet built (specified in `doc/`):

- Key and translation unit: built (`rtl/key`: key cache, page cache, four walks in flight) and
  tested alone (`unit/key_unit`), but not wired into the datapath and its registers are not
  in the register file: remote addresses are used as DRAM addresses and keys are not checked.
- RDMA Read requester: one Read per QP outstanding (the Read fence: Writes and Reads behind a
  Read wait for its completion), and a response waiting for its check or its Read's WQE read
  (once per Read) holds the response payloads of other QPs behind it (Read response placement
  document, "Not built"). A merged Read response is checked against the context its job read
  earlier, so a QP error set in that window lets responses be accepted until the flush request
  is taken.
- The shipped driver does not yet complete its records from an error CQE with flags bit 2 (the
  send-queue ring could not be read) or from an event with code 5 (QP context lost), and a
  failed context fill is not retried (Completion unit, "Flush outcomes"; both hardware
  outcomes are built and run by `top/axi_err_desc_boot` and `top/axi_err_ctx_boot`).
- Raw Ethernet queues: the RX steering unit is built alone (`rtl/raw`: classification of
  frames that are not the transport, Toeplitz hash, indirection table with a torn-free commit;
  tested alone by `unit/raw_steer` against its own Toeplitz hash and the RSS verification
  vectors) and not wired; the raw
  receive rings, raw send queues and their registers are not built, so frames that are not the
  transport are dropped with the reason of the check they fail.
- The debug window reads context lines only (not descriptor cells, timers, keys).
- CI targets coverage (`make coverage` exists outside CI), formal and mutants; `make pnr`
  (boot-25g is far past the flow's whole-design size, and the unit-by-unit layout flow is not
  built: `make synth` synthesizes and times the units alone but lays none out), the gate-level
  test and the Icarus reset-from-X check.
- Corner cases not reached: an SLVERR in mid-gather with other QPs' CQEs bound for the same
  CQ (no test targets it). An ACK in the cycle its timer fires is reached by `top/retx_gbn_boot`
  and `top/retx_sr_boot` (a race phase at `RETX_TICK` 4 cycles). A duplicate Read during its
  response is reached by `top/read_dup_boot`. A PSN wrap inside a selective-repeat window with a loss is reached by
  `top/retx_sr_boot`; a context write-back racing a miss on the same QP in the context-cache unit test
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

- Requester ACK handling with Read responses: 106,579 cells at boot-25g with 16 job slots
  (`make synth`, unit alone), over the 40,000 cells of a layout run, and -1,353.5 ps of setup
  slack (below).
- Retransmit timer wheel: 15 on-chip bits per QP at enclosure-100g (14 list link, 1 armed bit);
  with the scheduler's 16 (2-bit state, 14-bit list link) and the context cache's poison bit the
  block holds 32 per QP, the whole budget of 32 (Architecture document, "On-chip state indexed
  by QPN"). Its re-arm is lazy (a timeout fires between T and about 2T after the last re-arm; a
  touch such as an RNR wait takes effect within 2^8 + 1 ticks, 2^4 + 1 at boot-25g); every armed
  QP costs the ACK handling one timer check (a context read and write) per link, at most every
  2^8 ticks. Its event outputs are wired to the counter block at indices 104 to 107 and the
  read-request table's at 108 to 111 (the register document still lists them unassigned).
- Context cache: set-bits, clear-bits and field writes are applied atomically at the data
  stage, but there is no read-for-update lock: two clients that each read a word and write it
  back whole (operation 0) can still lose an update. The unit testbench drives operation 0
  only: the other operations are exercised by top-level runs alone.
- The segmenter reports a WQE failing a check other than its length (opcode, `nsge`, `nseg`)
  with status 8 (local DMA error): no status of its own is specified. No run reaches more QP
  error reports pending than the sources hold (the lossless holding is checked by reasoning and
  lint only).
- Context cache: while its spill queue holds requests (blocked-miss table or descriptor pool
  exhausted), spilled requests come back about one per 10 cycles, and requests of QPs whose
  line keeps a stale spill mark spill too, hits included, for as long as the episode lasts (in
  the unit spill test, before its hot lines' marks were cleared, such hits waited behind held
  fills for over 2,000 cycles); a write of the whole line is still filled first.
- Context cache: a write-back entry whose every attempt failed stays allocated until the
  completion unit takes the QP's error report; while reports are not taken such entries are
  not available to dirty evictions. A poisoned QP that keeps being requested keeps an error
  line (clean, evictable) in its set, like any hot QP.
- Doorbell scheduler: the class cache is direct-mapped (256 entries at enclosure-100g, 8 at
  boot-25g); active QPs of equal low QPN bits evict each other's classes, and each such QP
  queued while others are queued or looked up costs a context read (class lookup) again.
- Requester ACK handling: while one QP receives an ACK every cycle or two, its job is not
  written back in a cycle it is merged into and walks again after a merge moved its boundary,
  so its `una_psn` and wake can be delayed for as long as the burst lasts (not measured).
- Requester ACK handling: a WQE release costs a re-read of the send queue, serial per job (one
  request in flight per job: one segment first, then up to 8), so an ACK that covers many WQEs
  of several segments needs several memory round trips; each job also waits for a context read,
  so throughput across QPs rests on the job count: 32 jobs at enclosure-100g (67,524 generic
  cells and 14,850 flop bits for the unit alone, against 20,649 and 4,666 with 8 jobs), 16 at
  boot-25g. The RX parser still drops an ACK that finds the response queue full (it cannot
  supersede a queued ACK of the same QP); the lost ACK's WQEs then wait for their timeout.
- Requester ACK handling, found by its unit test (`unit/ack_handler/tput_boot`, listed in
  dv/tests/known_failures.txt): the unit's boot-25g default of 4 job slots, one of them kept
  for flush requests, takes 14.48 cycles per ACK against at most 5 (11.06 with all four open
  to events) (enclosure-100g 2.47 with 32 slots). With 8 slots (a private copy
  of the bench) it takes 5.86, still a miss, for 20,511 generic cells and 4,682 flop bits
  against 13,015 and 3,046 (about 43,000 ASAP7 cells, past one 40,000-cell layout run).
  `omr_top` sets 16 at boot-25g all the same (4.63 cycles per ACK, `unit/ack_handler/tput_boot16`; 36,980 generic cells and 7,912 flop bits, about 78,000 ASAP7 cells, past one layout
  run): with 4, the response queue overflowed under 48 QPs of 64-byte Writes and lost final
  ACKs left WQEs waiting for their retransmit timeout (`top/sched_drr_boot` ended on its
  progress watchdog); with 8 it was at the edge and, once the DMA engine, timer and completion
  changes moved the run's timing (the DMA read throughput in the run unchanged), dropped 71
  ACKs as `BUF_FULL`: ACKs arrive about every 59 cycles, so 8 jobs allow about 470 cycles per
  job, and a job's context read mostly misses the 16-entry context cache and its WQE re-read
  shares 8 outstanding reads.
- Requester ACK handling: a merged ACK past the job's `next_psn` (read when the job started)
  used to be capped there and its release lost, so the last WQE of a QP could stay without
  its CQE when no later ACK came (`top/tput_64b_256qp_enc`, 69 QPs); such a response now waits
  for the job to finish and starts a job with a fresh context read, holding the input (and
  other QPs' responses behind it) meanwhile.
- Requester ACK handling unit test: the document leaves open, and the model accepts either
  reading of, which merged NAK sets a job's kind and whose RNR code an RNR wait's link uses, and
  the retry count written on retry exhaustion; not run are reset under traffic and Read
  responses (not built); nak_count near saturation is not started (it would hide merged NAKs
  from the words the model matches).
- Retransmit timer wheel: the shortest tick is 4 cycles (an empty slot's visit), and a tick
  keeps up only when it is at least 4 + 2 cycles per entry walked per slot on average; below
  that the wheel falls behind and loses ticks (at 2 cycles all the time). `omr_top` checks its
  `RETX_TICK` parameter (0 or 4 to 65,535); the wheel's `cfg_retx_tick` input is not checked.
- Responder: with receive WQEs, Send placement and the error path it grew (Yosys census of the
  unit alone, RAMs kept as memories: boot-25g 42,868 cells and 10,963 flip-flops,
  enclosure-100g 58,917 and 12,640; not run through the flow), `omr_resp_psn` and
  `omr_responder` are past the 600-line guideline.
- Responder: packets are processed in arrival order, so a context miss, or a receive-WQE fetch
  that no prefetch covered, holds other QPs' packets behind it (a waiting packet is not
  parked), and a packet's payload stays in the RX request partition until it is placed. At
  boot-25g that partition holds three 1 KB-MTU frames (66 of its 256 entries each), about 270
  cycles of back-to-back Writes at the testbench's link rate, so a frame must be placed within
  about 180 cycles of its arrival. A context miss of the receiving QP costs the memory latency,
  the context cache's own 50 to 60 cycles around the fill (seen in `top/write_random_boot`; its
  document gives about 26) and the fill's wait on the R channel behind other clients' bursts (at
  most 16 beats each: read bursts are 256 bytes at boot-25g), so the margin against `BUF_FULL`
  is small when such misses come in a row under two-way traffic. A fetch reads min(5, `rq_pi` -
  `rq_ci`) segments, not the WQE's own `nseg`, so with more WQEs posted a short WQE is still
  read as five; at boot-25g the receive-WQE client's 512-byte reorder-buffer share holds such a
  fetch, so it is issued at once. Out-of-sequence Send packets
  are not placed under selective repeat (resent). Open Send messages of ready-to-send QPs can
  hold every receive-WQE slot for as long as their requesters wait (a message its peer
  abandoned, until firmware moves its QP to the error state or creates it again); Sends of
  other QPs that need a slot meanwhile get RNR NAKs.
- Segmenter: a QP without rate-limiter tokens ends its turn (`TOKENS`) and is re-queued, so it
  polls until its bucket has refilled (parking until the eligibility time is not built); a QP
  whose WQE request the descriptor cache answers with hit 0 (no room to wait, its cell held
  by another QP; a request short of a refill credit waits for one) ends with `RETRY` and polls the same way; the
  scheduler does not hand out the SQ index, so the first WQE request waits for the context
  read. The window's `una_psn` and `sq_done` are read once per turn. A selective-repeat replay
  takes a turn of its own (one packet); the next turn goes on from the saved position. The
  per-slot arrays are still flops, not `omr_ram_*` RAMs.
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
  from 4 and 2 to 2 and 1 sixteenths (boot-25g: context 2, receive WQE 2, gather 8), and
  boot-25g's reorder buffer from the requirements' 2 KB to 4 KB (six clients of at least 256
  bytes each). Not measured.
- RDMA Read responder: a duplicate Read looks up its QP's entries one by one (2 cycles each)
  while new Reads wait behind it; a duplicate that finds no entry is only counted (event), not
  recorded in a drop record; under selective repeat, packets placed out of order after a Read
  that was still missing are not absorbed into `epsn` when it arrives (and an out-of-order last
  packet's `rmsn` count can repeat when it is sent again).
- RDMA Read responder: after a read-response gather error (QP error, NAK 0x63) the
  read-request table is not told, and sends the Read's remaining response packets.
- Segmenter: the word-6 write FIFO now carries, for a turn's last packet, words 7 and 8's
  fields with it (about 190 bits per entry: turn-end flag, slot, QPN, word 6, word 7, ACK
  count, tokens) where the slot index would do (the slot is not reused until that write is
  accepted, so words 7 and 8 could be read from the slot's registers then); about 550 more
  flip-flops at boot-25g (found by review, not changed).
- Descriptor cache: while any request waits for a refill credit, every free credit goes to the
  waiting requests in order and no other decision (a slide, a doorbell hint) starts a refill, so
  one burst of takeovers delays the prefetches of QPs that hold their cells (not measured).
- Requester ACK handling: the worst boot-25g path now starts at the placement unit's
  `rdq_free_valid` input (a merged Read response and a new job's allocation both depend on it
  and on the QPN match), -1,353.5 ps against the unit's input budget; the register-only worst
  path is -922.6 ps (see Missed timing below).
- Descriptor cache: the credit wait is tested only at enclosure-100g (`unit/desc_cache`
  `enc_cwait_s1`, `enc_cwait_s2`, `enc_dm_cwait_s1`: takeovers waiting for a credit with every
  credit held by hint refills); boot-25g's 8 cells cannot hold all 16 refill credits with a cell
  left free for another QP's request, and the unit's reference model still answers hit 0
  without a credit (the phase checks its answers itself).
- QP error flush: packet commands of a flushed QP that the TX frame builder has already taken
  are still gathered and sent after the QP's WQEs are flushed (traced in
  `top/aeq_full_qperr_boot`: a WQE's flush CQE, status 3, at cycle 4,551, its packets taken at
  4,690 and 4,778 and sent from 5,039), so firmware may reuse a source buffer that is still
  being read, and the peer may place those packets; the flush walk does not wait for the QP's
  packets in the TX frame builder (found by analysis, no test checks it).
- TX frame builder: a frame whose gather failed keeps its word of its class's frame ring until
  the completion unit has taken its QP error report (and, for a read response, the ACK path its
  NAK); while every word of a class waits, new commands of that class from every QP are held
  (found by review, not reached by a test).
- Responder: while its scatter-error log holds an entry, the intake takes no header of any QP
  until that internal entry is taken (a short hold, not measured).
- A QP created again while work of its earlier life is in flight: each unit ends what it holds
  at the reset notice (Features built), but a transfer already offered on a stream (`valid`
  raised) completes, and what it carries can still land after firmware's next commands of the
  QP if the receiver holds it that long (none reached without a forced hold):
  - completion unit: an error state write of the earlier life on its context port lands in the
    new life's line if the context cache accepts it only after firmware's whole-line write
    (`top/cmpl_recreate_state_boot`, a known failure: the test holds the acceptance across the
    re-creation; the cache's round robin takes it before the register file's next write); a
    flush presented on its output is handed over after the re-creation, and the ACK handling
    drops it (`top/cmpl_recreate_flush_boot`, a known failure for the handover itself);
  - responder, segmenter, ACK handling: a context write-back offered before the notice and held
    at the context port past firmware's whole-line write would overwrite it (all reorder-buffer
    credits in use that long; review);
  - responder: an ACK or receive-CQE request already offered, and a Send action whose SGE walk
    began (its pieces finish, into the earlier life's buffers), still go out;
  - TX frame builder: a frame whose first beat was issued is sent whole; the ACK path's ACK
    frames of the QP are not ended;
  - descriptor cache: a refill decided the cycle before a notice still reads the earlier ring
    (its segments are dropped);
  - Read response placement: the one response whose placement has started completes its
    writes, into the earlier life's buffer its Read named;
  - the ended work's drops are recorded only in part: the responder's marked retires count as
    QP-state drops and its ended queued work in `evt_ext` bit 3, the TX frame builder's ended
    frames as dropped frames (event 3), the segmenter's ended turns in event 5, the ACK
    handling's ended ACKs, NAKs and Read responses as QP-state drops; the completion unit's and
    the report queues' ended reports and flushes, the ACK handling's ended flush and check jobs
    and the timer wheel's ended checks have no counter event (their units' event bits are in
    use).
- Responder and read-request table: at a QP notice in the error state the table ends the QP's
  entries, but the responder (which ends work at the reset or init state only) still hands over
  the Read of a packet it held then, so that Read is recorded and answered after firmware moved
  the QP to the error state (found by review, not reached by a test).
- Segmenter: a turn ended by a QP notice reports `pkts` with the packets it pushed, ended ones
  included, so the scheduler's deficit counts packets that were never sent (one turn of a QP
  created again).
- Retransmit timer wheel: a notice of the reset or init state for an armed QP waits for a free
  entry of the 4-entry stale table (and for an empty fire FIFO), so firmware's QP command stays
  busy up to one longest link (2^8 + 1 ticks, about 0.66 ms at the default tick) when more than
  four armed QPs are created again within that time (Retransmit timer wheel document, QP
  notice).
- RDMA Read responder: a Read's responses wait for every earlier scatter write of every QP, not
  only its own QP's (no per-QP state), so one QP's slow write responses delay other QPs' Reads.
- Paths read as deep for 400 MHz but not yet timed after placement: context-cache lookup stage 2
  (tag compare to the hit FIFO push and tag word; its enqueue, job, fill and release outputs are
  registered), descriptor-cache stage 2 (it now decides from the cell record only, without the data RAM),
  multi-queue next-pointer RAM to RAM address (context cache and ACK handling), responder PSN
  stage 1, completion stage 1, and new: the completion unit's QP error path (episode table
  compare to its decision register) and event ring (producer-consumer subtract and full compare
  to the push select), the context cache's data stage with the write operation select after
  the forwarding select.
- RX parser: the request and response partitions have fixed equal sizes, and an ACK never
  supersedes a queued ACK of its QP; the response queue holds at most 512 headers (64 at
  boot-25g), and an ACK beyond them is dropped as BUF_FULL.
- Responder: the address of a Write packet is not compared with the previous packet's of its
  message (the 48-bit start would not fit in the context word); after a refusal the responder's
  own QP stays ready-to-send (the responder does not report to the QP error path yet).
- Descriptor cache: with 1,024 active QPs served in turn (16 per set of four cells) every turn
  takes over a cell and waits one memory read latency (`unit/desc_cache`: 2,048 requests, 1.00
  refill per request, none refused), and a doorbell hint of a QP that has lost its cell is
  dropped (the cell record holds the SQ base and size), so the doorbell prefetch covers only the
  QPs that keep a cell, up to four per set (there 768 of 768 requests were prefetched hits);
  a shared pool of the slots with per-QP lists is not built (`doc/units/desc.rst`, "Storage
  arithmetic"). After a DMA error on the last segment of a WQE longer than the
  cell (boot-25g), the window restarts behind the consumer index, and a later doorbell hint can
  refill from there a ring slot firmware has since reused (seen in `unit/desc_cache` random runs;
  the segment is never handed).
- Past the 600-line split guideline (`wc -l`, this stop): `omr_ack_jobs` 1,421,
  `omr_responder` 1,342, `omr_resp_psn` 1,039, `omr_tx_builder` 1,007 (mostly instance wiring),
  `omr_desc_cache` 997, `omr_ack_handler` 853, `omr_doorbell_sched` 852, `omr_ctx_lookup` 823,
  `omr_ctx_cache` 803, `omr_segmenter` 778, `omr_rdq` 765, `omr_retx_timer` 745,
  `omr_rx_parse` 707, `omr_rdrsp` 680, `omr_rx_parser` 651, `omr_regfile` and `omr_resp_rwqe`
  628, `omr_key_pipe` 614, `omr_dma_rd_rob` 607 (and `omr_top`, 2,160, instances and wiring).
- Area: at boot-25g six units are each past the 40,000 cells that one layout run takes
  (`make synth`, units alone): segmenter 130,757, TX frame builder 124,696, responder 119,179,
  requester ACK handling 106,967, context cache 83,818, completion unit 46,675; the segmenter's
  per-slot arrays and the TX frame builder's records sit in flops; the context cache keeps
  whole 1,024-bit lines in its five response registers, its execute stage and its fill
  assembly, as its client ports carry whole lines (word-granular client ports, which change
  every client unit, are not built). Measured on the current RTL of these units (the context
  cache before this stop's changes, which do not touch it).
- Missed timing, boot-25g units alone (`make synth`, slow corner, before placement, with the
  crossing bounds and unit budgets of `syn/unit_constraints.sdc`): requester ACK handling
  -1,353.5 ps, 203 endpoints (input `rdq_free_valid` through `u_jobs` to `u_decide`, logic
  depth; -1,433.5 ps on the current RTL, within the flow's run-to-run spread of the unchanged
  path, and from registers only -922.6 ps before this stop's change, `u_in_reg` through
  `u_jobs` to `u_decide`, timed by a script outside the project), context cache -313.2 ps
  (`m_ctx_rsp_ready` into the request arbiter's free list), completion unit -22.1 ps
  (`u_cq/s1_idx_reg` to the output `s_qperr_ready`; -59.7 ps at enclosure-100g, from the CQ
  context RAM); the segmenter now meets it (+60.3 ps); the units' combinational
  input-to-output paths fail the unit budgets by their own delay (from -145 ps, the timer
  wheel's grant, to -737.8 ps, the ACK handling's). The
  retransmit timer wheel alone: boot-25g +632 ps (7,157 cells); enclosure-100g -3,160 ps on
  1,792 endpoints, unbuffered fanout into the next-pointer RAM's 128 macros (+482 ps after
  the flow's pre-placement repair). Measured on the current RTL of the units this stop changed;
  the others before it. The whole boot-25g netlist (`make
  synth-boot`): core_clk -895.8 ps, 235 endpoints (ACK handling 203; trace buffer 32, -330.2 ps
  from the context cache's `init_busy_reg`), measured before this stop's RTL changes;
  enclosure-100g not run with these constraints. Hold is not checked: only layout checks it,
  and `make pnr` is not run.
- DMA engine: AW takes one burst per two cycles (a one-entry channel register), so a stream of
  one-beat write bursts cannot use every W cycle (AR has a two-entry queue and takes one burst
  per cycle); the four read clients whose addresses
  are 64-byte aligned by the specification (`OMR_DMA_RD_ALIGNED`) are read from the beat
  boundary whatever their low address bits (a bound assertion checks them). At boot-25g the
  gathers' shares (2 KB and 256 bytes) in 256-byte bursts can hold all 8 ARIDs, and a context
  fill or receive-WQE fetch then waits for one to come back (no ARID is kept for the
  latency-critical clients; not measured).
- Counters: a `CNT_SEL` write is held until the sweep visits its counter, a `CNT_CTRL` snapshot
  while the previous snapshot is being folded, and a shadow read of a row not yet folded (each
  at most one sweep round, about 100 cycles); counting depends on a sweep round staying under
  255 cycles (shadow reads at most one in three cycles, as the AXI4-Lite front end issues them).
  No test in `dv/` targets these holds or a select change under traffic; the top-level counter
  checks and a private bench of the bank alone are what ran.
- RX parser: at enclosure-100g the buffer writer's two 512-slot header-slot bitmaps with their
  priority encoders are 18,702 cells of the unit's 99,336 (timing positive); a slot free list
  would be smaller.
- Before this round's testbench changes, `top/write_random_boot` (seed 2) on the merged RTL sent
  its last frame and then never finished (ended by the runner's wall-clock guard; run again
  alone, it stopped at the same frame): undiagnosed. With the current testbench, whose
  stimulus for the same seed differs, seeds 2 to 8 complete. A hang in the requester flow
  (parked QPs and wakes, waiting descriptor requests) that today's stimulus does not reach is
  not ruled out. One suspect, found by reading: the ACK handling caps `una_psn` at the
  context's `next_psn`, which the segmenter wrote only at the end of a turn, so an ACK that
  lands during a long turn moved `una_psn` only to the turn's start; if no later ACK followed,
  a QP parked on its send window (`WINDOW`) would wait for a wake that never comes. The
  segmenter now writes word 6 before it releases any packet that requests an ACK, which removes
  that case.
- The new top-level error tests repeat setup code of the older ones (pair creation, CQ and
  counter reads; e.g. `tput_64b_db_test.sv` and `tput_64b_256qp_test.sv`,
  `park_recreate_test.sv` and `read_dup_release_test.sv`; the re-creation tests
  `resp_recreate_wb_test.sv`, `resp_recreate_serr_test.sv`, `ack_recreate_flush_test.sv` and
  `resp_recreate_rwqe_test.sv`, and this stop's `seg_recreate`, `txb_recreate`,
  `desc_recreate`, `cmpl_recreate` and `rdq_recreate`): not folded into shared tasks yet. A FIFO
  whose entries a QP notice ends is written several times: the common cell `omr_fifo_end`
  (the report queues in `omr_top`, the completion unit's flush queue), the timer wheel's fire
  FIFO, the segmenter's output FIFOs, the ACK handling's output queues, the responder's ACK
  FIFO side copies and the read-request table's input FIFO side copies; the segmenter's arm
  FIFO could be `omr_fifo_end` as it is (the others differ: no push ready, a tail flag for
  merges, drops coordinated with other queues).

Failing or unfinished tests (listed in `dv/tests/known_failures.txt` with the signature of
their failure, reported as KNOWN; any other failure of these runs fails `make test`):

- Missed target: doorbell to first TX beat, 74.5 cycles against 60 (`top/lat_doorbell_enc`,
  signature `MISSED lat_doorbell_0B`: the run fails on the miss alone). The doorbell starts the
  WQE refill at once and the WQE request waits for it, so the path is one refill: about 4
  cycles from the doorbell to the refill request, the DMA engine's 4 + 5 cycles around the
  20-cycle read, 4 cycles from the landing to the WQE response, then the segmenter (about 8
  cycles to the packet command) and the TX frame builder (about 16 cycles plus the MAC FIFO
  crossing); the register file also releases an SQ doorbell only once the context cache has
  accepted its write of `sq_pi` into word 11 (75.2 before that).
- Missed target: `unit/ack_handler/tput_boot` (`MISSED ack_rate`, 14.48 cycles per ACK with
  4 job slots, one kept for flushes, against 5; see the known weaknesses above).
- `top/cmpl_recreate_flush_boot` (signature `handed 1 flushes of the QP`): a flush of the
  earlier life already presented on the completion unit's flush output when the reset notice
  is served completes its handshake after the re-creation (the test's probe holds the
  scheduler's flush ready); the ACK handling's job finds the QP out of the error state and
  drops it, so the new life stays ready-to-send and its two WQEs complete with status 0, but
  the test also requires that no such flush be handed over.
- `top/cmpl_recreate_state_boot` (`CMPL_RECREATE`): the completion unit's error state write of
  a QP's earlier life, offered on its context port before the reset notice, is held by the
  test's probe until after firmware's whole-line and ready-to-send writes, and then sets the
  error state in the new life's line (see the known weaknesses above).
- `make test` is not within the ten-minute aim: in this stop's `.ci/run` on a clean clone of
  main's tested tree (8-core machine, a targeted run of 37 tests beside it for its first
  12 minutes), `make test` took 1,165 s (436 runs, 101 builds: 3,351 s in builds and 3,721 s in
  runs summed wall, 3,512 s and 3,626 s of CPU, user+sys, 7,357 s in all with the frame checks;
  432 passed, 0 failed, 4 known failures; the whole `.ci/run` 1,313 s). The longest runs:
  `top/tput_sr_loss_enc` (325 s), `top/tput_ctx_miss_enc` (320 s), `top/read_req_directed_boot`
  (143 s); the top-level builds took 522 s (boot-25g) and 547 s (enclosure-100g). On two
  cores: not measured on this stop's tree (a run pinned with `taskset -c 0,1` was stopped after
  50 minutes, at 37 runs, while the 8-core runs shared its cores); the previous stop's tree
  (406 runs) took 4,028 s (67 minutes) so pinned, sharing those cores for its first 46 minutes.
  This stop adds 30 runs and 8 unit builds; its new top-level runs take 2 to 11 s each and its
  new unit runs under 2 s, against 7,357 s of CPU for the whole suite.
