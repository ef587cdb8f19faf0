DMA engine
==========

The DMA engine (``rtl/dma``, top module ``omr_dma_engine``) is the block's only AXI4 manager.
It serves ``NUM_RD`` = 6 read clients in the block (0 descriptor cache, 1 context cache fills,
2 TX frame builder request gather, 3 requester ACK handling WQE re-read, 4 responder receive WQE
fetch, 5 TX frame builder read-response gather; the unit test drives the first three) and
``NUM_WR`` = 4 write clients (0 context write-back, 1 responder scatter, 2 completion unit, 3 the
RDMA Read requester's response placement), client indices as ``OMR_DMA_*`` in ``omr_defs.vh``.
Both counts are parameters only: a further client is a wider port vector and, if its weight is
not the default 1, one more ``WR_WEIGHTS`` nibble. Client streams are the
``rd_req``/``rd_data`` and ``wr_req``/``wr_data``/``wr_rsp`` streams of :doc:`../architecture`,
as packed vectors (client ``i`` at ``[i*W +: W]``).

Modules
-------

=========================== ====================================================================
Module                      Function
=========================== ====================================================================
``omr_dma_engine``          top: partitions of the reorder buffer, read and write paths, events
``omr_dma_rd_path``         per-client burst splitter carrying the order record; weighted
                            burst arbitration; reorder space reserved at issue; order record
                            write at a request's first burst; ARID allocation; AR queue
``omr_dma_rd_rob``          R capture, slot table, reorder RAM and line-valid bits, the shared
                            order RAM with a 2-entry head FIFO per client, per-client release,
                            rotation, the shared realigner, per-client 2-entry output FIFOs
``omr_dma_rd_realign``      one realigner for all clients: a hold register per client and one
                            merge of rotated raw beats into packed beats
``omr_dma_wr_path``         per-client request register and response records; weighted request
                            arbitration; AW request FIFO, burst splitter, AWID allocation, burst
                            table; B handling; per-client responses; ``scatter_done_seq``
``omr_dma_wr_realign``      write data path: client data mux, rotation, merge, strobes, wlast
``omr_dma_burst_split``     request to INCR bursts inside BOUND_BYTES-aligned blocks
``omr_dma_id_pool``         free-ID allocator (counter after reset, then a FIFO of freed IDs)
``omr_dma_byte_rotate``     log-shifter byte rotation (also used by the TX frame builder)
=========================== ====================================================================

Parameters
----------

========================= ================ ============ ==========================================
Parameter                 enclosure-100g   boot-25g     Meaning
========================= ================ ============ ==========================================
``DATA_W``                512              128          AXI and client data width (64..1024)
``AXI_RID_W``             6                3            ARID width, ``MAX_RD_OUT <= 2^AXI_RID_W``
``AXI_WID_W``             5                3            AWID width, ``MAX_WR_OUT <= 2^AXI_WID_W``
``MAX_RD_OUT``            64               8            read bursts outstanding (one ARID each)
``MAX_WR_OUT``            32               8            write bursts outstanding (power of two)
``RD_ROB_BYTES``          16384            4096         read reorder buffer (``omr_top``; boot-25g
                                                        grown from 2048 so that each of six
                                                        partitions holds 256 bytes; unit test 2048)
``NUM_RD``, ``NUM_WR``    6, 4             6, 4         clients (``OMR_DMA_NUM_RD``,
                                                        ``OMR_DMA_NUM_WR``; unit test: 3, 3)
``RD_SHARE``              {1, 1, 1, 10,    {1, 2, 1, 8, reorder share per read client, sixteenths,
                          1, 2}            2, 2}        client 5 first (``omr_top`` enclosure-100g:
                                                        gather 10, descriptor 2, the others 1;
                                                        boot-25g: gather 8, descriptor, context
                                                        and receive WQE 2, the others 1); engine
                                                        default {2, 2, 2, 6, 2, 2} for six
                                                        clients, {10, 2, 4} for three (unit test)
``RD_MAX_BURST``          1024             256          longest read burst in bytes (power of two,
                                                        one beat to 1 KB; engine default 1024):
                                                        16 beats in both configurations
``RD_WEIGHTS``            {2, 1, 1, 2,     same         read arbitration weights, 4 bits each,
                          1, 1}                         client 5 first (the gathers 2); for three
                                                        clients {2, 1, 1}
``WR_WEIGHTS``            {1, 2, 1}        same         write arbitration weights (scatter 2);
                                                        default 1 for clients 3 and up
``SCATTER_IDX``           1                1            write client counted by ``scatter_done_seq``
``RD_ALIGNED``            6'b011011        same         read clients whose requests start at a beat
                                                        boundary (``OMR_DMA_RD_ALIGNED``: descriptor,
                                                        context, ACK WQE re-read, receive WQE; the
                                                        send and receive queues are 64-byte and the
                                                        contexts 128-byte aligned): no realignment
                                                        hold register; the start offset is taken as
                                                        0 and checked by ``omr_dma_rd_path_chk``;
                                                        engine default none (unit test)
========================= ================ ============ ==========================================

Weights are parameters (no configuration register): a client's deficit round-robin quantum is
its weight times the beats of one 1 KB burst (whatever ``RD_MAX_BURST``). Every parameter is
checked at elaboration (undefined ``omr_param_error_*`` module), including ``RD_SHARE`` summing
to 16.

Ports
-----

``clk``, ``rst``; read clients ``s_rd_req_valid/ready[NUM_RD]``, ``s_rd_req_addr[NUM_RD*48]``,
``s_rd_req_len[NUM_RD*13]``, ``s_rd_req_tag[NUM_RD*8]``; ``m_rd_data_valid/ready[NUM_RD]``,
``m_rd_data_data[NUM_RD*DATA_W]``, ``m_rd_data_last[NUM_RD]``, ``m_rd_data_tag[NUM_RD*8]``,
``m_rd_data_err[NUM_RD]``; write clients ``s_wr_req_valid/ready[NUM_WR]``,
``s_wr_req_addr/len/tag``; ``s_wr_data_valid/ready[NUM_WR]``, ``s_wr_data_data[NUM_WR*DATA_W]``,
``s_wr_data_last[NUM_WR]``; ``m_wr_rsp_valid/ready[NUM_WR]``, ``m_wr_rsp_tag[NUM_WR*8]``,
``m_wr_rsp_err[NUM_WR]``; ``scatter_done_seq[16]``; the AXI4 manager ``m_axi_aw*``, ``m_axi_w*``,
``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*`` exactly as the ``omr_top`` ports; ``evt[8]``.

AXI4 use
--------

* Every burst is INCR, full width (``AxSIZE = log2(DATA_W/8)``), ``AxCACHE = 0011``,
  ``AxPROT = 000``, ``AxQOS = 0``, ``AxLOCK = 0``. Addresses are aligned down to the beat; the
  bytes outside a request are ignored on reads and have zero strobes on writes.
* Bursts never leave a ``BOUND``-aligned block: 1 KB for writes; for reads ``RD_MAX_BURST``
  when the client's partition holds it, else the largest power of two that fits the partition
  (all read clients in boot-25g: 256 B). So no burst is longer than 1 KB or crosses a 4 KB
  boundary. Where the memory returns each read burst's beats without beats of other bursts in
  between (AXI4 allows them, and the block takes them), ``RD_MAX_BURST`` bounds how long one
  burst holds the R channel while data that another client waits for is ready behind it: 16
  cycles in both configurations (at 128 bits a 1 KB burst would hold it for 64).
* ARID and AWID are burst slots from ``omr_dma_id_pool``: an ID is in use by one burst at a time,
  so read data may return in any order across bursts. ``rready`` and ``bready`` are always high.
* W follows AW in burst order. A burst's data may start as soon as its AW is presented
  (``awvalid``), without waiting for ``awready``, as the AXI4 handshake dependencies require;
  if its last beat goes before the AW is accepted, the next burst's data waits for that AW
  handshake. AW may run ahead of W.

Read path
---------

::

   rd_req[c] -> burst splitter[c] (registers: burst address, beats, the request's order record)
   (per client c)                    |  DRR (cost = beats), only clients whose next burst fits
                                     v  their partition (a first burst also needs order-ring room),
                                        with a free ARID
                 grant: reserve lines, slot[ARID] = {c, first line};
                        first burst: order RAM[c][wptr] = order record
                                     |
                                  AR queue (2 entries) -> m_axi_ar

   m_axi_r -> R0 register -> R1 slot table: line = slot.next_line, next_line++ (ring wrap)
           -> reorder RAM write {err, data}; line_valid[line] = 1; rlast frees the ARID

   order RAM (one ring of MAX_RD_OUT records per client) -> prefetch, one read per cycle
   -> head FIFO[c] (2 entries)

   per client: release pointer, head record (offset, beats, flush step), output credits
   -> round-robin among clients whose next line is valid (or flush step) and have a credit
   -> RAM read (P0) -> rotate down by offset, merge with the client's held beat (P1, one shared
      realigner) -> output FIFO[c] (2 entries) -> m_rd_data[c]

* **Requests.** A client's request loads straight into its burst splitter, whose ready is a
  register (high while the splitter holds no request): one request per two cycles per client,
  one burst per cycle in all. The splitter's registers are the client's burst candidate and
  carry the request's order record (tag, start offset, last-beat bytes, raw beats, flush flag).
* **Arbitration.** A client requests when its next burst fits in its ring and, for a request's
  first burst, its order ring has a free entry; a free ARID and room in the AR queue gate the
  accept, not the requests, so a shared stall does not clear deficits.
* **Order records in one RAM.** The grant of a request's first burst writes its order record
  into the order RAM (``omr_ram_1r1w``, ``NUM_RD x MAX_RD_OUT`` records, one ring per client at
  ``{client, pointer}``; in macros from 1 Kbit, the RAM policy): one write per cycle, since one
  burst is granted per cycle. Each client's ring prefetches into a 2-entry head FIFO, one
  prefetch read per cycle (round-robin among clients whose head FIFO, counting the read landing
  and the pop of the same cycle, keeps a free entry), so a client's release never waits for the
  RAM while records wait. A client holds up to ``MAX_RD_OUT`` + 2 requests between its first
  burst and its last packed beat.
* **Reorder space reserved at issue.** The reorder buffer (``omr_ram_1r1w``, ``RD_ROB_BYTES /
  (DATA_W/8)`` lines of ``DATA_W + 1`` bits: data and the error flag) is split into one ring per
  client (``RD_SHARE``). A burst is granted only when its beats fit in the client's ring; its
  lines are reserved in the client's request order, so a request's memory-aligned beats lie in
  consecutive lines. A line is freed when the client's release pointer reads it.
* **Per-client in-order release; a slow client never blocks the others.** Each client's release
  pointer walks only its own ring (its line-valid bits are selected over its partition only),
  and steps only when the client's output FIFO has a credit; a credit freed by a pop is usable
  in the same cycle, so the 2-entry output FIFO covers the 2-cycle loop from a release grant to
  the pop.
  A client that does not take its data fills its output FIFO and then its own ring; its bursts
  stop being granted; the other clients' rings, credits and release steps are unaffected. The
  RAM read port serves one client step per cycle, round-robin.
* **Realignment to packed data.** With ``o`` the request's start offset in its first beat, packed
  beat ``k`` is bytes ``o..BB-1`` of raw beat ``k`` and bytes ``0..o-1`` of raw beat ``k+1``.
  P1 rotates each raw beat down by ``o`` and merges it with the client's previous rotated beat,
  kept in the client's hold register of the one shared realigner (``omr_dma_rd_realign``), so
  steps of different clients interleave freely. A request with ``o != 0`` whose last packed beat needs no more raw bytes gets a flush
  step (no RAM read). Bytes past the request's end in its last beat are zero.
* **Errors.** ``rresp[1]`` (SLVERR, DECERR) is stored with the beat. ``m_rd_data_err`` of a packed
  beat is set if a raw beat that supplied bytes to it had an error response, so every beat is
  still delivered and the error reaches the issuing client with its tag.

Write path
----------

::

   wr_req[c] -> register -> record ring[c] {tag, bursts pending, err}  (MAX_WR_OUT records)
                     |
   DRR (cost = packed beats) among clients with a request, a free record, the data path free
                     |
   grant --> data path: client data mux (D0) -> rotate up by offset (D1)
         |   -> merge with previous beat, strobes, wlast at 1 KB blocks (D2) -> W slice -> m_axi_w
         +-> AW FIFO -> 1 KB splitter -> AWID, burst[AWID] = {c, record} -> AW register -> m_axi_aw

   m_axi_b -> B register -> burst[BID]: record.pending--, record.err |= bresp[1]; AWID freed
   record ring head with pending == 0 -> wr_rsp register[c] -> m_wr_rsp[c]; scatter: count + 1

* One granted request owns the data path until its last beat (arbitration per request, up to
  4 KB); back-to-back one-beat requests are granted every cycle. While the data path or the AW
  FIFO is busy the arbiter's accept is held low, not the clients' requests, so the deficits a
  client has built up over rounds survive the wait: a weight-1 client whose request costs more
  than its quantum (more than 16 packed beats at 512 bits) is still served. A request whose
  bytes spill into one more memory beat than the client sends gets a flush step (the client's
  next data waits a cycle).
* The number of bursts of a request, ``((addr[9:0] + len - 1) >> 10) + 1`` (1..5), is written into
  its record at grant; each B decrements it.
* **Responses per client in request order.** Each client retires its oldest record when all its
  bursts have their B, into its own response register: a client that does not take its responses
  blocks only its own ring.
* ``scatter_done_seq`` counts retired records of the scatter client (modulo 2^16), in request
  order; it advances when the response enters the scatter client's response register, i.e. one
  cycle before ``m_wr_rsp_valid`` of that response can be seen.
* The engine counts a request's data beats from its length; ``s_wr_data_last`` is not used by the
  logic and is checked against the length by the bound checker.

Reorder-buffer sizing: bandwidth-delay product
----------------------------------------------

Data in the reorder buffer stays from the burst's issue (space is reserved then) until the client
takes it, so each client needs at least its bandwidth times (memory latency + transfer time) in
its partition.

* Whole engine (enclosure-100g): one R beat per cycle is 64 B x 400 MHz = 25.6 GB/s. At the
  200-cycle (500 ns) memory latency of the requirements' context-cache target the
  bandwidth-delay product is 25.6 GB/s x 500 ns = 12.8 KB; the 16 KB buffer is larger.
* Gather at 100 Gb/s (12.5 GB/s): with 4 KB payloads a request also takes 64 cycles (160 ns) to
  transfer, so it needs 12.5 GB/s x 660 ns = 8.3 KB; its share is 10 KB (160 lines).
* Descriptor refills for 64-byte Writes at one packet per 5 cycles: 64 B per 12.5 ns = 5.1 GB/s,
  x 500 ns = 2.6 KB; its share is 4 KB.
* Context fills (128 B): 2 KB holds 16 fills in flight, 4 GB/s at 500 ns, far above the miss rate
  of the 1,024-QP target (at most one fill and one write-back per 4 KB packet).
* boot-25g (4 KB, 16-byte beats, 256-byte bursts): 25 Gb/s gather needs 3.1 GB/s x (latency +
  the 16-cycle transfer of a burst); the 2,048-byte gather share (8/16) covers it up to about 240
  cycles of memory latency (2,048 B / 3.1 GB/s = 655 ns). At 128 bits the R channel carries
  6.4 GB/s, about twice the 25 Gb/s gather, so gather data beyond that product only waits in
  the memory ahead of context fills and receive-WQE fetches. The receive-WQE share (2/16, 512 B)
  holds a five-segment fetch (320 B), so the fetch is issued at once (as two bursts when it
  crosses a 256-byte boundary) instead of waiting for its first burst's lines; the context share
  (2/16) holds four 128-byte fills.

Measured (private smoke run of the TX frame builder gathering through this engine, AXI read
latency 200 to 207 cycles, reordering across IDs, 4 KB payloads, MAC always ready): 291 frames of
4,178 bytes in 27,854 cycles, 17.5 GB/s (140 Gb/s). With an 8 KB gather share the same run gave
111 Gb/s, which is why the shares are 10/2/4 and not 8/4/4.

Hazards and how they are handled
--------------------------------

* Same-line read and write in the reorder RAM cannot happen: a line is written only while
  reserved and empty, read only while valid, and freed only after its read.
* A slot (ARID) table entry is rewritten only at issue, while the ID is free, so no R beat can
  hit it then; a freed ID re-enters the pool through a FIFO (two cycles).
* The per-slot next-line counter is read and incremented in one cycle (R1), so beats of one burst
  back to back are handled.
* Records: allocation writes a free record, B updates one in use; never the same record in one
  cycle.
* ``rready``/``bready`` high needs no buffering beyond one register: the RAM takes one beat per
  cycle, the records one B per cycle.

Latency and throughput
----------------------

* Read: request to AR valid 2 cycles (splitter, AR queue); R beat to ``rd_data`` valid 4 cycles
  (R register, RAM write, release and RAM read, rotate and merge into the output FIFO); for a
  request with a start offset the first packed beat also needs the second raw beat. One request
  per two cycles per client.
* Write: request to AW valid 4 cycles, client beat to W valid 3 cycles (and not before its AW),
  last B to ``wr_rsp`` valid 3 cycles.
* AR: one burst per cycle (a two-entry queue, ``omr_fifo_sync`` in flops, whose ready and
  valid are registers, so no path runs from ``arready`` into the arbiter): one-beat reads of
  different clients (descriptor refills, gathers, WQE re-reads) go out back to back. AW: one
  burst per two cycles (a one-entry channel register whose ready is its empty flag, so no path
  runs from ``awready`` into the arbiter; a burst of two or more beats occupies W at least as
  long). Write responses: one per two
  cycles per client (one-entry response registers).
* One R beat and one W beat per cycle; one client step per cycle on the reorder
  read port (one beat per cycle to one client: its 2 credits cover the 2-cycle loop from a
  release grant to the pop, whose credit is usable in the same cycle).
* Writes: one request per two cycles per client (a one-entry request register whose ready is
  its empty flag), one per cycle across clients.

Counter events (``evt``, index ``OMR_EVT_DMA_LSB + bit``)
-----------------------------------------------------------

=== ===========================================================================================
Bit Event (one pulse per occurrence, registered)
=== ===========================================================================================
0   read burst issued (AR handshake)
1   write burst issued (AW handshake)
2   R beat received
3   W beat sent
4   R beat with SLVERR or DECERR
5   B response with SLVERR or DECERR
6   cycle in which a read burst waits for reorder-buffer space
7   cycle in which a read or write burst waits for a free AXI ID
=== ===========================================================================================

Checkers
--------

``dv/assertions``: ``omr_dma_engine_chk`` (AXI channel stability, burst shape, 1 KB and 4 KB
rules, IDs unique among outstanding bursts, outstanding limits, wlast position, rready/bready,
client stream stability, request lengths, read beats per request and last, write data last
against the length), ``omr_dma_rd_rob_chk`` (write to empty lines only, read of valid lines only,
one-hot release grant, output credits, no output FIFO overflow), ``omr_dma_rd_path_chk``
(one-hot grant among requesting clients, grant only with an ID and AR room, partition limits),
``omr_dma_wr_path_chk`` (one-hot grant, record ring bounds, B only on a pending record, retire
only into room, no wlast ahead of its AW), ``omr_dma_id_pool_chk`` (no double allocation or
double free), ``omr_dma_burst_split_chk`` (burst stability and shape).

Area
----

``make synth SYN_UNITS=dma`` (``syn/synth_units.sh 1 build/syn dma``), boot-25g with the
parameters ``omr_top`` passes (``syn/units.txt``: 128-bit data, 4 KB reorder buffer, shares
{1, 1, 1, 10, 1, 2}, 8 reads and 8 writes outstanding, ``RD_ALIGNED``), six read and four write
clients: **37,362 cells**, 5,875 flip-flops, 7 macros (6 ``fakeregfile_128x64``: the reorder
RAM, 256 x 129; 1 ``fakeregfile_64x64``: the order RAM, 48 x 26), 6,908.6 um\ :sup:`2`, worst
setup slack **+856.6 ps** on core_clk (400 MHz) at the slow corner before placement, no failing
endpoint; ``omr_dma_rd_rob`` 16,578, ``omr_dma_wr_path`` 12,695, ``omr_dma_rd_path`` 7,628
cells.

How it came down from 60,108 cells (six read clients, three write clients, each read client
with its own request slice, order FIFO, realignment register and 4-entry output FIFO):

* order records in one shared order RAM (one ring per client, a 2-entry head FIFO each) instead
  of a flop FIFO per client; the request loads straight into the client's burst splitter, whose
  registers carry the order record (no request or burst slices);
* one realigner for all clients (a hold register per client, one merge), 2-entry output FIFOs
  (a pop's credit is usable in its own cycle);
* one-entry request registers on the write side: 40,313 cells with four write clients at the
  unit's default parameters (2 KB buffer), 40,802 at ``omr_top``'s (4 KB);
* one-entry AR, AW and write-response registers (ready is their empty flag), ``n_in - 1``
  formed after the request select instead of stored per client, and no hold register for the
  four aligned clients: 37,362.

What was run
------------

* Shared order RAM, shared realigner, one-entry registers, four write clients, ``RD_ALIGNED``:
  the unit testbench (three read clients, all unaligned-capable, and the four write clients),
  enc_s1..s3 and boot_s1..s3; ``make lint``; ``make synth SYN_UNITS=dma`` at boot-25g (above);
  top-level boot-25g runs listed in the synthesis document. Enclosure-100g was not synthesized
  again.

Earlier:

* Output FIFOs of 4 entries: the unit testbench, enc_s1..s3 and boot_s1..s3, passes;
  ``make synth SYN_UNITS=dma``: 38,524 cells at boot-25g (three read clients), 131,186 at
  enclosure-100g with +785.7 ps before placement.


* ``verilator --lint-only -Wall`` and ``slang -Werror`` on ``omr_dma_engine`` with the
  enclosure-100g parameters and with ``DATA_W=128 AXI_RID_W=3 AXI_WID_W=3 MAX_RD_OUT=8
  MAX_WR_OUT=8 RD_ROB_BYTES=2048``: clean. Yosys (``read_slang``, ``proc``, ``flatten``, latch
  select, ``check -assert``) on both: clean.
* The unit testbench (``dv/tests/unit/dma_engine``, written separately from this document),
  after the arbitration change above: enc_s1..s3 and boot_s1..s3 pass; in its stall phase the
  three write clients completed 34, 56 and 34 requests in 5,000 cycles (enc_s1; weights 1, 2, 1).
* A private smoke simulation (not part of the test suite): three read and three write clients
  with random lengths 1..4096 and offsets, an AXI model reordering read bursts and B responses
  with random latency and ready, SLVERR pages, one slow read client and one stopped read client,
  all checkers bound; data, order, tags, error flags, memory contents and ``scatter_done_seq``
  checked, both widths, several seeds: passing.
* A private exhaustive-style check of ``omr_dma_burst_split`` alone (not part of the test suite):
  79,040 requests (start offsets 0..69 and every 13th up to 4 KB, lengths 1..69, 4031..4096 and
  every 37th between) with random ``m_ready``, at ``DATA_W`` 512 and 128 and ``BOUND_BYTES``
  1024 and 256: every byte of every request covered exactly once, bursts of 1 to
  ``BOUND_BYTES/(DATA_W/8)`` beats inside one block, ``last`` on the final burst only: passing;
  a planted fault in ``m_last`` was caught.

Not built or known weak
-----------------------

* The partition of the reorder buffer is static: a client cannot borrow another's idle share.
* ARIDs are not reserved per client: at boot-25g the gathers' shares in 256-byte bursts (8 and
  1 bursts) can hold all 8 IDs, so a context fill or receive-WQE fetch may wait for an ID.
* Write arbitration is per request: a client that is slow to present the data of a granted
  request holds the W channel (other clients wait, nothing deadlocks).
* ``scatter_done_seq`` advances one cycle before the response is visible to the scatter client
  (see above), never before all write responses have arrived.
