Trace buffer
============

``rtl/trace/omr_trace.v``. A buffer of ``TRACE_DEPTH`` records of 128 bits (4,096 at
enclosure-100g, 256 at boot-25g, the Configurations document's ``TRACE_DEPTH``) that keeps the
TX and RX headers, the scheduler's hand-outs and the context cache's misses of the block, filtered
by QPN and opcode, around a trigger, with a programmable pre- and post-trigger depth. Firmware
controls it and reads it out over AXI4-Lite in the register page 0x0000_1000 to 0x0000_1FFF
(:doc:`../registers`, the ``TRACE_*`` registers). Uses ``omr_ram_1r1w`` from ``rtl/common``.

The trace only observes: each source is a handshake that already exists between two units in
``omr_top``, taken in the cycle its valid and ready are both high. The trace drives nothing back
to the sources, so no unit ever waits for it. A record that cannot be written (see
"Write port and lost records") is counted as lost, never held.

Parameters
----------

=============== ====================================================================================
Parameter       Meaning
=============== ====================================================================================
``DEPTH``       records, power of two, 16 to 65,536. ``omr_top`` sets 4,096 at enclosure-100g and
                256 at boot-25g
=============== ====================================================================================

It is checked at elaboration.

Sources
-------

Seven sources, numbered by their fixed priority at the write port (0 first). "Opcode" marks the
sources the opcode filter and the opcode part of the trigger apply to.

=== ====================== ====== ================================================================
Src Event                  Opcode Taken from (in ``omr_top``)
=== ====================== ====== ================================================================
0   TX request header      yes    packet command accepted by the TX frame builder (``pkt``)
1   TX read response       yes    read-response command accepted by the TX frame builder
                                  (``rdrsp``)
2   TX ACK or NAK          yes    ACK request accepted by the TX frame builder (``ackq``); opcode
                                  ``ACK`` (the transport's opcode of an ACK/NAK frame)
3   RX request header      yes    request header record accepted by the responder (``rxreq_hdr``)
4   RX response header     yes    ACK, NAK or read-response header accepted by the requester ACK
                                  handling (``rxrsp_hdr``)
5   scheduler hand-out     no     QP handed out by the doorbell scheduler to the segmenter
                                  (``sched``)
6   context cache miss     no     context line fill request of the context cache on its DMA read
                                  client (one per miss that goes to memory; merged misses make
                                  none)
=== ====================== ====== ================================================================

Each source presents ``src_valid[s]`` (the handshake cycle) and a QPN (24 bits), an opcode
(8 bits), a PSN (24 bits) and an information word (32 bits) in the packed ports
``src_qpn``, ``src_opcode``, ``src_psn`` and ``src_info`` (source ``s`` at bits ``24s``, ``8s``,
``24s`` and ``32s``).

Record format
-------------

Record words are little-endian: word ``k`` is bits ``32k+31:32k`` of the 128-bit record and is
read at ``TRACE_RD_DATA[k]``.

==== ======== ===================================================================================
Word Bits     Field
==== ======== ===================================================================================
0    31:0     ``timestamp``: core_clk cycles from the start command (``TRACE_CTRL.start``) to the
              source's handshake cycle, modulo 2^32
1    23:0     ``qpn``: the QP the event belongs to (the local QP: the destination QPN of a received
              header, the sending QP of a transmitted one)
1    27:24    ``src``: source number (table above)
1    31:28    reserved, 0
2    23:0     ``psn`` (sources 0 to 4); 0 for sources 5 and 6
2    31:24    ``opcode`` (sources 0 to 4); ``class`` in bits 25:24 for source 5; 0 for source 6
3    31:0     ``info``, by source: 0, 1, 3: bits 12:0 payload bytes of the packet; 2: bits 31:24
              syndrome, bits 23:0 MSN; 4: bits 31:24 syndrome, bits 23:0 MSN; 5: 0 (a
              hand-out carries the QP and its class only; the segmenter reads the SQ producer
              index from the context); 6: bits 31:0 the fill address bits 31:0
==== ======== ===================================================================================

The QPN of a context miss is ``(address - CTX_BASE) / 128`` on its low ``QPN_W`` bits, formed
in ``omr_top`` (both are 128-byte aligned, so the low bits of the difference need only the low
address bits).

Filter
------

A source event becomes a record only while the trace is capturing (states ``PRE`` and ``POST``
below) and if it passes all of:

- source enable: ``TRACE_CTRL.src_en[s]`` is 1;
- QPN filter: ``((qpn ^ TRACE_QPN_MATCH) & TRACE_QPN_MASK) == 0`` (a mask of 0 passes every QP);
- opcode filter, for the sources marked "Opcode" only:
  ``((opcode ^ TRACE_OPC_FILTER.match) & TRACE_OPC_FILTER.mask) == 0``.

Events that fail the filter are neither recorded nor counted.

Trigger
-------

A record matches the trigger if its source bit is set in ``TRACE_TRIG_CTRL.src_mask``, its QPN
passes ``TRACE_TRIG_QPN_MATCH`` under ``TRACE_TRIG_QPN_MASK`` and, for the sources marked
"Opcode", its opcode passes ``TRACE_TRIG_CTRL.opc_match`` under ``TRACE_TRIG_CTRL.opc_mask``
(the same equations as the filter). A source mask of 0 never triggers.

States (``TRACE_STATUS.state``)
-------------------------------

``IDLE`` (0)
    After reset and after ``TRACE_CTRL.stop``. Nothing is recorded.
``PRE`` (1)
    Entered by ``TRACE_CTRL.start``, which also sets the write index, ``TRACE_COUNT``,
    ``TRACE_LOST``, the timestamp, ``triggered`` and ``wrapped`` to 0 and discards records not
    yet written. Records are written in a ring (index ``TRACE_WR_PTR``, modulo ``DEPTH``). The
    record being written is the trigger record if ``TRACE_CTRL.force_trig`` was written in
    ``PRE`` since the start (it has no effect in the other states), or if it matches the trigger
    and at least ``TRACE_PRE`` records were written before it since the start. The trigger
    record is written, its index goes into ``TRACE_TRIG_IDX``, ``triggered`` is set, and the
    state becomes ``POST``, or ``DONE`` if ``TRACE_POST`` is 0.
``POST`` (2)
    Records are written until ``TRACE_POST`` records have followed the trigger record; the state
    becomes ``DONE`` in the cycle the last of them is written.
``DONE`` (3)
    Capture ended. Nothing is recorded; the buffer holds the trigger record, the ``TRACE_POST``
    records after it and, before it, the ``TRACE_PRE`` records (and more, up to the ring's size)
    if ``TRACE_PRE + 1 + TRACE_POST <= DEPTH``.

``TRACE_CTRL.start`` in any state restarts. ``TRACE_PRE`` and ``TRACE_POST`` are read as the
records are written; firmware changes them, the filter and the trigger only in ``IDLE`` or
``DONE``. With no trigger (source mask 0, no ``force_trig``), ``PRE`` records continuously until
``stop``.

Reading out: the oldest record is at index ``TRACE_WR_PTR`` if ``TRACE_STATUS.wrapped`` is set,
else at 0; ``min(TRACE_COUNT, DEPTH)`` records lie from there to ``TRACE_WR_PTR - 1``, modulo
``DEPTH``. Firmware writes ``TRACE_RD_IDX`` and reads ``TRACE_RD_DATA[0..3]``; reads have no
side effect. A read in ``PRE`` or ``POST`` returns the RAM word as it is at that cycle (a record
written in the same cycle reads as its old contents); firmware reads in ``IDLE`` or ``DONE``.

Write port and lost records
---------------------------

Each source has one input register (record and trigger-match bit) loaded in the cycle after its
handshake, from the source's signals and the timestamp of the handshake cycle. In every cycle the
RAM's write port takes the valid input register of the lowest source number, and the state, index
and counts advance with that write. An event that passes the filter while its source's input
register still holds a record that is not written in that cycle is lost: it is counted in
``TRACE_LOST`` and the waiting record stays. A record of a source is therefore written at most one
cycle after its handshake if no lower-numbered source is waiting, and records of one source keep
their order. In the cycle capture ends (the last ``POST`` write, or a ``stop`` or ``start`` write),
the records in the input registers and the events of that cycle are discarded without being written
(a loss found in that cycle is still counted, except at ``start``, which sets ``TRACE_LOST`` to 0).
``TRACE_COUNT`` and ``TRACE_LOST`` saturate at 2^32 - 1.

Latency and throughput: one record per cycle; handshake to RAM write 1 cycle when no
lower-numbered record waits. The trace never applies backpressure.

Register access port
--------------------

``omr_regfile`` decodes offsets 0x1000 to 0x104C (the ``TRACE_*`` registers) to this unit and passes
the access through: ``wr_en``, ``wr_addr[11:0]``, ``wr_data[32]``, ``wr_be[24]`` (the byte mask of
the low 24 bits, the widest field; write performed in that cycle, never held) and ``rd_en``,
``rd_addr[11:0]``, ``rd_data[32]`` (valid the cycle after ``rd_en``, the register file's read rule).
``TRACE_RD_DATA[k]`` reads issue a RAM read of ``TRACE_RD_IDX`` in the request cycle and select word
``k`` of the RAM output one cycle later; every other register is registered in the request cycle.
The RAM's read port serves only the read-out; its write port only the records.

Timing and area
---------------

Stage 1 (source handshake to input register): the filter (a 24-bit masked compare and an 8-bit
one) and the trigger compare on the source's signals, and the load-or-lose decision. Stage 2
(input registers to the RAM write): a 7-way fixed-priority select, a 7:1 record multiplexer of
128 bits, the write index increment and the state update; the pre-trigger condition is a
registered flag (a down-counter of ``TRACE_PRE`` reaching 0), the post-trigger count a
down-counter. ``TRACE_COUNT`` and ``TRACE_LOST`` are 32-bit incrementers (``TRACE_LOST`` adds up
to 7 per cycle). Flops: 7 input registers of about 120 bits, the configuration registers (about
180 bits) and the counters; the records are in the RAM (``omr_ram_1r1w``, 128 bits wide, one
macro tile set with ``OMR_ASAP7_MACROS``). The unit must stay within 40,000 cells at boot-25g.

Measured with ``make synth SYN_UNITS=trace`` (``syn/synth_units.sh``, the flow's synthesis, slow
corner, before placement) at boot-25g (``DEPTH=256``): 8,336 cells, 1,229 flip-flops, 4 macros
(``fakeregfile_128x64``), 2,210 um2, worst setup slack on core_clk +971 ps at 400 MHz; at
enclosure-100g (``DEPTH=4096``): 16,827 cells, 1,241 flip-flops, 64 macros (``fakeregfile_128x64``),
19,577 um2, slack +988 ps.

Verification
------------

Unit testbench ``dv/tests/unit/trace`` (runs ``trace_*``): random events on all seven sources
(bursts in which several sources and one source on consecutive cycles fire, to reach the lost
path), random filters and triggers, pre- and post-trigger depths, forced triggers, stop and
restart, against a reference model written from this document (``trc_model``), which predicts
every record, the state, ``TRACE_WR_PTR``, ``TRACE_TRIG_IDX``, ``TRACE_COUNT`` and
``TRACE_LOST``; the whole buffer is read out through the register port after each capture and
compared. Top level: ``top/trace_boot`` (boot-25g) traces a Write run filtered to one QP and
the Write opcodes, triggers on that QP's request headers after a pre-trigger depth, and
compares the read-out TX request headers with the frames the testbench's link monitor saw from
that QP, in order. Bound checker ``omr_trace_chk`` (one-hot write select, writes only in ``PRE``
and ``POST``, write index by one per record, empty input registers outside a capture).

Run on this tree: ``unit/trace/trace_boot``, ``trace_boot_s2`` and ``trace_enc`` pass (16, 16 and 4
rounds; the first saw 5,205 lost records, 6 triggered rounds, 5 reaching ``DONE``, 3,844 ring
entries compared); five one-line faults planted in a copy (the test plan lists them) each fail both
boot-25g runs; a QPN filter fault planted in a copy fails ``top/trace_boot``; on the unchanged tree
it passes (10 records compared, trigger at index 5), and ``top/regs_check_boot`` and
``top/write_basic_boot`` pass with the trace wired in (also after merging the current main). Not
run: the top-level test at enclosure-100g, and the sources 1, 2, 5 and 6 are checked in the unit
testbench only (the top-level test enables sources 0 and 4).
