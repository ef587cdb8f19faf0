RX parser and steering
======================

The RX parser (``rtl/rxp``, top module ``omr_rx_parser``) takes the MAC client's AXI4-Stream RX
in ``mac_clk``, crosses it into ``core_clk``, checks every frame as it is written into a
store-and-forward buffer, and releases a frame to its destination only after every check of
:doc:`../transport` ("Checks on receive") has passed. Frames that fail, or that do not fit, are
tail-dropped with a reason; the MAC is never stalled.

======================== ======================================================================
Module                   Function
======================== ======================================================================
``omr_rx_parser``        top: RX asynchronous FIFO, MAC-reset detection, the blocks below
``omr_rx_parse``         input stage R1, header capture, header fields, early checks (stage D1),
                         IPv4 header checksum, frame record
``omr_rx_check``         UDP checksum stream (``omr_csum_tree``) and CRC-32 stream
                         (``omr_crc32``) with the CRC region realigned to byte 0
``omr_rx_buf_write``     buffer allocation and credits (stage D2), writer (stages W1 to W3)
``omr_rx_verdict``       joins the check results of each frame, drop reason, release or drop
``omr_rx_queue``         one per destination: buffer partition, header RAM and header-slot FIFO,
                         data-descriptor
                         FIFO, payload reader with realignment to byte 0
======================== ======================================================================

Ports
-----

=================================== =============================================================
Group                               Ports
=================================== =============================================================
clocks, resets                      ``clk``, ``rst``, ``mac_clk``, ``mac_rst``
MAC RX (``mac_clk``, no tready)     ``s_axis_rx_tdata/tkeep/tlast/tuser/tvalid``
configuration                       ``cfg_enable``, ``cfg_src_ip[32]``, ``cfg_udp_port[16]``
received request header             ``m_rxreq_hdr_*``: ``valid``, ``ready``, ``qpn[QPN_W]``,
                                    ``opcode``, ``psn``, ``ack_req``, ``solicited``, ``msn``,
                                    ``raddr[64]``, ``key``, ``msg_len``, ``imm``,
                                    ``payload_len[13]``, ``smac``, ``sip``, ``sport``,
                                    ``vlan_en``, ``vlan_tci``
received request payload            ``m_rxreq_data_valid/ready/data[DATA_W]/last``
received response header            ``m_rxrsp_hdr_*``: the request header's fields and
                                    ``synd[8]``
received response payload           ``m_rxrsp_data_valid/ready/data[DATA_W]/last``
reported drops (QP state, refusal)  ``s_qps_drop_valid[2]``, ``s_qps_drop_qpn[2*QPN_W]``,
                                    ``s_qps_drop_reason[8]`` (``QP_STATE`` or ``REFUSED``)
                                    (bit and field 0 responder, 1 requester ACK handling)
events, status                      ``evt[16]``, ``evt_ext[4]``, ``sts_last_drop_reason[4]``,
                                    ``sts_last_drop_qpn[24]``, ``sts_drop_count[32]``
=================================== =============================================================

Parameters: ``DATA_W`` (128, 256 or 512), ``NUM_QP``, ``QPN_W``, ``RXBUF_BYTES`` (power of two),
``MAX_MTU`` (256 to 4096), defaults enclosure-100g. All are checked at elaboration.

The response header carries ``synd`` in addition to the fields of the architecture's ``rxreq``
list: the requester ACK handling needs the ACK/NAK syndrome. The request header has no ``synd``
(request frames carry zero there; it is not checked).

Pipeline
--------

::

  mac_clk | core_clk
  MAC --> RX async FIFO --> R1 --+--> header register --> X: fields, checks --> frame record
          (16 entries)           |         |                 IPv4 checksum (3 stages) --+
                                 |         +--> D1: early checks, queue, entries        |
                                 |                   |                                  |
                                 |                   D2: credits, allocation            |
                                 |                   |                                  |
                                 +--> W1 - W2 - W3 --+--> buffer write  --- frame done -+
                                 |                                                      |
                                 +--> UDP checksum tree ----------------------- sum ----+
                                 +--> CRC realign (R2) --> CRC-32 ------------- crc ----+
                                                                                        v
                         rxreq hdr / data <-- request queue  <-- V2 <-- V1 <-- result FIFOs
                         rxrsp hdr / data <-- response queue <--

Every stage takes one beat per cycle without backpressure; the only backpressure in the unit is
at the two queues' outputs, and the buffer absorbs it.

Clock crossing
--------------

``omr_fifo_async`` with ``RAM_STORAGE`` 1 (16 entries of ``tdata``, ``tkeep``, ``tlast``,
``tuser``; the entries in the two-clock RAM wrapper ``omr_ram_2c``, on ``fakeregfile_32x46``
macros whose write port is clocked by ``mac_clk`` and read port by ``core_clk``, the RAM's read
register being the FIFO's output register) is written in ``mac_clk`` whenever ``tvalid`` is high and read in ``core_clk`` with ``m_ready`` tied high: the
core side takes one beat in every cycle in which one is visible. It never fills:

- The MAC writes at most one beat per ``mac_clk`` cycle, every 3.2 ns; the core side removes one
  per ``core_clk`` cycle, every 2.5 ns, so it is faster than any write rate and no backlog can
  build up beyond the crossing delay.
- A beat written at time ``w`` is visible to the read side after the write pointer passes
  ``PTR_SYNC_STAGES`` = 3 core_clk flops, the empty flag and the output register: at most about 5
  core_clk cycles, 12.5 ns. Because reads (2.5 ns apart) outpace writes (3.2 ns apart), every
  beat is read within that bound of its write, by induction over the beats.
- The write side sees a beat as freed when the read pointer has crossed back through 3 mac_clk
  flops and its own register: at most about 4 mac_clk cycles, 12.8 ns, after the read.
- So a beat occupies an entry, as the write side sees it, for at most about 25.3 ns, during
  which at most 8 further beats (25.3 / 3.2) can be written: at most about 9 entries are ever in
  use, against 16.

The bound assertion ``a_no_stall`` (``omr_rx_parser_chk``) checks in every simulation that a MAC
beat never meets a full FIFO. When ``mac_rst`` is asserted alone the FIFO flushes. The FIFO's own
reset synchronizers are the only crossing of ``mac_rst``: after every ``mac_rst`` the mac_clk gate
owes a *reset marker*, a FIFO word with its own flag bit, pushed in the first cycle the FIFO takes a
word again (before any beat; a MAC beat offered in that very cycle is cut like one that meets the
flush). On the core side the marker closes a frame whose beats were cut off by the flush, as a last
beat with the error flag, so it is dropped as ``MAC_ERR`` and the next frame is parsed from its
first beat. Since the marker travels in the FIFO behind the flush, it cannot resolve a cycle apart
from it.

A frame cut by ``mac_rst`` after its first few beats may leave nothing on the core side: the
FIFO's reset synchronizer (2 stages) is one stage shorter than its pointer synchronizer (3), so
the beats written in the last mac_clk cycles before the reset are flushed on the core side before
their write pointer has crossed, and the core side is still between frames when the marker
arrives. The marker therefore carries the MAC side's word on the cut (``tkeep`` bit 0): set when,
at the reset, a frame had started and not ended on the MAC side, a beat was offered in the
reset's first cycle, or a cut frame's marker frame (below) was still owed; gathered over the
reset and cleared when the marker is pushed. Between frames, a marker with that bit set is taken
as a one-byte frame with the error flag (the marker frame's shape), dropped as ``MAC_ERR``; one
without it (after a reset between frames) is discarded and counts nothing. So a frame cut by
``mac_rst`` is one ``MAC_ERR`` drop however many of its beats crossed: none (the marker stands
for it), some (the marker closes it). The first word after a core-side reset is never taken as
such a frame: a loss before the core-side reset is not counted (Transport document, "Checks on
receive"), and after a power-up, when both resets are asserted, the MAC side's bit is undefined
(it is gathered from state that only the reset defines). The
FIFO refuses beats only while a reset of either side flushes it (and in the cycle after); a mac_clk
gate in ``omr_rx_parser`` then presents a beat only when the FIFO is ready, so its handshake holds.
A beat that meets the flush, or a flush during a frame, loses the rest of that frame: its later
beats are discarded up to ``tlast`` (no headless tail reaches the parser), and as soon as the MAC is
between frames and the FIFO is ready again the gate pushes a one-byte marker frame with the error
flag, which the parser drops as ``MAC_ERR``: every such loss is counted (after a core-side reset, in
the counters restarted by that reset).

Header parse
------------

R1 registers each beat with its index in the frame. The first ``HBEATS`` beats (the 78-byte
tagged header: 2 beats at 512 bits, 5 at 128) are captured into the header register. With an
802.1Q tag (EtherType 0x8100 at byte 12, checked on the first beat) every field after the tag
moves 4 bytes; the parser reads fields from a view of the header with the tag removed, so each
field has one offset. R1 masks each beat's bytes by ``tkeep``, and a frame's first beat clears
the header register's later beats, so every field is computed from bytes of the current frame
only (bytes the frame does not have read as zero). Fields and check flags are registered one
cycle after the header is
complete (stage X); they stay valid until the next frame's stage X, which is at least two
cycles after this frame's last beat, when the frame record is handed to the verdict.

Checks
------

In the order of :doc:`../transport`, with where each is computed:

============== ============================================================= ====================
Reason         Check                                                         Where
============== ============================================================= ====================
``DISABLED``   ``cfg_enable`` 0 at the frame's first beat                     R1
``MAC_ERR``    ``tuser`` on any beat of the frame (the MAC sets it on the    R1
               last beat; a reset marker closing a cut frame sets it too)
``TOO_LONG``   frame longer than 78 + ``MAX_MTU`` + 4 bytes                  R1 length, V1
``LENGTH``     frame shorter than 74 bytes, or 78 when bytes 12-13 are       R1 length, V1
               0x8100 (ends before the end of its headers)
``ETHERTYPE``  0x0800, or 0x8100 then 0x0800                                 X
``IP_HDR``     version 4 and IHL 5 (byte 0x45), MF clear and offset 0,       X
               protocol 17, destination address = ``cfg_src_ip``
``IP_CSUM``    one's-complement sum of the 10 header words is 0xFFFF         3 stages after X
``LENGTH``     frame length = 14 (18 tagged) + IPv4 total length; UDP        X, V1
               length = total length - 20; total length >= 64
``TOO_LONG``   payload (UDP length - 44) longer than ``MAX_MTU``             X
``UDP_PORT``   destination port = ``cfg_udp_port``                           X
``UDP_CSUM``   field 0 (not computed), or the sum over the pseudo header,    tree, V1
               UDP header and UDP payload is 0xFFFF
``CRC``        CRC-32 trailer                                                CRC stream
``OPCODE``     one of the 18 opcodes of the opcode table                     X
``QPN``        destination QPN below ``NUM_QP``                              X
``BUF_FULL``   no room in the destination queue (see below)                  D2
============== ============================================================= ====================

A frame with several failures is dropped with the first reason in this table, the order of
:doc:`../transport` (Checks on receive). A frame received while disabled is not written and takes
no credit; it is only counted.

The length check requires equality: the specification expects no Ethernet padding (frames are
never shorter than 78 bytes), and a frame longer than its IPv4 length is treated like one that
is shorter. IPv4 options (IHL above 5) and fragments are rejected as ``IP_HDR``; the destination
MAC address is not checked (the MAC filters it).

UDP checksum: the beats go to ``omr_csum_tree`` with the bytes before the IPv4 source address
(26, or 30 tagged) masked off, so the tree sums the source and destination addresses (the
pseudo header's addresses), the UDP header with its checksum field, and the UDP payload
(transport header, payload, trailer). Both start offsets are even, so each byte keeps its
position in its 16-bit word. The remaining pseudo-header terms, protocol 17 and the UDP length,
are added and folded next to the IPv4 checksum (3 stages after X) and joined with the tree's sum
at the verdict: ``fold(sum + fold(17 + udp_len)) == 0xFFFF``.

CRC-32: the region starts at the transport header, frame byte 42 (46 tagged), which is byte
``s`` = 42 or 46 of beat 0 at 512 bits and byte 10 or 14 of beat 2 (``b0``) at 128 bits.
``omr_crc32`` needs the message at byte 0 of each beat and keep contiguous from byte 0, so stage
R2 of ``omr_rx_check`` realigns: realigned beat ``j`` is bytes ``s..B-1`` of frame beat
``b0 + j`` and bytes ``0..s-1`` of beat ``b0 + j + 1``, emitted when beat ``b0 + j + 1``
arrives. The region runs to the end of the frame, trailer included: the CRC-32 of a message
followed by its own trailer (least significant byte first) is the residue 0x2144DF1C, so the
trailer is checked without being extracted. At the frame's last beat with ``n`` bytes: if
``n <= s`` the realigned beat is the last one, with keep ``B - s + n`` bytes; otherwise it is full
and one more beat (the last beat's bytes from ``s``, keep ``n - s``) follows in the next cycle.
That extra beat never meets a regular beat of the next frame, which needs its second beat.
A frame that ends before byte ``s`` of beat ``b0`` has no CRC message (the record says so and
the verdict expects no CRC result; the frame fails ``LENGTH``).

Store-and-forward buffer
------------------------

``RXBUF_BYTES`` (64 KB; 8 KB in boot-25g) is split into two partitions of equal size, one per
destination queue, each an ``omr_ram_1r1w`` of ``RXBUF_BYTES / 2 / (DATA_W/8)`` entries (512 x
512 bits; 256 x 128 bits). The request partition holds Write, Send and Read request frames; the
response partition holds Read responses and ACK/NAK frames. The partitions, and the header and
data-descriptor FIFOs of each queue, are independent, so a backlog of request frames (the
responder waiting for the DMA engine) neither delays nor drops ACKs: they still find room and
credits in their own queue. Equal shares were chosen because RDMA Read responses, the other
user of the response partition, carry payloads as large as Write requests; ACKs use no buffer
space at all (below).

Credits. Each queue has ``HDR_DEPTH`` header credits (the slots of its header RAM) and
``DD_DEPTH`` data-descriptor credits. ``HDR_DEPTH`` is the partition's bytes over the smallest
frame (78 bytes: headers and CRC without payload), rounded up to a power of two: 512 at
enclosure-100g (32 KB / 78 = 421), 64 at boot-25g (4 KB / 78 = 53); ``DD_DEPTH`` is the
partition's entry count (512; 256), since a frame with payload takes at least one entry. So
buffer space, not credits, limits frames with payload, and a queue holds as many frames without
payload as the partition holds minimum frames. Bound for ACKs and NAKs: the response queue holds
up to ``HDR_DEPTH`` headers waiting for the requester ACK handling; one that arrives while
``HDR_DEPTH`` are waiting is dropped as ``BUF_FULL``. An ACK does not supersede a queued ACK of
the same QP (not built).

Only payload is stored: a frame is written from the beat that holds its first payload byte (frame
byte 74, or 78 tagged: beat 1 at 512 bits, beat 4 at 128 bits) to its last beat; the parsed header
record is written once into its queue's header RAM (below). Frames without payload (ACKs,
zero-length Writes, Read requests) take no entries.

Allocation (stage D2, ``omr_rx_buf_write``), per frame, in the cycle after its decision inputs
(D1: two cycles after the beat that holds the opcode, beat ``(42 + 4) / B``, or after the last
beat if the frame is shorter):

- D1 evaluates the early checks (enabled, EtherType, IPv4 header, UDP port, opcode, lengths
  consistent and the payload within ``MAX_MTU``) and computes, from the header's lengths, the
  entries the frame needs (``last_beat - payload_beat + 1``) and its output beats.
- A frame that passes them takes a header credit and, with payload, a data-descriptor credit
  and its entries; if the queue lacks either it is refused (``nospace``) and will be dropped as
  ``BUF_FULL`` unless a check fails. A frame that fails an early check takes nothing and is not
  written.
- The R1 beats reach the writer through a fixed three-stage delay, so a frame's payload beats
  always arrive after its decision; the decision is held in one register until the next frame's
  D2, three or more cycles after this frame's last beat. The writer writes at most the reserved
  count; a frame longer than its headers say fails ``LENGTH``.

Header slots (handles). A frame that takes a header credit also takes a header slot of its
queue: each queue keeps a free bitmap of its ``HDR_DEPTH`` slots, and the slot handed out next
is the lowest free one of the bitmap as it stands after each cycle, registered (``omr_prio_enc``
over 512 bits at enclosure-100g, 64 at boot-25g); a credit guarantees a free slot. The header
record (366 bits; 358 in boot-25g) is written once, two cycles after the frame's header is
complete (stage X + 1), into the queue's header RAM at that slot: the frame's decision (D2)
always precedes it, since the decision beat comes before the header-done beat, and a frame whose
decision came with its header-done beat ends there and takes no credit. From then on only the
slot travels: in the verdict's allocation record, then in the queue's header-slot FIFO.

Header credits and slots return when a header is taken from a queue and when the verdict drops
a frame that held a header credit; entries return when the payload reader frees them. Entries are
freed in allocation order: a written frame that fails a late check (checksum, CRC, QPN) gets a
*discard* descriptor, which the reader pops and frees in one cycle without reading.

Verdict
-------

Each frame produces, in frame order and without backpressure, a frame record (two cycles after
its last beat), an IPv4 checksum result, a UDP checksum sum, a CRC result (unless it has no CRC
message) and its allocation record (when the writer has processed its last beat, so a released
frame is always completely in the buffer). ``omr_rx_verdict`` holds each in a FIFO (16 entries
of flops; a frame's results arrive within about 12 cycles of its last beat and frames are at
least one beat long, so they never fill). The frame record (68 bits without the header) and
the allocation record (33 bits; 37 at 512) come from fixed pipelines two and three cycles behind
the frame's last R1 beat, so the frame record is held one cycle and both enter one FIFO of 64
entries, which lies on RAM macros (the RAM wrapper builds arrays of up to 4,096 bits from
flops). Stage V1 pops the oldest frame's results when all are
present and computes the UDP checksum fold and the length comparisons; stage V2 selects the
reason and, for a released frame, pushes its header slot to its queue's header-slot FIFO and,
with payload, its data descriptor; a dropped frame returns its credit and slot, and one that was
written gets a discard descriptor. One
frame is decided per cycle.

Dispatch and payload output
---------------------------

Opcodes 0x11 to 0x14 (Read responses) and 0x18 (ACK/NAK) go to the response queue, every other valid
opcode to the request queue. Each ``omr_rx_queue`` presents headers in arrival order on
``m_*_hdr_*``: the head of its header-slot FIFO (``HDR_DEPTH`` entries of the slot index) is read
from the header RAM into the RAM's output register, which drives ``m_*_hdr_*`` (``m_*_hdr_valid`` is
a register); a pop reads the next slot in the same cycle, so headers leave one per cycle. Its
payload reader pops data descriptors in the same order and, for a frame of ``n`` output beats, reads
entries ``start`` to ``start + n`` (one read per cycle); output beat ``j`` is bytes ``10..B-1``
(``14..B-1`` tagged) of entry ``j`` and bytes ``0..9`` (``0..13``) of entry ``j + 1``, so payload
byte 0 is at byte 0 of the first beat and the last beat carries ``payload_len mod B`` bytes (all
when zero; the bytes after the payload are don't-care). Reads are issued only when the 4-entry
output FIFO has room for their beats, counting the read in flight. Header and payload are separate
streams: a consumer may take several headers ahead of their payloads (the responder does, to read
contexts early).

An ACK frame's header leaves the parser one cycle after its verdict, whatever the state of the
request queue.

Raw queues and hashed steering (specified, not built)
-----------------------------------------------------

Firmware traffic (the 64 raw Ethernet queues of the requirements, 4 in boot-25g) is steered by a
Toeplitz hash (``omr_toeplitz``, Microsoft RSS definition) over the IPv4 5-tuple through a
128-entry indirection table (``RSS_ENTRIES``). As specified for the build that adds it:

- A frame goes to the raw path instead of being dropped when it has no MAC error, is not too
  long, and is not this protocol: EtherType other than IPv4, IPv4 protocol other than UDP, or
  UDP destination port other than ``cfg_udp_port``. Frames of this protocol that fail a check are
  still dropped with their reason.
- Hash input: source address, destination address, source port, destination port (96 bits, in
  that order, big-endian) for UDP and TCP over IPv4; source and destination address (64 bits) for
  other IPv4; frames that are not IPv4 go to raw queue 0. The key (320 bits) and the table
  (entry = raw queue number) are registers.
- A third buffer partition holds raw frames whole (from byte 0); each raw queue is a ring in
  DRAM of firmware-posted buffers, written through a DMA write client, with a completion entry
  per frame in the queue's completion ring and the raw queue's interrupt vector.
- Counters: frames per raw queue and raw drops for lack of a posted buffer.

The classification, hash and table are specified and built alone as :doc:`raw`. Until the raw
path is wired in, such frames are dropped with the reason of the check they fail.

Events and status
-----------------

``evt`` bit mapping (single-cycle pulses, registered; counter index ``48 + bit``):

====== ===================================================================================
Bit    Event
====== ===================================================================================
0      frame received (every frame, one pulse per frame)
1-10   dropped with reason ``OMR_DROP_*`` = bit (1 MAC error ... 10 QPN range)
11     dropped, ``QP_STATE``: a released frame for a QP not in ready-to-send, reported by
       the responder or the requester ACK handling on ``s_qps_drop_*`` (they check the QP
       state); pulsed one cycle after the report, independently of the frame outcomes
12     dropped, ``BUF_FULL``
13     dropped, ``TOO_LONG``
14     request frame released to the responder
15     response frame released to the requester ACK handling
====== ===================================================================================

``evt_ext`` (counter index ``96 + bit``): bit 0 dropped, ``DISABLED`` (a frame received while
``cfg_enable`` is 0, sampled at its first beat: not written, only counted); bit 1 dropped,
``REFUSED``: a request refused by the responder, reported on ``s_qps_drop_*`` and pulsed one
cycle after the report; bits 2 and 3 zero.

Every received frame pulses bit 0 and exactly one of bits 1 to 15 other than 11, or
``evt_ext[0]``, in the same cycle. ``sts_last_drop_reason`` and ``sts_last_drop_qpn`` (the
destination QPN field when the frame passed checks 1 to 5 of :doc:`../transport` -- MAC error,
frame length, headers' end, EtherType, IPv4 header -- else 0; the QP's number for a reported
``QP_STATE`` or ``REFUSED`` drop) are updated by every drop (a frame dropped by the verdict wins
over a report in the same cycle, and the responder's report over the ACK handling's);
``sts_drop_count`` counts all drops, reported ones included, modulo 2^32. Two ``QP_STATE``
reports in one cycle pulse bit 11 in two consecutive cycles (a count of pending pulses,
saturating at 15, keeps the order). They feed ``RX_DROP_LAST`` and ``RX_DROP_TOTAL``.

Latency and throughput
----------------------

One beat per cycle in every stage: the unit takes the MAC's full rate (a beat per ``mac_clk``
cycle: 160 Gb/s at 512 bits, 40 Gb/s at 128 bits) with no backpressure. One frame per cycle at
the verdict and in each queue's header path; payload readout one beat per cycle with one idle
cycle per frame.

From a frame's last beat on ``s_axis_rx`` to its header on ``m_rxreq_hdr``: about 5 cycles of
crossing, 1 (R1), 1 (CRC realignment), 6 (``omr_crc32`` at 512 bits, plus 1 when the last beat holds
bytes past the region offset), 1 (result FIFO), 1 (V1), 1 (header-slot FIFO), 1 (header RAM read):
17 to 18 core_clk cycles. A development simulation of the parser with the responder and a context
model measured 31 to 33 core_clk cycles from the last RX beat to the ACK request (see :doc:`resp`);
the top-level latency test is the reference measurement. The UDP checksum result is ready 3 cycles
before the CRC result, so the CRC stream sets the latency.

RAMs and storage
----------------

- Buffer partitions: 2 x ``omr_ram_1r1w`` 512 x 512 (256 x 128 in boot-25g).
- Header RAMs: 2 x ``omr_ram_1r1w`` 512 x 366 bits (2 x 64 x 358 in boot-25g), each record
  written once; header-slot FIFOs 2 x 512 x 9 bits (2 x 64 x 6, RAM-backed ``omr_fifo_sync``);
  data-descriptor FIFOs: 2 x 512 x 25 bits (2 x 256 x 24); verdict frame and allocation record
  FIFO 64 x 105 bits (64 x 101).
- Clock crossing: 16 x 579 bits (16 x 147) on ``omr_ram_2c`` (``fakeregfile_32x46`` macros).
- Flops: the header register (1,024 bits; 640 in boot-25g), the header record stage (366; 358),
  the writer delay (3 x 512), the output FIFOs (2 x 4 x 513), the verdict's 16-entry result FIFOs,
  the two slot bitmaps (2 x 512; 2 x 64).

What was run
------------

The reset marker's cut report (section "Clock crossing"): ``make lint-verilator lint-slang
lint-format`` and Yosys elaboration of ``omr_rx_parser`` alone pass on both configurations; the
boot-25g runs ``top/rx_malformed``, ``top/write_basic`` and the eight ``top/write_reset*`` runs
(mac and core resets under traffic, cut frames) pass, as do at enclosure-100g
``top/rx_malformed``, ``top/write_basic``, ``top/write_reset_core_a`` and
``top/write_reset_cut_core_b``. A frame cut after one or two beats is run by a new top-level
test written separately from this design; that test was not part of this list.

This round (header handles, the RAM-backed crossing, the shared record FIFO): ``make lint`` and
``make elab`` clean; slang elaboration of every RX module alone at its defaults; the boot-25g
top-level runs (all 34 of the list: ``top/rx_malformed``, ``rx_fields``, ``rx_runt``,
``rx_protocol``, ``rx_refuse``, ``write_*``, ``regs_check``, ``cq_overflow``, ``axi_err_*`` and the
rest) pass or fail only as listed in the known failures (28 pass, the 6 listed ``axi_err_*`` runs
fail with their signatures); at enclosure-100g ``top/write_basic``, ``write_random``,
``write_reset_core_a``, ``rx_malformed``, ``rx_fields``, ``rx_runt``, ``rx_protocol``,
``rx_refuse``, ``regs_check``, ``cq_overflow`` and ``lat_ack`` pass (``lat_ack`` 56.32 cycles
against at most 60). ``make synth SYN_UNITS=rxp``: 37,859 cells at boot-25g (was 58,362), 99,336 at
enclosure-100g with +1,039.8 ps (core_clk) and +1,505.7 ps (mac_clk) before placement. No test of
the parser alone exists in ``dv/``. Before it was merged into ``omr_fifo_async``
(``RAM_STORAGE`` 1, now run by ``unit/fifo_async/ram_*``), a private bench (outside the
repository) of the parser's own FIFO alone, 147-bit words at 312.5 MHz in and 400 MHz out with random valid and ready, once with the
behavioural array and once with ``OMR_ASAP7_MACROS`` and the ``fakeregfile`` simulation models,
passed 174,982 words in order each; ``omr_ram_2c`` is run in ``dv/`` only through
``omr_ram_1r1w`` and ``omr_fifo_async``.

Earlier:

The top-level runs ``top/rx_malformed``, ``top/write_basic``, ``top/write_random``,
``top/write_imm``, ``top/write_reset`` (both configurations), ``top/lat_ack_enc`` and
``top/tput_64b_256qp_enc`` pass; the last now finishes (2,304 ACKs sent, 2,304 received, no
``BUF_FULL`` drop). A private simulation of the parser alone (outside the
repository), at both configurations, sent runts of every length from 1 to 77 bytes (74 to 77
tagged) each after a frame of three kinds and saw one ``LENGTH`` drop each, a frame received
while disabled dropped as ``DISABLED``, a frame cut by ``mac_rst`` dropped as ``MAC_ERR``, and a
``mac_rst`` between frames counting nothing. The top-level runt, disabled and reset-cut tests
are not written yet.

Not built, simplified or open
-----------------------------

- The raw-queue and Toeplitz steering path (specified above).
- Frames longer than their headers say are dropped (``LENGTH``) rather than trimmed.
- The request and response partitions have fixed equal sizes (space is not shared dynamically),
  and an ACK never supersedes a queued ACK of the same QP; the response queue's bound is its
  ``HDR_DEPTH`` headers (above).
