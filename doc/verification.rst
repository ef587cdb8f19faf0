Verification
============

The testbench is written from the specification (:doc:`architecture`, :doc:`transport`,
:doc:`data_structures`, :doc:`configurations`, :doc:`integration`) and never from the RTL. It is
class-based SystemVerilog run in Verilator 5 (``--binary --timing --assert``), on base classes of
the project's own: there is no UVM library and no imitation of its factory, phases or
configuration database. Expected values come from independent models (a shadow memory, the
transaction-level reference model, ``zlib`` and scapy), never from the design.

Environment
-----------

Layers
~~~~~~

=================== ================================================ ===========================
Layer               Parts                                            Folder
=================== ================================================ ===========================
signals             interfaces ``omr_axi_if``, ``omr_axil_if``,      ``dv/env/if/``
                    ``omr_axis_if``, ``omr_clk_if``; bound protocol  ``dv/assertions/``
                    checkers on every bus port of ``omr_top``
bus models          AXI4 memory model ``omr_axi_mem``; AXI4-Lite     ``dv/env/axi/``,
                    manager ``omr_axil_driver``; MAC models          ``dv/env/axil/``,
                    ``omr_mac_tx_sink``, ``omr_mac_rx_source``,      ``dv/env/mac/``
                    ``omr_mac_agent``
network             link model ``omr_link`` joining two ``omr_top``  ``dv/env/mac/``
                    instances; pcap writer ``omr_pcap_writer``;
                    frame checker ``check_frames.py``; malformed     ``dv/scripts/``,
                    RX frames of ``make_rx_cases.py``                ``dv/tests/cases/``
firmware, checking  firmware agent, reference model, end-to-end      (built on the layers above)
                    scoreboard, covergroups
tests               ``omr_test`` subclasses, one per file            ``dv/tests/``
=================== ================================================ ===========================

All classes are in the package ``omr_dv_pkg`` (``dv/env/omr_dv_pkg.sv``), which includes one
class per file in dependency order. A simulation compiles, in this order, with
``+incdir+rtl/include +incdir+dv/env``: the four interface files of ``dv/env/if/``,
``dv/env/omr_dv_pkg.sv``, the three checker files and ``dv/assertions/omr_top_binds.sv``, the RTL,
then the test's own package and top module.

Conventions
~~~~~~~~~~~

- Timing is counted in clock cycles, never in absolute delays, so the environment does not
  depend on a time unit. Classes sample a bus at the rising edge of its clock (the values before
  the edge) and drive it with nonblocking assignments right after the edge. The interfaces
  carry no clocking blocks.
- Every component has its own random generator (``omr_rng``, xorshift64*), seeded from the test
  seed and a hash of the component's name: the sequence of one component does not change when
  another draws more or fewer numbers. ``randomize()`` and ``$urandom`` are not used in
  per-cycle code (``randomize()`` manages about 100 calls a second in Verilator).
- Checks report through ``omr_log::error(id, message)``, not ``$error``, so that a test reports
  several failures and can declare errors it provokes on purpose (``omr_log::expect_error``).
  ``omr_test`` prints ``TEST PASSED`` or ``TEST FAILED: <first error>`` and calls ``$finish``
  (so that coverage data is written); the test runner judges a run by these lines.
  ``omr_log::max_errors`` (20) ends a run early. The bound checkers use ``$error``, which stops
  the simulation at once.
- Seeds: ``+seed=N`` (default 1) selects the test seed; ``+verilator+rand+reset+2`` with
  ``--x-assign unique --x-initial unique`` randomizes the initial state. ``+max_cycles=N``
  (older name ``+watchdog=N``) sets a test's cycle limit; every top-level run states its own in
  ``tests.list``.
- Hung runs end in simulation, not on the wall clock: the cycle limit ends a run that does not
  finish (``ERROR WATCHDOG: cycle limit ...``), and the top-level testbench's progress
  watchdog ends a run in which neither instance makes an AXI4 handshake (CQE writes included)
  or a MAC stream beat for ``+stall_cycles=N`` core_clk cycles (default 100,000, longer than
  the enclosure-100g init walk) while the scoreboard still waits for messages, or a test that
  checks some QPs itself still waits for their completions (``omr_top_test::n_pending()``)
  (``ERROR WATCHDOG: progress ...``, followed by the outstanding WQEs per requester QP and the
  first messages not completed). The runner's wall-clock guard is a last resort.
- Reset: every model watches its interface's ``rst`` at each clock edge and drops what it has
  in flight while it is high. ``omr_clk_if.rst_req`` (and its task ``pulse_reset(n)``) lets a
  test reset a domain under traffic: the top module ORs it into that domain's reset.

Base classes (``dv/env/base/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``omr_log`` (static)
    ``debug/info/warn/error(id, msg)``; ``verbosity`` (0 errors and warnings, 1 info, 2 debug);
    ``max_errors``; ``n_errors``, ``n_warnings``, ``first_error``;
    ``expect_error(id, n)`` counts up to ``n`` errors with that id as expected,
    ``seen(id)`` and ``end_expect(id)`` return how many were reported; ``missed(name)`` records
    a missed measurement target (``missed_names``, ``missed_list()``), which fails the test
    without an error of its own; ``passed()`` (no error and no missed target).

``omr_rng``
    ``new(salt, seed = 0)``; ``next64()``, ``next32()``, ``next8()``, ``range(lo, hi)``
    (inclusive), ``range64``, ``percent(p)``, ``ppm(p)``; static ``global_seed`` and
    ``hash(string)``.

``omr_transaction`` (virtual)
    Unique ``id``; ``convert2string()``; ``compare(rhs, output diff)`` returns 1 when equal.

``omr_component`` (virtual)
    ``name``, ``rng``, ``children``; ``add_child(c)``; ``run()`` (the component's activity);
    ``start()`` forks ``run()`` with ``fork``/``join_none`` once, then starts the children;
    ``report()`` prints end-of-test figures and checks, then the children's.

``omr_driver #(T)``
    Request mailbox ``req_mbx``; ``put(item)`` (non-blocking); ``run()`` takes items in order and
    calls ``drive_item(item)`` (overridden); ``pending()``; ``wait_idle()``.

``omr_monitor #(T)``
    ``subscribe(mbx)``, ``new_subscriber()`` returns a new mailbox; derived monitors call
    ``publish(item)``; every subscriber gets the same handle (copy before changing it).

``omr_agent`` (virtual)
    Groups the driver, monitor and models of one port as children.

``omr_scoreboard #(T)``
    ``new(name, ordered = 1)``; ``add_expected(item)``, ``add_actual(item)`` (or the mailboxes
    ``exp_mbx``, ``act_mbx`` drained by ``run()``); ordered: each observed item is compared with
    the oldest expected one; unordered: matched with the first equal expected item;
    ``compare()`` may be overridden; counts ``n_match``, ``n_mismatch``, ``n_unexpected``;
    ``report()`` flags expected items never observed.

``omr_env``
    Top of a test's component tree; ``wait_idle()`` is overridden by a derived environment to
    wait until stimulus and expected results are drained.

``omr_test``
    ``new(name, clk_vif, watchdog_cycles)`` reads ``+seed`` and the cycle limit
    (``+max_cycles``, or ``+watchdog``) before a derived constructor builds ``env``; has its own
    ``rng``; ``run()`` starts the cycle watchdog and ``env``, calls ``body()``,
    ``env.wait_idle()``, ``env.report()``, ``final_check()``, and ends with ``finish()``
    (``TEST PASSED``, or ``TEST FAILED: <n> errors, first: <error>`` with the missed targets
    appended, or ``TEST FAILED: 0 errors, missed targets: MISSED <name>, ...``);
    ``wait_cycles(n)``. ``measure_target(name, value, unit, op, target, samples, min_samples,
    note)`` prints ``MEASURE <name> <figure> <unit> target <op> <value> : met|MISSED
    (<samples> samples)``; a missed target fails the test (``omr_log::missed``), and fewer
    than ``min_samples`` samples is an error (``MEASURE_SAMPLES``), so that a run that measured
    nothing (an idle share of 100 %, a ratio of 0) never passes.

Interfaces (``dv/env/if/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``omr_axi_if #(DATA_W, ADDR_W, WID_W, RID_W) (clk, rst)``
    The five AXI4 channels with separate write and read ID widths, as on ``omr_top``.
``omr_axil_if (clk, rst)``
    AXI4-Lite, 32-bit address and data.
``omr_axis_if #(DATA_W) (clk, rst)``
    ``tdata``, ``tkeep``, ``tlast``, ``tuser``, ``tvalid``, ``tready`` (tied high and ignored for
    the RX stream, which has no ``tready``).
``omr_clk_if (clk, rst)``
    Clock and reset of one domain for cycle counting, with ``rst_req`` and ``pulse_reset(n)``.

AXI4 memory model (``omr_axi_mem #(DATA_W, ADDR_W, WID_W, RID_W)``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A subordinate on one ``omr_axi_if``, for 512- and 128-bit data (any power of two up to 512) and
48-bit addresses. Storage is sparse, in 64-byte lines allocated on first write; bytes never
written read as ``uninit_byte`` (0) or, with ``uninit_pattern``, a function of the address.

Backdoor (zero time, also while traffic runs): ``write_byte``, ``read_byte``, ``write_bytes(addr,
q)``, ``read_bytes(addr, len, q)``, ``write_le/read_le(addr, value, nbytes)``, ``write_u32``,
``write_u64``, ``read_u32``, ``read_u64`` (little-endian, as the data structures in DRAM),
``fill``, ``fill_random``, ``compare_bytes(addr, q)`` (index of the first difference or -1),
``is_written``, ``clear``.

================================ ==========================================================
Setting (default)                Meaning
================================ ==========================================================
``rd_lat_fixed`` (20),           cycles from the AR handshake until the first R beat may be
``rd_lat_rand`` (0)              presented: fixed + uniform 0..rand
``wr_lat_fixed`` (10),           cycles from the last W beat until the B response may be
``wr_lat_rand`` (0)              presented
``rd_reorder``, ``wr_reorder``   1: any order across IDs (random among the due bursts that are
(1)                              the oldest of their ID); 0: strictly in address order. Always
                                 in order within one ID; a read burst's beats are never
                                 interleaved with another burst's
``aw/w/ar_ready_pct`` (100)      probability of ready in each cycle
``b_gap_pct``, ``r_gap_pct`` (0) probability that valid stays low before a B response or an R
                                 beat (never dropped once high)
``max_rd_accept``,               bursts outstanding in the model beyond which AR / AW ready is
``max_wr_accept`` (0: no limit)  held low
``add_error_range()``            ``(lo, hi, resp, on_read, on_write, count)``: every burst
                                 touching [lo, hi] answers SLVERR or DECERR; count 0: until
                                 ``clear_error_ranges()``, else the next count bursts
``write_on_error`` (0)           an errored write leaves memory unchanged unless set
``err_data_byte`` (0xEE)         data of every beat of an errored read
``check_full_size`` (0)          also report bursts narrower than the bus
``max_burst_bytes`` (1024),      limits of the protocol checks
``boundary_bytes`` (4096)
``check_idle_at_end`` (1)        ``report()`` flags bursts still outstanding
================================ ==========================================================

``set_backpressure(ready_pct, gap_pct)`` and ``set_latency(rd_fixed, rd_rand, wr_fixed,
wr_rand)`` set several at once. Protocol checks, reported as errors with the ids below: burst
type INCR (``AXI_BURST_TYPE``), size not above the bus (``AXI_SIZE``), at most 1 KB
(``AXI_BURST_LEN``), no 4 KB crossing (``AXI_4K_CROSS``), ``wlast`` on exactly the last beat
(``AXI_WLAST``), strobes only on the beat's lanes (``AXI_WSTRB``). Write data may arrive before
its address. Completed bursts (``omr_axi_burst``: ID, address, length, size, response, beats,
and the cycles of the address handshake, the data and the response) go to the mailboxes given
to ``subscribe_writes()`` and ``subscribe_reads()``; the scoreboard uses the write records to
check that a CQE's write is issued only after its payload writes were answered. Statistics:
``n_wr_bursts``, ``n_rd_bursts``, beats, error responses, ``n_rd_reordered``, ``n_b_reordered``,
``max_rd_outstanding``, ``max_wr_outstanding``, ``n_resets``; ``rd_outstanding()``,
``wr_outstanding()``, ``idle()``.

AXI4-Lite manager (``omr_axil_driver``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``write(addr, data, strb, output resp)``, ``read(addr, output data, output resp)`` are blocking
tasks that any number of threads may call: writes run one at a time, reads one at a time, a read
may overlap a write. ``write32`` and ``read32`` report an error response as an error;
``poll32(addr, mask, value, max_polls, wait_cycles, output seen, output data)``. Items
(``omr_axil_item``) may also be ``put()`` and waited for with ``item.wait_done()``. Before each
address and data transfer a random 0..``max_delay`` (3) cycles pass, AW and W independently;
``bready_pct`` / ``rready_pct`` (70) pace the responses; an access without handshake or
response within ``timeout_cycles`` (20,000) is an error. ``init()`` drives the idle values.

MAC models
~~~~~~~~~~

``omr_eth_frame`` holds the bytes of one frame as on the MAC client stream (destination MAC to
the end of the CRC-32 trailer, no preamble or FCS), ``tuser``, the position ``seq`` in its
stream, the cycle and time of its last beat; ``get_u16/get_u32/set_u16/set_u32`` (big-endian),
``copy()``, ``compare()``, ``load_hex(path)`` (the format of ``dv/tests/cases/``).

``omr_mac_tx_sink #(DATA_W)`` receives the DUT's TX stream, publishes each frame (and writes it
to ``pcap`` when set), discards frames with ``tuser`` unless ``keep_tuser_frames``, and checks
``tkeep``. ``pace`` selects ``tready``:

- ``OMR_PACE_ALWAYS``: always high;
- ``OMR_PACE_RANDOM``: high with probability ``ready_pct``;
- ``OMR_PACE_WIRE_RATE``: the line rate ``rate_mbps`` (100,000) seen from a ``clk_khz``
  (312,500) clock. Each frame costs its length padded to ``min_frame_bytes`` (60) plus
  ``preamble_bytes`` (8), ``ifg_bytes`` (12) and ``fcs_bytes`` (4) of line time. A credit, in
  units of bits times ``clk_khz``, grows by ``rate_mbps`` x 1000 per cycle (40 bytes at
  100 Gb/s and 312.5 MHz), capped at one cycle's worth when idle; accepted bytes and each
  frame's overhead use it up; ``tready`` is high while it is positive. The 512-bit bus carries
  64 bytes per beat, so at 100 Gb/s ``tready`` is high on about 62% of the cycles of a long
  burst of frames.

Measurement counters, from ``reset_stats()``: ``ready_cycles``, ``idle_ready_cycles`` (ready
without valid), ``underrun_cycles`` (the same inside a frame), ``n_frames``, ``n_bytes``,
``n_beats``, ``data_gbps()``, ``wire_gbps()``.

``omr_mac_rx_source #(DATA_W)`` drives the DUT's RX stream (no ``tready``) from frames given to
``send()``: ``tkeep`` all ones except on the last beat, ``tuser`` on the last beat when the
frame's ``tuser`` is set, random bytes outside ``tkeep``. Pacing: ``OMR_PACE_ALWAYS`` (back to
back), ``OMR_PACE_WIRE_RATE`` (as the TX sink; leaves ``tvalid`` low inside frames when the bus
is faster than the line), ``OMR_PACE_RANDOM`` (1..16 idle cycles before a frame with
probability ``idle_pct``); ``gap_pct`` adds 1..4 idle cycles before any beat but the first. No
frame starts during reset. ``last_beat_cycle`` stamps the end of the latest frame (for the
last-RX-beat-to-ACK measurement).

``omr_mac_agent #(DATA_W)`` holds both for one DUT: ``tx``, ``rx``, ``tx_frames()`` (new
subscriber mailbox), ``send(frame)``, ``init()``.

Link model (``omr_link #(DATA_W)``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``new(name, end_a, end_b)`` joins two MAC agents: frames A's DUT sends go to B's RX source
(``OMR_LINK_A2B``) and B's to A (``OMR_LINK_B2A``). Per direction and frame, independent random
impairments at rates in parts per million (``set_rates(dir, drop, dup, reorder, corrupt)``):

- drop;
- duplicate (delivered twice);
- reorder: held back until ``reorder_depth`` (1) later frames have passed it, or
  ``reorder_timeout`` (2,000) cycles;
- corrupt: one bit flipped at a random offset at or beyond ``corrupt_min_offset`` (18: every
  such byte is covered by a check on receive, whether or not the frame is tagged); with
  ``corrupt_sets_tuser`` the frame also carries ``tuser``, as when a MAC detects a bad FCS.

``target(dir, n, action)`` applies an action (``OMR_LINK_DROP``, ``_DUP``, ``_REORDER``,
``_CORRUPT``, ``_CORRUPT_FCS``) to the n-th frame (from 1) of a direction instead of the random
draw; several actions may target one frame. ``decide()`` may be overridden to impair frames by
content. ``latency_cycles[dir]`` delays every delivery; ``set_enabled(dir, 0)`` drops everything.
Delivered frames are copies. Counters ``n_in``, ``n_out``, ``n_drop``, ``n_dup``, ``n_reorder``,
``n_corrupt`` per direction; ``history_size()`` and ``history(i)`` list every impairment (direction,
frame number, action); ``reset_counts()`` restarts the numbering and clears the targets.

The top-level link (``omr_top_link``, ``dv/tests/top``) adds rules by content (direction,
destination QPN, PSN, action; each fires once and must fire), limits random reorders to the
QPNs in ``reorder_ok`` and random drops and corruptions to those in ``loss_ok`` (request frames),
drops ACK frames to the QPNs in ``ack_ok`` at ``ack_drop_ppm`` (duplicating them at the
direction's rate), and ``unplug(dir, qpn)`` drops every frame to a QPN (a peer gone away).

Reference model, scoreboard and retransmission
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model (``dv/env/model/omr_ref_model.sv``) predicts Write, Write with immediate,
Send and Send with immediate from the specification: packets (opcodes, PSNs, MSN, remote address
or Send offset, key, length, immediate, ack-request bit, addressing), the send CQE and the
receive CQE. A message that needs a receive WQE (Write with immediate, Send) takes the oldest
receive WQE of the responder QP not yet taken; a Send's payload is placed across that WQE's SGEs
in order (zero-length SGEs skipped), and its receive CQE carries the WQE's wr_id, byte_len, the
immediate, RECV or RECV_IMM and the WQE's RQ index. With ``rnr_retry`` (``enable_retx()``) a
message posted while no receive WQE is there waits for the next one posted (``bound()`` hands it
to the scoreboard then). The responder model (``omr_ref_resp.sv``) follows the delivered frames
through Send packets (the first or only packet takes a receive WQE, else an RNR NAK at ``e``) and,
with ``rnr_retry``, through the NAK episode an RNR NAK starts.

The scoreboard with ``retx_ok`` accepts resends: every request frame is either the next PSN
never sent of its connection (new PSNs in the model's order) or a PSN already sent, compared
field by field with its prediction (the ack-request bit is judged on last packets only); resends
are counted per QP with the newest new PSN at the time (``resends``), which the corner-case
checks read. ``close_qp()`` marks a QP errored: a request frame of it more than ``close_grace``
cycles later fails. Expected error CQEs (``err_cause`` in the environment) are compared in every
field but byte_len.

Probes (``dv/tests/top/omr_tb_probes.sv``, counters in ``omr_tb_probe_pkg``) are bound into the
DUTs for corner cases seen only inside: the ACK/timer race probe on the ACK handling's
``s_rxrsp_hdr_*`` and ``s_tmr_fire_*`` inputs, bound only when the RTL has the timer stream
(``OMR_CTX_REPLAY_SEQ_LSB`` defined); a test that needs it fails when it is not bound. Most
probes only watch unit ports; the re-creation tests' probes of the completion unit, the
doorbell scheduler and the Read response placement also hold a stream for a while by forcing a
unit port's ``valid`` and ``ready`` low (the completion unit's context requests, the
scheduler's ``s_flush_ready``, the placement unit's WQE reads), so that work of a QP's earlier
life is still inside when firmware creates the QP again; each such test checks with the probe
that its corner was reached and fails otherwise.

Frame dumps and frame checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``omr_pcap_writer`` writes classic pcap (little-endian header, version 2.4, link type 1,
snapshot length 65,535; microsecond time stamps, or nanosecond ones with ``ns_resolution``):
``new(filename)``, ``write_frame(frame)`` (time stamp from the frame's cycle and the sink's
``clk_period_ps``), ``close()``. Frames are written as the DUT sent them, without FCS. A TX
sink writes every frame it accepts when its ``pcap`` handle is set.

``dv/scripts/check_frames.py FILE`` decodes every frame with scapy and checks: EtherType (IPv4,
optional 802.1Q tag); IPv4 version, IHL 5, ECN 0, identification 0, DF with offset 0, TTL 64,
protocol 17, total length equal to the frame, header checksum recomputed; UDP destination port,
length, checksum recomputed over the pseudo header (0 is an error on transmit); the transport
header (known opcode, reserved flag bits, syndrome only on ACK and of a defined kind, key only on
Write and Read request, payload length by opcode, message length on only packets); the CRC-32
trailer with ``zlib.crc32``, least significant byte first; at most 4,178 bytes. Options:
``--udp-port``, ``--src-mac``, ``--src-ip``, ``--mtu``, ``--num-qp``, ``--sequence`` (PSN, MSN,
message length and remote-address progression per connection, for traces without
retransmission), ``--expect-frames``, ``--allow-empty``, ``-v``. It prints one line per bad
frame and ``frames: N checked, M bad``; exit status 1 for a bad frame or an empty file, 2 for an
unreadable file. Constants come from ``rtl/include/omr_defs.vh``.

Every top-level test dumps both instances' TX frames (``<test>_cfg<N>_A.pcap`` and ``_B.pcap``
in its working directory) and runs ``check_frames.py`` on each at its end, with the source
addresses, UDP port and QP count of the instance, ``--sequence`` unless the test retransmits or
resets, and ``--allow-empty`` only where the test sends nothing from that instance; a failing
check fails the test. The options are also written to ``<dump>.args``. The test runner starts
each run in a directory of its own and, for every run of ``dv/tests/top``, checks both dumps
again with those options: a missing dump or options file, or a bad frame, fails the run
whatever the simulation printed.

Malformed RX frames
~~~~~~~~~~~~~~~~~~~

``dv/scripts/make_rx_cases.py`` builds, with scapy, one frame per check of :doc:`transport`
("Checks on receive") and three frames that pass every check, into
``dv/tests/cases/rx_malformed/<name>.hex`` (a header of ``//`` comments naming the generator and
the expected drop reason, then the bytes in hex, 16 per line; ``omr_eth_frame.load_hex()`` and
``$readmemh`` read it). ``index.txt`` has one line per file: file, expected reason
(``OMR_DROP_*``) in enclosure-100g, in boot-25g, ``tuser`` on the last beat (0/1), description.
The frames are addressed to MAC 02:4f:4d:52:00:01, IPv4 10.77.0.1, UDP port 0x4D52 from MAC
02:4f:4d:52:00:02, IPv4 10.77.0.2; a test that injects them programs ``SRC_MAC``, ``SRC_IP`` and
``UDP_PORT`` to these values. Frames that pass the RX parser (``OMR_DROP_NONE``) are Writes to QP
1 (QP 64 for the range control); unless that QP is ready to send, the responder drops them with
``OMR_DROP_QP_STATE``. ``make_rx_cases.py --check`` compares the committed files with the
generator's output.

Protocol checkers (``dv/assertions/``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``omr_top_binds.sv`` binds, at compilation-unit scope, ``omr_axi4_manager_chk`` to ``m_axi_*``
(limits by ``CONFIG``: 64 / 8 reads and 32 / 8 writes outstanding), ``omr_axil_sub_chk`` to
``s_axil_*``, and ``omr_axis_chk`` to ``m_axis_tx_*`` (frames of 78 to 4,178 bytes, ``tuser``
only on a last beat: the one-byte beat that ends a frame cut by a core_clk reset) and to ``s_axis_rx_*`` (no ``tready``, ``tuser`` on the
last beat only). Every simulation of ``omr_top`` compiles the three checker files and the bind
file; assertions are on (``--assert``) in every test.

- ``omr_axi4_manager_chk``: valid held and payload stable until ready on all five channels;
  manager valids low from the second cycle of a reset on (``RESET_IDLE``, on for the block's
  port); INCR bursts; size not above the bus; at most
  1 KB; no 4 KB crossing; AW attributes ``awcache`` 0011, ``awprot`` 0, ``awqos`` 0
  (``CHECK_AW_ATTR``); ``wlast`` on exactly beat ``awlen`` (data sent before its address is
  matched when the address arrives); R beats per burst equal to ``arlen`` + 1 for the oldest
  read of the ID; outstanding reads (AR to last R) and writes (AW to B) within
  ``MAX_RD_OUT`` / ``MAX_WR_OUT``; with ``UNIQUE_RID`` (one ID per outstanding read, as
  :doc:`integration` states) no AR reuses an outstanding ID; B and R only for IDs with an
  outstanding request (B: address and all data done).
- ``omr_axil_sub_chk``: both sides' valid and payload stability; subordinate valids low from
  the second cycle of a reset on (``RESET_IDLE``, on for the block's port); B only after both address and data, R only after an address; never
  EXOKAY; at most ``MAX_OUT`` (16) outstanding.
- ``omr_axis_chk``: valid and payload stable until ready (``HAS_READY``); ``tvalid`` low from
  the second cycle of a reset on (``RESET_IDLE``, on for ``m_axis_tx_*``; off on
  ``s_axis_rx_*``, whose source, the testbench's MAC model, keeps ``tvalid`` through a mac_clk
  reset, and off by default for the self-test's buses); ``tkeep`` a run of ones
  from bit 0, all ones before the last beat; ``TUSER_MODE`` (1: only on the last beat, 2:
  never); frame length within ``MIN_FRAME_BYTES`` / ``MAX_FRAME_BYTES`` unless ``tuser`` marks
  the frame.

The bookkeeping of each checker (outstanding counts, per-ID FIFOs of burst lengths, beat
counters) is updated with nonblocking assignments, so that every assertion sees the state
before the clock edge. No property uses the sequence operators ``or``, ``within`` or ``[->N]``,
which Verilator accepts without checking. ``REPORT_ERROR = 0`` makes a checker count failures
(``fail_count``, ``last_fail``) instead of calling ``$error``, for self-tests that plant faults.

No checker tests for unknown values: Verilator simulates two states, so ``$isunknown`` is always
false there, and no test runs in a four-state simulator yet (the reset-from-X check of the
synthesized netlist in Icarus, which the specification's sign-off asks for, is not built). The
former ``$isunknown`` checks were replaced by checks that can fail in two states: valid outputs
low from the second cycle of a reset on (``omr_axi4_manager_chk``, ``omr_axil_sub_chk``,
``omr_axis_chk``, ``omr_regfile_chk``, ``omr_crc32_chk``, ``omr_csum_tree_chk``,
``omr_toeplitz_chk``, ``omr_multi_queue_chk``): a valid register left out of the reset takes a
random value from the random initial state and fails the check. The checks of unknown data,
keep, enables and RAM addresses (``omr_axis_chk``, ``omr_csum_tree_chk``, ``omr_toeplitz_chk``,
``omr_clock_gate_chk``, ``omr_ram_sp_chk``, ``omr_ram_1r1w_chk``) were removed: no two-state
check stands for them.

Unit checkers on independent observables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bound checker that asserts one RTL net implies another built from it cannot fail. Two unit
checkers were rewritten to check what the unit's ports show, against the checker's own record:

- ``omr_completion_chk`` keeps every send and receive CQE request accepted at the unit's ports
  (with the ``wait_seq`` of a receive CQE) and assembles every CQE image written on its DMA
  write client. Each image must equal a request not yet written (wr_id, byte count, immediate,
  QPN, opcode, status, flags, WQE index; older requests of the same QP and wr_id left behind
  are CQEs dropped on a full CQ), and a receive CQE's write request must not be issued before
  the ``scatter_done_seq`` input has reached its ``wait_seq`` (16-bit modular compare). It
  replaces an assertion that the internal issue signal implies the internal compare it was
  built from.
- ``omr_resp_psn_chk`` uses the ports of ``omr_resp_psn`` only. It records each entry loaded
  (header and the slot's context) in pipeline order and keeps, per QP, the expected PSN and
  selective-repeat bitmap the unit last wrote back. At each retire it classifies the entry
  itself (expected, duplicate at a distance of 2^23 or more, otherwise out of sequence; QP not
  in RTS; ACK timer entry) and checks the event the unit reports against the class from the
  last write-back or from the slot's context (a QP created or changed by another writer since
  its last write-back), that the retire is the oldest entry's, and the written-back expected
  PSN (unchanged after a duplicate or out-of-sequence packet; PSN + 1, plus the consecutive
  PSNs already received under selective repeat, after an accepted packet); outputs are offered
  only with room. It replaces assertions that restated the unit's stage-advance and entry-kind
  equations. Limitation: a fault that yields the class against the other of the two states is
  not seen.

The other checkers in ``dv/assertions`` were not audited for restatements in this round.

Test runner (``dv/scripts/run_tests.py``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 dv/scripts/run_tests.py [--build DIR] [--parallel N] [substring ...]`` builds each
distinct (folder, top module, ``-G`` set) of the selected runs once with Verilator and runs
them, ``--parallel`` builds and ``--parallel`` runs at a time (default half the cores;
top-level builds use ``--top-jobs`` (4) compile jobs each, unit builds one). Each result is
printed as the run finishes, with a running count (``[ 12/196] PASS unit/...``), and flushed;
the summary ends with the time spent in builds and runs (wall seconds and CPU seconds, user
plus system, each summed) and the line ``N passed, M failed``. The CPU sum does not grow with
the machine's load as the wall sum does: divided by the cores of a CI machine it bounds the
suite's wall time there from below.

Build settings, and why (``UNIT_MAKE_VARS`` and ``TOP_MAKE_VARS`` in the runner, make
variables of Verilator's generated makefile). Every build keeps ``--assert``, ``--timing`` and
the random initial state (``--x-assign unique --x-initial unique``); only the C++ compile
differs. CPU seconds (user plus system) as measured on this suite:

- Unit builds compile the model as one file (``VM_PARALLEL_BUILDS=0``, ``V<top>__ALL.cpp``).
  Verilator writes a unit bench as about 80 small files, each of which loads the precompiled
  header of every testbench class, so the compiler's start-up work took most of a build. With
  ``OPT_FAST=-O1`` (below), ten unit builds took 379 s instead of 1,031 s to compile, and their
  62 runs 236 s instead of 291 s. ``OPT_FAST=-O0`` ran the benches about five times slower.
- Top-level builds compile in parallel (``--top-jobs``) from 16 output groups and Verilator's
  split files; the construction and initialisation code (``OPT_SLOW``) stays unoptimised.
- Both kinds compile the model's evaluation code at ``OPT_FAST=-O1`` (Verilator's default is
  ``-Os``): for ``tb_top`` at boot-25g those files took 421 s instead of 528 s (the rest of its
  build, 166 s, is the same), and three of its runs 153 s instead of 169 s. Those three and 20
  more of its runs, and three at enclosure-100g, gave the same transcripts and TX dumps at both
  levels.
- The Verilator runtime (``OPT_GLOBAL``, ``-Os``) is compiled once per ``--extra`` flag set and
  shared by every later build (see the runner's ``build()``).

A run passes when the simulation exits 0, prints ``TEST PASSED`` and no ``TEST FAILED``,
``%Error`` or ``%Fatal``, every ``MEASURE`` line of a top-level run can be read, and, for
top-level runs, both TX dumps pass ``check_frames.py`` again. A failed run's first error line
is its first line containing ``ERROR`` (not ``EXPECTED-ERROR``), ``TEST FAILED``, ``%Error`` or
``%Fatal``, or the runner's own note (exit code, missing ``TEST PASSED``, frame check). Every top-level run must carry ``+max_cycles``. The wall-clock
guard (``--timeout``, 1,800 s) is a last resort: a run it ends fails and is reported as ended
by the guard.

Known failures (``dv/tests/known_failures.txt``), one line per run, ``<run name> |
<signature> | <reason>``. The signature is a substring of the run's first error line, or
``WATCHDOG`` (the first error line names a cycle or progress watchdog), or ``MISSED <measure
name>`` (the run's only failure is that missed target: no error line before the ``TEST FAILED``
line, and no other target missed). A listed run that fails with its signature is reported
``KNOWN`` and counted apart; a listed run that fails otherwise fails; a listed run that passes
fails until it leaves the list; a listed name that matches no run in the test lists fails.

``--transcript`` prints each run's ``SIM`` lines and the files it left (``make sim``);
``--plusarg`` adds a plusarg to every selected run; ``--extra`` adds Verilator flags (a
separate build).

How a test is built
~~~~~~~~~~~~~~~~~~~

A test is one class derived from ``omr_test`` in its own file, a package that includes it, and a
top module ``tb_<name>`` that generates the clocks and resets, instantiates the interfaces and
the DUT (with the bind file compiled, the checkers come along), constructs the test with the
virtual interfaces and calls ``run()``. The constructor builds the environment (models, agents,
link, scoreboards) as children of ``env``; ``body()`` is the stimulus:

.. code-block:: systemverilog

   class write_e2e_test extends omr_test;
     omr_axi_mem #(512, 48, 5, 6) mem;
     omr_mac_agent #(512) mac_a;
     omr_mac_agent #(512) mac_b;
     omr_link #(512) link;

     function new(virtual omr_clk_if core_ci, virtual omr_axi_if #(512, 48, 5, 6) axi,
                  virtual omr_axis_if #(512) tx_a, virtual omr_axis_if #(512) rx_a,
                  virtual omr_axis_if #(512) tx_b, virtual omr_axis_if #(512) rx_b);
       super.new("write_e2e_test", core_ci, 2000000);
       env = new("env");
       mem = new("mem", axi);
       mac_a = new("mac_a", tx_a, rx_a);
       mac_b = new("mac_b", tx_b, rx_b);
       link = new("link", mac_a, mac_b);
       env.add_child(mem);
       env.add_child(mac_a);
       env.add_child(mac_b);
       env.add_child(link);
       mem.set_latency(40, 20, 20, 10);
       mem.set_backpressure(80, 10);
       mac_a.tx.pace = OMR_PACE_WIRE_RATE;
     endfunction

     virtual task body();
       // program the DUT through an omr_axil_driver, place buffers and WQEs with the memory
       // model's backdoor, ring doorbells, wait for CQEs, compare memory with the model
     endtask
   endclass

The unit's ``files.f`` lists ``+incdir+rtl/include``, ``+incdir+dv/env``, the interface files,
``dv/env/omr_dv_pkg.sv``, the checker files (and ``omr_top_binds.sv`` with the RTL of
``omr_top``), the test package and the top; ``tests.list`` has one line per run
(``<run> <top> [-G...] [+...]``).

Decisions where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The memory model applies an error range to a whole burst (every beat of a read) when any of
  its bytes falls in the range; an errored write does not change memory; errored read data are
  bytes 0xEE.
- The TX sink discards frames with ``tuser`` set (a MAC client convention for an aborted frame):
  ``omr_top`` sets it only on the one-byte beat that ends a frame cut by a core_clk reset.
- The link model corrupts bytes from offset 18 on, so that a corruption is always in a field
  that a check on receive covers; the destination MAC, source MAC and VLAN tag are not checked
  on receive.
- The malformed cases include a frame for a destination IPv4 address other than ``SRC_IP``,
  expected to be dropped with reason ``IP_HDR`` (the RX parser accepts only its own address);
  :doc:`transport` does not list this check yet.
- Wire-rate pacing counts padding to 60 bytes; no frame of the protocol is that short.
- Verilator 5.052's associative-array ``prev()`` and ``next()`` find nothing from an index that
  is not in the array (IEEE 1800 searches from any index); the scoreboard's region map inserts
  the address it looks up as a temporary key.

Self-tests of the environment
-----------------------------

``dv/tests/unit/dv_selftest/`` runs the environment without the DUT (``tb_dv_selftest``, at
``DATA_W`` 512 and 128, four runs in ``tests.list``): the memory model against an AXI4 manager
stimulus with its own shadow memory (random bursts with narrow sizes, unaligned starts, partial
strobes and 48-bit addresses; latency, reordering across IDs and backpressure on every channel;
backdoor access; in-order mode; acceptance limit; SLVERR and DECERR ranges, count-limited ones;
reset with bursts in flight), the AXI4-Lite driver against a register model (two threads,
strobes, SLVERR, mailbox items, polling), the TX sink's pacing (the span of 100 frames of 1,000
bytes at wire rate is within 1% of 99 x 1,024 byte times; always ready is one beat per cycle),
the RX source (wire rate within 1%, gaps, ``tuser``), the link model (targeted drop, duplicate,
reorder and corrupt by position with the exact delivery order, latency, random rates with every
frame accounted for), the pcap writer (file read back byte by byte), a hex case file, the base
classes, and planted faults: 22 single faults on separate fault buses, each of which must raise
the expected checker message (and, for burst geometry and ``wlast``, the memory model's error),
and legal frames of 78 and 4,178 bytes that must raise none. The checkers on the legal buses run
with ``$error``. The test finds ``dv/tests/cases/rx_malformed`` by searching upward from its
working directory (the runner starts it inside the build tree), or takes ``+cases=DIR``; it writes
``dv_selftest.pcap`` (or ``+pcap=FILE``) in its working directory.

``dv/tests/py/test_check_frames.py`` (plain Python, no test framework) builds good and bad TX
frames with scapy, writes them in the pcap writer's format and checks that ``check_frames.py``
accepts the good ones and rejects each bad one with the expected message; it checks that the
committed RX cases equal the generator's output and that ``check_frames.py`` judges each case as
its expected drop reason implies. It ends with ``test_check_frames: N passed, M failed``.

What was run: ``python3 dv/scripts/run_tests.py dv_selftest`` (the four ``tests.list`` runs,
through the project's runner: 4 passed, 0 failed) and six further seeds per width, all passed;
``python3 dv/tests/py/test_check_frames.py`` (17 passed, 0 failed); Verilator ``-Wall`` lint and
slang (``-Werror``) are clean on the checkers bound to a stub of ``omr_top`` built from its port
list, in both configurations; the class library and the self-test are clean under slang
(``-Werror``) and under Verilator ``-Wall`` with waivers for what that lint does not follow
(signals driven and class members set through virtual interfaces and handles) and for
constructor arguments named after the members they set; Verible's format check passes on every
file of the environment. The top-level tests were run against ``omr_top``; their results are in
:doc:`test_plan` ("What was run"). No check for unknown values runs (two-state simulation;
see "Protocol checkers").
