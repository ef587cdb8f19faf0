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
``omr_txb_frame_ring``      one per class: a word per accepted command (QPN copy, ended, cut
                            and failed flags; NAK fields for read responses) until its frame
                            has left; QP notice compare; QP error report and NAK of a failed
                            frame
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
flops), ACKs 8; frame rings: request ``REQ_FRAMES + 4`` words (68 / 12), read response
``RSP_FRAMES + 4`` rounded up to a power of two (32 / 8).
Checked at elaboration.

Ports
-----

``clk``, ``rst``, ``mac_clk``, ``mac_rst``; ``cfg_src_mac[48]``, ``cfg_src_ip[32]``,
``cfg_udp_port[16]``; the QP notice, observed: ``s_qpcfg_valid`` (a notice taken on the register
file's ``qpcfg`` stream), ``s_qpcfg_qpn[QPN_W]``, ``s_qpcfg_state[3]``; ``s_pkt_*`` (``valid``, ``ready``, ``qpn[QPN_W]``, ``opcode[8]``,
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
nothing is sent (event 3). Each class has a frame ring (``omr_txb_frame_ring``): every accepted
command writes a word (its QPN in flops; for a read response also its PSN, MSN and destination
bundle, in an ``omr_ram_1r1w``), and the word is released only after its frame has left the
frame queue (sent or dropped) and any report of it has been taken. Each frame result (in frame
order) marks its word failed or not; a report pointer follows the results one word per cycle: a
word that did not fail (or that a QP notice ended, below) is passed at once; a failed word is read
and held in registers until its report (and NAK) have been taken. A command is accepted only
while its class's ring has a word free (request: ``REQ_FRAMES + 4`` words against at most
``REQ_FRAMES`` admitted frames, 2 commands in the command slice and one word being released), so
every failed frame has its word and no report or NAK is lost; words that wait to be taken hold only
new commands of their class.

A request frame's gather error is reported on the QP error stream (``m_qperr_valid``,
``m_qperr_ready``, ``qpn``, status 8) to the completion unit. A read-response frame's gather
error (:doc:`../transport`, Read-response gather errors) gives a QP error report on the same
stream (status 8) and a NAK remote operational error (syndrome 0x63, PSN of the dropped packet,
the Read's MSN, its destination bundle) through the ACK path. The report stream takes a request
report first; a report offered and not taken stays selected until taken. The NAK goes into the
ACK path ahead of the responder's ``ackq`` (``ackq`` waits while a NAK is offered), so it needs
no buffer space and never waits behind request or read-response data.

QP notice
---------

``s_qpcfg_*`` observes the QP notices (Architecture document, "QP notice"). A notice whose state is
not ready-to-send is registered (``omr_qp_notice``) and served the next cycle; it ends every
request and read-response frame of its QPN that the builder holds and whose first beat has not
been issued towards the MAC FIFO. An ended frame is gathered no further, is not sent, gives no QP
error report and no NAK, and frees its lines, frame and job credits and ring word as a dropped
frame does; it is counted as a dropped frame (event 3). A ready-to-send or error notice ends
nothing.
The compare is per entry, on copies of the QPN (no QPN-indexed state):

* Frame rings: one comparator per word sets the ended flag of every word of the QPN. A command
  accepted in the serving cycle is ended too, and so is one offered in that cycle and accepted
  later (its valid was raised before the notice, so it stays offered).
* A command not yet admitted is admitted as usual (it takes its lines and credits), but its
  sequencer issues none of its slice reads: it takes its slices and discards them, and the ring
  word records a cut before any read.
* The packet a sequencer holds (its own QPN copy): from the cycle the notice is served no further
  slice read is issued (not even one offered in that cycle), its remaining slices are discarded,
  and the number of reads issued is written to the word (cut). Reads already issued are drained:
  the writer takes their data and ends the message after the last of them, with that beat, or,
  when the cut comes after that data was taken, in one terminal cycle that writes the bytes held
  (at least one, as the CRC's last beat needs). A writer job cut before any read starts without
  waiting for gather data and writes only the transport header. So the job, CRC, checksum and
  result streams stay in step, and the message never grows past its lines.
* A frame written or being written completes its message and result; the emitter drops it at the
  head of its queue from its word's ended flag, as a failed frame. No request or read-response
  frame is offered to the emitter in the cycle a notice is served, so the flag it reads counts
  that notice.
* A frame the emitter has taken whose first beat has not been issued (waiting for output credit):
  the emitter's copy of its QPN matches and the frame is dropped the same way (its lines freed,
  no beat issued). A frame whose first beat was issued (into the emitter's output FIFO of 4
  beats, which feeds the MAC FIFO) is sent whole: a frame is never cut.
* Reports: a failed word that is ended gives no report and no NAK; one already offered (valid
  raised) is held until taken.

Commands of the QPN accepted after the notice was served are built as usual (the units before
the builder end their own work, and the new life's commands come after the ready-to-send
notice). ACK frames are not ended.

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
  release of a frame ending in the same cycle (one release port); a frame ended before its first
  beat issues no beat, and no frame is taken while it is loaded.
* A ring word's cut is written while its sequencer holds the packet, so before its frame's
  result, and its word is released only after the report pointer and the frame queue have both
  passed it, so the emitter's flag and a waiting report always find their word.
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
0   request frame started (its first beat issued)
1   ACK frame started (its first beat issued)
2   read-response frame started (its first beat issued)
3   frame dropped: its gather had an error, or a QP notice ended it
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
class, no join FIFO overflow), ``omr_txb_ack_path_chk`` (ACK credits, no join FIFO overflow), ``omr_txb_frame_ring_chk``
(acceptance only with a word free; results, frame-queue pops and the report pointer never pass
the words before them; a cut names fewer than 16 reads; report and NAK held until taken).

What was run
------------

With the frame rings and the QP notice (``omr_txb_frame_ring``):

* ``make lint`` and ``make elab``: clean.
* ``syn/synth_units.sh 1`` (the OpenROAD flow, boot-25g, slow corner, before placement):
  124,696 cells, 23,389 flip-flops, 4 macros, 19,004 um^2, worst setup slack +458.2 ps on
  core_clk and +1,965.9 ps on mac_clk; the unit's input-to-output path from ``s_rd_data_valid``
  to ``s_rsp_rd_data_ready`` (the writer's job choice) -366.9 ps, 2 failing endpoints. The
  version before this change, run the same way: 124,233 cells, 23,207 flip-flops, 18,929 um^2,
  +433.2 ps, +1,965.9 ps, that path -435.2 ps (2 failing). enclosure-100g was not synthesized.
* Top-level runs (their seeds in the run list), passing: ``top/write_basic_boot``,
  ``top/write_basic_16sge_boot``, ``top/write_random_boot``, ``top/write_backpressure_boot``,
  ``top/write_reset_cut_core_a_boot``, ``top/write_basic_enc``, ``top/axi_err_gather_boot``,
  ``top/axi_err_gather_decerr_boot``, ``top/axi_err_gather_enc`` (request gather errors through
  the request ring's reports), ``top/read_gather_err_boot`` (a read-response gather error's report
  and NAK), ``top/read_resp_boot``, ``top/read_resp_enc``, ``top/read_dup_boot``,
  ``top/rdsmoke_mix_boot``, ``top/read_req_random_boot``, ``top/read_req_random_enc``,
  ``top/aeq_full_qperr_boot``, every ``top/*recreate*`` run but the three listed as known
  failures (which failed with their listed signatures), ``top/lat_ack_enc`` (56.32 cycles,
  target 60), ``top/tput_4k_64qp_enc`` (0.00 % idle, target under 3 %) and
  ``top/tput_64b_256qp_enc`` (4.14 cycles per packet, target 5).
* No top-level test of the repository ends frames of a QP in the builder; a private smoke bench
  (not in the repository) drove the unit alone at both configurations' parameters: request and
  read-response commands of three QPs (0 to one MTU, 1 to 4 slices), both DMA clients modelled
  with random latency and gather errors, random ``tready`` with long stalls, and up to 80
  notices (reset or error state, each followed by a ready-to-send one) for one QP. It checked
  every frame sent byte for byte, that no frame of an ended command started after its notice,
  that no slice read of it was issued after the notice, the report and NAK counts per QP against
  the failed commands (ended and not), and that rings, lines and credits were all free at the
  end; it reached every case above (a cut after reads and before any, at admission, the
  writer's terminal cycle, the emitter's drop before the first beat). 24 runs at boot-25g and 9
  at enclosure-100g parameters passed; with the notice input tied off (the builder's earlier
  behaviour) it failed (frames of ended commands sent, slice reads after the notice).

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
* A QP notice does not end ACK frames of its QPN queued in the ACK path (up to 8), nor the NAK
  of a read-response gather error once the ACK path has taken it: they are sent.
* The QP error flush does not end frames here: packet commands of a flushed QP that the builder
  has already taken are still gathered and sent after its WQEs were flushed. Ending them would
  need the completion unit's flush requests as a second notice source on every compare (the
  flush stream has its own ready, shared by the requester ACK handling and the scheduler), not
  the QP notice's compare; not done.
