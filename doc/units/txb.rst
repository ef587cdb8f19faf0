TX frame builder
================

The TX frame builder (``rtl/txb``, top module ``omr_tx_builder``) turns packet commands into
frames on the AXI4-Stream TX port: request packets from the segmenter (``pkt`` and ``slice``),
read-response packets from the RDMA Read responder (``rdrsp`` and ``rdrsp_slice``) and ACK
frames from the responder (``ackq``). It gathers request payload through DMA read client 2 and
read-response payload through DMA read client 5 (its own gather path), builds the
Ethernet (optional 802.1Q), IPv4, UDP and transport headers and the CRC-32 trailer exactly as
:doc:`../transport`, and crosses to ``mac_clk``.

Modules
-------

=========================== ====================================================================
Module                      Function
=========================== ====================================================================
``omr_tx_builder``          top: job FIFO, wiring, events
``omr_txb_gather``          command slices and slice FIFOs per class, admission (read responses
                            before requests), buffer allocation, header arithmetic, one slice
                            sequencer per class (``rd_req``, ``rsp_rd_req``)
``omr_txb_pkt_buf``         packet buffer RAM and its two rings (requests, read responses)
``omr_txb_writer``          message builder (transport header + gathered payload) into the
                            buffer, one job queue input per class, read responses first at
                            message boundaries; the one CRC-32 (``omr_crc32``) and checksum tree
                            (``omr_csum_tree``) of the block
``omr_txb_ack_path``        ACK frames: transport header, CRC and checksum of their own
``omr_txb_rsp_err``         read-response gather errors: ring of the accepted read-response
                            commands' fields, QP error report and NAK of a failed frame
``omr_txb_hdr_calc``        lengths, UDP source port, IPv4 checksum, pseudo-header sum (3 stages)
``omr_txb_csum_final``      joins CRC and sums per frame, completes the UDP checksum
``omr_txb_frame_queues``    per-class frame records and results; ACK > read response > request
``omr_txb_emitter``         frame beats: header image, rotated message, CRC trailer, tkeep
``omr_txb_mac_fifo``        ``omr_fifo_async`` to ``mac_clk``, a register slice on the port, frame
                            cut handling on resets of one domain
``omr_txb_bth_pack``        transport header image (wiring)
``omr_txb_eth_hdr_pack``    Ethernet/IPv4/UDP header image (wiring)
=========================== ====================================================================

Parameters
----------

``DATA_W`` (512 / 128), ``QPN_W`` (14 / 6), ``TXBUF_BYTES`` (32768 / 4096), ``MAX_MTU``
(4096 / 1024), enclosure-100g / boot-25g. Derived (``localparam``): buffer lines
``TXBUF_BYTES / (DATA_W/8)`` (512 / 256); read-response ring ``max(lines / 4, one largest
message)`` (128 / 66 lines), request ring the rest (384 / 190 lines, at least two largest
messages); request frames queued 64 / 8, read-response frames 16 / 4, writer jobs 32 / 8 in all:
2 read-response jobs and the rest (30 / 6) request jobs, each class with its own credits and job
queue (a queue is in ``omr_ram_1r1w`` behind a two-entry output buffer only when its array is
above 4,096 bits, where the wrapper places a macro: the request queue at enclosure-100g; else in
flops), ACKs 8.
Checked at elaboration.

Ports
-----

``clk``, ``rst``, ``mac_clk``, ``mac_rst``; ``cfg_src_mac[48]``, ``cfg_src_ip[32]``,
``cfg_udp_port[16]``; ``s_pkt_*`` (``valid``, ``ready``, ``qpn[QPN_W]``, ``opcode[8]``,
``psn[24]``, ``ack_req``, ``solicited``, ``msn[24]``, ``raddr[64]``, ``rkey[32]``,
``msg_len[32]``, ``imm[32]``, ``payload_len[13]``, ``nslices[5]``, ``dmac[48]``, ``dip[32]``,
``vlan_en``, ``vlan_tci[16]``, ``rqpn[24]``, ``sport[16]``, ``dscp[6]``); ``s_slice_*``
(``valid``, ``ready``, ``addr[48]``, ``len[13]``, ``last``); ``s_rdrsp_*`` (the ``pkt`` fields);
``s_rdrsp_slice_*`` (the ``slice`` fields); ``s_ackq_*`` (``valid``, ``ready``, ``qpn[QPN_W]``,
``psn[24]``, ``msn[24]``, ``synd[8]``, ``dmac[48]``, ``dip[32]``, ``vlan_en``,
``vlan_tci[16]``, ``rqpn[24]``, ``sport[16]``, ``dscp[6]``); DMA read client ``m_rd_req_*``
(``valid``, ``ready``, ``addr[48]``, ``len[13]``, ``tag[8]``) and ``s_rd_data_*`` (``valid``,
``ready``, ``data[DATA_W]``, ``last``, ``tag[8]``, ``err``); the read-response gather client
``m_rsp_rd_req_*`` and ``s_rsp_rd_data_*`` (the same fields; DMA read client 5,
``OMR_DMA_RD_RDRSP``); ``m_axis_tx_tdata[DATA_W]``,
``tkeep[DATA_W/8]``, ``tlast``, ``tuser``, ``tvalid``, ``tready`` on ``mac_clk``; ``evt[8]``.

Read-response path, driven by the RDMA Read responder (:doc:`rdrsp`): ``s_rdrsp_*`` carries one
command per read-response packet with the fields of ``pkt`` (opcode ``READ_RESP_*``, PSN, MSN,
``raddr`` = offset, ``msg_len``; ``rkey`` and ``imm`` are sent as given, zero) and
``s_rdrsp_slice_*`` its gather slice, with the same rules as ``pkt``/``slice``. The builder
gathers these slices itself on its read-response client: the RDMA Read responder passes an
address and a length, never data, and the gathered bytes go straight into the read-response
ring and through the same writer, CRC and checksum engine as requests.

Command contract (checked by ``omr_tx_builder_chk``): ``payload_len <= MAX_MTU``;
``nslices == 0`` exactly when ``payload_len == 0``; slice lengths 1..4096 that add up to
``payload_len``, ``last`` on the final slice; the header fields are sent as given (the segmenter
zeroes ``imm`` on packets without immediate data, ``rkey`` on Sends).

Structure
---------

::

   pkt/slice --------+                                                    ackq
   rdrsp/rdrsp_slice +-> admission (rdrsp first) --> rd_req (one slice/cycle)  |
                     |   space in ring, frame and job credits   |              v
                     v                                          v        ACK path: BTH ->
               header arithmetic (3) -> frame record   DMA gather data   CRC/csum -> final
                                     -> writer job --> writer: BTH + payload       |
                                                       -> packet buffer lines      |
                                                       -> CRC-32, checksum tree    |
                                                       -> UDP checksum final       |
                                                              |                    |
                            frame queues: request | read response | ACK  <---------+
                                          (record + result per frame)
                                                 | ACK > read response > request, at frame
                                                 v boundaries
                            emitter: header image | rotated message | CRC trailer -> FIFO (4)
                                                 |
                                   omr_fifo_async (16) -> mac_clk slice -> m_axis_tx

Frame layout in the datapath
----------------------------

The *message* of a frame is its transport header followed by its payload (the bytes the CRC
covers). The writer stores it packed in the frame's buffer lines (message byte ``i`` at lane
``i mod DATA_W/8`` of line ``i / (DATA_W/8)``), zero past its end, and streams the same beats
into ``omr_crc32`` and ``omr_csum_tree``. Because the UDP payload starts with the transport
header and every lane offset keeps its byte parity, the checksum tree sums the message with the
right byte order. The UDP checksum is ``~fold(pseudo header + UDP header + message sum + CRC
words)``, the CRC trailer's bytes (least significant first, at an even UDP offset when the
payload length is even) entering as 16-bit words; a computed 0 is sent as 0xFFFF. The IPv4
checksum is computed from the command at admission.

The emitter builds frame beat ``b`` as the OR of three parts, each zero outside its bytes:

* the 42-byte (46 with the tag) Ethernet/IPv4/UDP header image, in beats ``0 .. 45/(DATA_W/8)``;
* the message, rotated up by ``R = 42 mod DATA_W/8`` (46 with the tag) and merged with the
  previous message beat below lane ``R``; message beats start at beat ``42 / (DATA_W/8)``;
* the 4-byte CRC trailer at frame offset ``frame_len - 4`` (a 2-beat window shifted by its lane).

``tkeep`` is all ones except on the last beat (a run of ones from byte 0); ``tuser`` is 0
except on the terminating beat of a frame cut by a core reset (below).
An ACK's message (its transport header) is rebuilt from its record instead of being read from
the buffer.

Buffer partitioning, credits and ACK priority
---------------------------------------------

* The packet buffer (``omr_ram_1r1w``, ``TXBUF_BYTES``) has a request ring and a read-response
  ring; a command is admitted only when its whole message fits in its class's ring, so gather data
  never waits for space and request payload can never use read-response space.
* ACK frames use no buffer space: 8 ACKs can always be built (credits on the ACK queue) whatever
  the request traffic does.
* Credits: frame-queue entries per class and writer jobs are counted at admission and returned by
  the emitter and the writer, so none of the FIFOs that have no backpressure (CRC, checksum, join
  FIFOs, frame queues) can overflow.
* Arbitration at frame boundaries: when a frame's last beat is issued, the next frame is taken
  from the ACK queue if an ACK is complete, else from the read-response queue, else from the
  request queue. An ACK waits at most for the frame being sent.
* Read responses have their own slice sequencer and DMA read client, so their gathers never wait
  behind request gathers. The writer keeps one job queue per class and, at each message
  boundary, starts a read-response job whose first gather beat has arrived (or that has no
  payload) before any request job, and a request job only once its first beat has arrived: a
  read response waits at the writer for at most the request message being written (up to one
  MTU, about 66 cycles for 4 KB at 512 bits), and a job whose data is still in memory never
  holds the writer. At the emitter it waits for at most the frame being sent.

Store and forward and underflow
-------------------------------

A frame is taken by the emitter only when its message is completely in the buffer and its CRC
and checksum are known. Within a frame the emitter issues one beat per core_clk cycle and waits
only for output credits, so it writes the MAC FIFO faster (400 MHz) than the MAC reads it
(312.5 MHz); once the MAC has seen a frame's first beat every later beat arrives in time: no
underflow.

Resets of one domain: either reset flushes the MAC FIFO, and a frame cut by it never reaches the
MAC as a fragment. After ``mac_rst`` (seen on core_clk through ``omr_sync_reset``, in the same
cycle as the FIFO's own flush) the core side discards the rest of a frame it had started to push,
up to its last beat, and the next frame goes whole. After ``core_rst`` alone, a frame whose first
beats have already entered the MAC-side output slice is ended by one terminating beat (one zero
byte, ``tlast``, ``tuser`` = 1: discard) before anything else is sent. A frame still entirely in
the FIFO is flushed whole. ``tuser`` is set on no other beat.

A frame whose gather had an error (``rd_data err``) is dropped whole: its lines are freed and
nothing is sent (event 3). A request frame's gather error is reported on the QP error stream
(``m_qperr_valid``, ``m_qperr_ready``, ``qpn``, status 8) to the completion unit: the QPN (from a
queue of the accepted commands' QPNs, in frame order) is pushed into a report queue of
``REQ_FRAMES + 4`` entries, which holds it until taken. A request command is admitted
(``s_pkt_ready``) only while the accepted commands without a result plus the reports waiting
leave an entry free (a 2-level add and compare of the two queue levels), so every failed frame
finds room and no report is lost; reports that the completion unit has not taken hold only
new request commands.

A read-response frame's gather error (:doc:`../transport`, Read-response gather errors) gives a
QP error report on the same stream (status 8) and a NAK remote operational error (syndrome
0x63, PSN of the dropped packet, the Read's MSN, its destination bundle) through the ACK path.
``omr_txb_rsp_err`` writes each accepted read-response command's QPN, PSN, MSN and destination
bundle into a ring of ``RSP_ERR_DEPTH`` words (``RSP_FRAMES + 4`` rounded up to a power of two:
32 at enclosure-100g, 8 at boot-25g; an ``omr_ram_1r1w``); each read-response frame result (in
frame order) marks its word failed or not. A release pointer follows the results one word per
cycle: a word that did not fail is freed at once; a failed word is read and held in a register
until the report and the NAK have both been taken, then freed. A read-response command is
admitted only while a word is free, so every failed frame has its word and no report or NAK is
lost; words waiting to be taken hold only new read-response commands. The report stream takes a
request report first; a report offered and not taken stays selected until taken. The NAK goes
into the ACK path ahead of the responder's ``ackq`` (``ackq`` waits while a NAK is offered), so
it needs no buffer space and never waits behind request or read-response data.

Hazards and how they are handled
--------------------------------

* Buffer lines are written after their allocation and read only after the frame is complete;
  they are freed after their last read, so the RAM's same-address case cannot occur.
* The writer's fill state is shared by all messages: a message whose last input leaves bytes held
  after a full beat takes a flush cycle (gather data is not taken in that cycle), and a new job
  starts only after it.
* The emitter loads the next frame in the cycle of the previous frame's last beat; each beat
  carries its own overlay and flags down the pipeline, so there is no idle cycle between frames.
* A dropped frame is taken only while the emitter is idle, so its line release never meets the
  release of a frame ending in the same cycle (one release port).
* Configuration inputs are used at admission (IP addresses, port in the checksums) and at
  emission (header image): change them only while the builder is idle.

Latency and throughput
----------------------

* Command to ``rd_req`` (``rsp_rd_req``) valid 3 cycles; command to frame record 5 cycles.
* Last gather beat to the frame's first beat in the MAC FIFO about 15 cycles (buffer write,
  CRC LATENCY 6, join and two checksum stages, queue, emitter 2); an idle builder needs about
  16 cycles from ``ackq`` to the ACK's first beat in the MAC FIFO, and the MAC FIFO crossing
  adds about 5 mac_clk cycles.
* Writer: 3 cycles per 64-byte-payload packet (header, data, flush), one beat per cycle for
  large payloads. Emitter: one beat per cycle, no idle cycle between frames.
* Measured in private smoke runs (enclosure-100g, MAC always ready at 312.5 MHz, not the
  repository's tests): 64-byte payloads, 2,000 commands accepted in 7,742 cycles (one packet per
  3.9 cycles, limited by the MAC side: 3 beats per frame at 312.5 MHz); 4 KB payloads through the
  real DMA engine with 200-cycle AXI latency, 140 Gb/s (see :doc:`dma`); 4 KB payloads with a
  30-cycle gather model, the MAC side busy on 98.5% of its ready cycles.

Counter events (``evt``, index ``OMR_EVT_TXB_LSB + bit``)
-----------------------------------------------------------

=== ===========================================================================================
Bit Event (one pulse per occurrence, registered)
=== ===========================================================================================
0   request frame started
1   ACK frame started
2   read-response frame started
3   frame dropped after a gather error
4   gather read request issued (``rd_req`` or ``rsp_rd_req`` handshake; one pulse when both
    happen in one cycle)
5   cycle in which a command waits for packet-buffer space
6   cycle in which a frame beat waits for room in the MAC FIFO (MAC backpressure)
7   frame beat written towards the MAC FIFO
=== ===========================================================================================

Checkers
--------

``dv/assertions``: ``omr_tx_builder_chk`` (AXI4-Stream TX stability, tkeep shape, tuser only on
a terminating beat, input and ``rd_req``/``rd_data`` handshake stability, the command contract
above),
``omr_txb_gather_chk`` (one class admitted per cycle, admission only with space, each class's
slices only for an admitted packet of that class, credit bounds), ``omr_txb_pkt_buf_chk`` (allocation within free lines, release
within used lines, ring bounds), ``omr_txb_frame_queues_chk`` (no queue overflow, one-hot frame
select), ``omr_txb_emitter_chk`` (output credits, no output FIFO overflow, beat counter, drops only
while idle), ``omr_txb_writer_chk`` (each class's gather data only in a payload phase of that
class, no join FIFO overflow), ``omr_txb_ack_path_chk`` (ACK credits, no join FIFO overflow).

What was run
------------

With the read-response gather error ring (``omr_txb_rsp_err``):

* ``make lint-verilator lint-slang`` and Yosys elaboration of the unit alone at both
  configurations' parameters (``read_slang``, ``proc``, ``flatten``, latch select,
  ``check -assert``): clean.
* Yosys census as below, boot-25g: 51,758 generic cells and 20,697 flip-flops (the ring's words
  in a memory; the output register, pointers and flags in flops). enclosure-100g was not
  counted, and the version was not run through the OpenROAD flow.
* Top-level runs: ``top/axi_err_gather_enc``, ``top/axi_err_gather_boot`` (request-frame
  gather errors through the merged report stream), ``top/axi_err_scatter_boot``, the Read tests
  (``top/read_resp_boot``, ``top/read_resp_enc``, ``top/read_dup_boot``, ``top/rdsmoke_boot``,
  ``top/rdsmoke_enc``, ``top/rdsmoke_mix_boot``, ``top/read_req_directed_boot``,
  ``top/read_req_random_enc``), ``top/write_basic_boot``, ``top/write_basic_enc``,
  ``top/lat_ack_enc`` (56.32 cycles, target 60) and ``top/tput_4k_64qp_enc`` (0.00 % idle):
  passing. No run made a read-response gather fail, so the report and NAK of one were not
  simulated here.

With the read-response gather client and the writer's two job queues:

* ``verilator --lint-only -Wall`` on ``omr_tx_builder`` at both configurations' parameters and
  ``make lint``'s commands on ``omr_top``: clean.
* Private smoke bench with the RDMA Read responder driving ``rdrsp`` (boot-25g parameters, not
  in the repository; :doc:`rdrsp`, What was run): read responses, requests (one and two
  slices, 0 to 1,024 bytes) and ACKs at once, both gather clients modelled, frames checked
  byte for byte (payload, opcode, PSN, CRC-32 trailer), five seeds: passing. The enclosure-100g
  width was not simulated with this version.
* Top-level runs (request traffic only; no Read test ran in the repository's suite):
  ``top/write_basic_boot``, ``top/write_random_boot``, ``top/tput_4k_64qp_enc`` (TX idle 0.26 %
  of ready cycles with work pending, target under 3 %), ``top/lat_ack_enc`` (55.04 cycles, target
  60): passing.
* Yosys census of the unit alone (``read_slang``, ``synth -run :fine``, ``techmap``; generic
  gates, RAMs as memories; not the OpenROAD flow's ASAP7 cells), before this change: boot-25g
  50,033 generic cells and 20,169 flip-flops, enclosure-100g 86,065 and 31,899; after it:
  boot-25g 50,628 and 20,302, enclosure-100g 87,872 and 32,579 (the read-response slice
  sequencer's DMA request slice, 138 flip-flops, and at enclosure-100g the two read-response job
  entries in flops).
* ``syn/synth_units.sh 1`` (the OpenROAD flow, boot-25g, slow corner, before placement) on an
  intermediate version (both job queues of 4 and 8 entries with output buffers, since reduced to
  2 and 6 entries in flops): 129,242 cells, 23,733 flip-flops, 4 macros, worst setup slack
  +636.7 ps on core_clk and +1,973.2 ps on mac_clk. The final version and the version before
  this change were not run through the flow here (the README's 112,367 cells is an earlier
  run).

Before the read-response gather client was split from the request gather (previous version):

* ``verilator --lint-only -Wall`` and ``slang -Werror`` on ``omr_tx_builder`` with the
  enclosure-100g parameters and with ``DATA_W=128 QPN_W=6 TXBUF_BYTES=4096 MAX_MTU=1024``:
  clean. Yosys (``read_slang``, ``proc``, ``flatten``, latch select, ``check -assert``): clean.
* Private smoke simulations (not part of the test suite): random request, read-response and ACK
  commands (payloads 0..MTU, 1..4 slices, tags on and off, zero and set source ports), gather
  errors, random gather latency and backpressure, random tready on mac_clk; every frame compared
  byte for byte with frames built by the testbench's own model (IPv4 and UDP checksums, bitwise
  CRC-32), both widths, several seeds, all checkers bound; also with the gather going through
  ``omr_dma_engine`` and an AXI model that reorders bursts: passing.

Not built or known weak
-----------------------

* The read-response gather client has a 1/16 share of the DMA reorder buffer (1 KB at
  enclosure-100g, 256 bytes at boot-25g), which bounds the read-response bandwidth at high
  memory latency (:doc:`rdrsp`).
* After a read-response gather error the read-request table still hands out the rest of the
  Read's packets (their frames are sent when their gathers succeed); the QP's later requests are
  dropped by the responder once the completion unit has set the error state.
* An ACK arriving just after a frame started waits for that frame (up to 4,178 bytes, about 134
  core_clk cycles at 100 Gb/s).
