Common cells
============

``rtl/common`` holds the parameterized cells every unit builds on: the RAM, clock-gate and
synchronizer technology wrappers, the FIFOs (one whose entries end by key), a register slice, a
priority encoder, the QP notice register, two arbiters, and the packet-path cells (dynamic
multi-queue, checksum tree, CRC-32, Toeplitz hash). Each cell has one section below: function,
parameters, ports, latency, the checks of its bound checker and its unit test.

Conventions
-----------

- One module per file, Verilog-2005, synchronous active-high ``rst`` unless a cell says
  otherwise. valid/ready handshakes are AXI-style: a transfer happens in a cycle with both high;
  valid, once high, stays high with stable payload until accepted.
- Every parameter is checked at elaboration. An illegal value instantiates an undefined module
  named ``omr_param_error_<cell>_<parameter>`` inside a generate block, so Verilator, slang and
  Yosys all stop with that name in the message (``initial`` blocks are not used in ``rtl/``).
- Control state is reset; data registers have enables and are not reset. RAM contents are not
  reset; a cell that owns a RAM keeps its ports idle while ``rst`` is high, because in the first
  reset cycle its control registers may still hold power-up values.
- Every cell has a bound checker ``dv/assertions/omr_<cell>_chk.sv`` (concurrent SVA, with its
  ``bind`` statement in the same file). Compiling the checker file with the design is enough to
  check every instance of the cell.
- Every cell has a self-checking unit test under ``dv/tests/unit`` (one folder per cell, ``ram``
  and ``sync`` for the two RAM and the two synchronizer cells, an ``asap7`` subfolder for the
  macro builds; run list ``tests.list``, sources ``files.f``, run by ``dv/scripts/run_tests.py``)
  against an independent implementation: a software model, zlib for the CRC, a software sum
  for the checksum, a software Toeplitz hash, a queue model for the FIFOs and the multi-queue.
  Every run starts from random initial state (``+verilator+rand+reset+2``) with the bound
  checkers on. (The priority encoder's checker is immediate assertions, not concurrent SVA.)
- ``OMR_ASAP7_MACROS`` (define) selects the ASAP7 implementation of the RAM wrappers and the
  clock gate for synthesis. Simulation models of the macros and of the clock-gate cell, written
  from the pin lists of the LEF and Liberty views, are in ``rtl/common/asap7``; they are for
  simulation only (synthesis reads the Liberty views).

omr_ram_sp
----------

============== =================================================================================
Function       one-port synchronous RAM technology wrapper
Parameters     ``WIDTH`` (>= 1), ``DEPTH`` (>= 2, any value)
Ports          ``clk``; ``en``, ``we``, ``addr[$clog2(DEPTH)-1:0]``, ``wdata``, ``rdata``
Latency        ``rdata`` is registered: the word read with ``en && !we`` appears the next cycle
               and holds until the next read (write cycles included)
Hazards        ``addr`` must be below ``DEPTH`` during an access. Contents are not reset.
Checker        control known, address in range, ``rdata`` stable without a read
Test           ``tb_ram_sp`` against an array model: every address written first, then random
               reads and writes, half of them in a small address window; ``rdata`` checked the
               cycle after each read and held otherwise. Behavioural array (``ram``, 5 sizes
               from 1 bit x 2 words to 512 x 64 and 64 x 1,024, not only powers of two) and
               macro tiling (``ram/asap7``, 6 sizes, built with ``OMR_ASAP7_MACROS``)
============== =================================================================================

omr_ram_1r1w
------------

============== =================================================================================
Function       one-read-port, one-write-port synchronous RAM technology wrapper, one clock:
               ``omr_ram_2c`` with both ports on ``clk`` and its ``MACRO_MIN_BITS``
Parameters     ``WIDTH`` (>= 1), ``DEPTH`` (>= 2, any value), ``MACRO_MIN_BITS`` (default 4,096:
               arrays of up to 4,096 bits stay in flops, the flow's memory limit; a caller that
               follows the RAM policy of about 1 Kbit passes a smaller value)
Ports          ``clk``; write ``wr_en``, ``wr_addr``, ``wr_data``; read ``rd_en``, ``rd_addr``,
               ``rd_data``
Latency        ``rd_data`` registered, one cycle after ``rd_en``; holds otherwise
Hazards        A read and a write of the same word in one cycle return the OLD word; callers
               that need the new one bypass it. Addresses below ``DEPTH`` while enabled.
Checker        enables known, addresses in range, ``rd_data`` stable without a read; cover of
               the same-word read and write. The first clock edge is not checked (the RAM has
               no reset and its caller's registers hold power-up values until then).
Test           ``tb_ram_1r1w`` against an array model: random independent reads and writes, a
               read of the word being written on about one read in eight (old word expected).
               Behavioural array (``ram``, 5 sizes) and macro tiling (``ram/asap7``, 7 sizes
               covering the three register-file macros and non-power-of-two depths)
============== =================================================================================

omr_ram_2c
----------

============== =================================================================================
Function       one-read-port, one-write-port synchronous RAM technology wrapper with a clock per
               port (the storage of ``omr_fifo_async`` with ``RAM_STORAGE`` 1, and the body of
               ``omr_ram_1r1w``)
Parameters     ``WIDTH`` (>= 1), ``DEPTH`` (>= 2), ``MACRO_MIN_BITS`` (>= 0; under
               ``OMR_ASAP7_MACROS`` arrays of more than this many bits are tiled from macros;
               0, the default, puts every array on macros)
Ports          write ``wr_clk``, ``wr_en``, ``wr_addr``, ``wr_data``; read ``rd_clk``, ``rd_en``,
               ``rd_addr``, ``rd_data``
Latency        ``rd_data`` registered in ``rd_clk``, one cycle after ``rd_en``; holds otherwise
Hazards        one clock: as ``omr_ram_1r1w``. Two clocks: a word is never read while it is
               being written from the other clock (the caller's pointers guarantee it)
Test           through ``omr_ram_1r1w`` (one clock) and ``tb_fifo_async``'s ``ram_*`` runs (two
               clocks); no test of its own
============== =================================================================================

ASAP7 mapping of the RAM wrappers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without ``OMR_ASAP7_MACROS`` the wrappers are behavioural arrays. With it, arrays of more than
4,096 bits (the flow's limit for inferred memories; for ``omr_ram_1r1w`` and ``omr_ram_2c``,
more than ``MACRO_MIN_BITS``) are tiled from macros:

- ``omr_ram_sp`` from the one-port ``fakeram7_*`` / ``fakeram_*`` macros (15 sizes, 32 to 2,048
  words of 8 to 256 bits);
- ``omr_ram_1r1w`` and ``omr_ram_2c`` from the ``fakeregfile_32x46``, ``fakeregfile_64x64`` and
  ``fakeregfile_128x64`` macros (one read and one write port, each with its own clock pin). Two one-port banks were not used:
  they cannot take a read and a write of the same bank in one cycle.

The wrapper picks, at elaboration, the macro whose tiling (``ROWS`` deep by ``COLS`` wide) has
the smallest total area including the 2 um placement halo on each side (areas from the LEF
``SIZE``). Unused high data bits of the last column are tied to zero; only the addressed row is
enabled; a registered row select chooses the read row's output. The wrappers rely on a macro
output holding its value when the macro is not read, as the simulation models do; a real memory
compiler's macro must be checked for this.

omr_fifo_sync
-------------

============== =================================================================================
Function       first-word-fall-through synchronous FIFO
Parameters     ``WIDTH`` (>= 1), ``DEPTH`` (>= 2, any value), ``RAM_MIN_DEPTH`` (>= 2, default
               32)
Ports          ``clk``, ``rst``; ``s_valid``, ``s_ready``, ``s_data``; ``m_valid``, ``m_ready``,
               ``m_data``; ``level[$clog2(DEPTH+1)-1:0]`` (words held)
Latency        A push into an empty FIFO is on ``m_data`` the next cycle. One push and one pop
               per cycle. ``m_valid`` is high in every cycle in which ``level`` is nonzero.
Timing         ``s_ready`` and ``m_valid`` are registers and ``m_data`` comes from registers: no
               combinational path from any input to any output. ``s_ready`` is computed from
               the next level, so a pop makes room for a push in the following cycle.
Storage        ``DEPTH < RAM_MIN_DEPTH``: one flop register per entry, read through a mux on the
               read pointer. Otherwise ``omr_ram_1r1w`` of ``DEPTH`` words plus a two-entry
               output buffer (head register driving ``m_data``, second register); the RAM ports
               are idle while ``rst`` is high.
Hazards        None at the ports. Pointers wrap at ``DEPTH - 1``.
Checker        handshake rules on both sides, level within 0..``DEPTH`` and moved by exactly
               push - pop, no overflow or underflow, ``s_ready`` high whenever there is room,
               ``m_valid`` whenever ``level`` is nonzero, empty after reset
Test           ``tb_fifo_sync`` against a queue model: random and bursty backpressure on both
               sides, both sides always on (one push and one pop per cycle expected), reset
               under traffic; data, ``level``, ``s_ready`` and ``m_valid`` checked every cycle,
               no combinational ``m_ready`` to ``s_ready`` path. 14 runs: flop storage at
               depths 2, 5, 16, 31, RAM storage at 32, 37, 64 and forced at 2, 3, 6
============== =================================================================================

RAM storage: the RAM read is issued whenever the RAM holds a word and the output buffer (its two
registers plus the read in flight) will have room in the next cycle, counting a pop in this
cycle. A push bypasses the RAM into the output buffer when the RAM is empty and the buffer has
room, behind the word of a read in flight if there is one, so a FIFO that passes from bypass to
RAM storage never shows a bubble. A read address is always a word written in an earlier cycle,
so the same-word read/write hazard of the RAM cannot occur.

omr_fifo_end
------------

============== =================================================================================
Function       first-word-fall-through FIFO whose entries an end strobe ends by key: the queue
               of a unit that ends the work of a QP's earlier life (Architecture document, "QP
               notice"; in ``omr_top`` the segmenter's and the TX frame builder's QP error
               report queues, and the completion unit's flush queue, keyed by QPN)
Parameters     ``WIDTH`` (>= 1), ``KEY_W`` (>= 1), ``DEPTH`` (2 to 16, any value; flops)
Ports          ``clk``, ``rst``; ``s_valid``, ``s_ready``, ``s_key``, ``s_data``; ``m_valid``,
               ``m_ready``, ``m_key``, ``m_data``; ``end_valid``, ``end_key``; ``drop``
Latency        A push into an empty FIFO is on ``m_data`` the next cycle. One push and one pop
               per cycle; an ended entry at the head is dropped in one cycle (``drop`` high)
               without being presented.
Rule           ``end_valid`` ends every entry held whose key is ``end_key`` but the head while it
               is presented (``m_valid`` high: the handshake keeps it until taken), and the
               entry pushed in the same cycle when its key is ``end_key``
Timing         ``s_ready`` is a register (from the next level); ``m_valid``, ``m_key``,
               ``m_data`` and ``drop`` come from registers only: no path from any input to any
               output. The strobe's key compare (one per entry) goes into the ended bits.
Checker        handshake rules on both sides (the presented head never withdrawn), level moved by
               pushes less pops and drops, no overflow, every entry held presented or dropped,
               no entry of an ended key held at the strobe presented after it (but the head
               presented then)
Test           ``tb_fifo_end`` against a queue model with ended bits: random pushes, pops and
               strobes of few keys, strobes at the presented head, on a push of the same key
               and on an empty FIFO, reset under traffic; ``m_valid``, ``m_key``, ``m_data``,
               ``drop`` and ``s_ready`` checked every cycle, no input-to-output path. 4 runs:
               depths 2, 3, 4 and 16, keys of 14, 6 and 1 bits
============== =================================================================================

omr_fifo_async
--------------

============== =================================================================================
Function       dual-clock FIFO with Gray-code pointers
Parameters     ``WIDTH`` (>= 1), ``LOG_DEPTH`` (>= 2): ``2**LOG_DEPTH`` entries plus the output
               register; ``RAM_STORAGE`` (0 or 1) chooses the entries' storage
Ports          write side (``s_clk``): ``s_rst``, ``s_valid``, ``s_ready``, ``s_data``; read side
               (``m_clk``): ``m_rst``, ``m_valid``, ``m_ready``, ``m_data``
Latency        About ``PTR_SYNC_STAGES + 2`` = 5 ``m_clk`` cycles from a push to ``m_valid``;
               one transfer per cycle on each side
Pointers       binary and Gray registers on each side; the Gray pointer crosses through
               ``omr_sync_bit`` with ``PTR_SYNC_STAGES`` = 3 flops. Full and empty are compared
               in Gray code and registered (``s_ready``, and an empty flag feeding the
               first-word-fall-through output register).
Storage        ``RAM_STORAGE`` 0: flop entries written on ``s_clk``, read through the
               read-pointer mux into the output register. 1: the two-clock RAM ``omr_ram_2c``
               (write port on ``s_clk``, read port on ``m_clk``, on macros under
               ``OMR_ASAP7_MACROS``), whose read register is the output register. Either way the
               read side reads an entry only after seeing its write through the synchronized
               pointer, and the write side writes it again only after seeing the read
Checker        handshake rules, one-bit steps of both Gray pointers, Gray pointer equal to the
               Gray code of its binary pointer, entries stored within 0..``DEPTH`` (from both
               binary pointers, a simulation-only view), each side empty after a flush
Test           ``tb_fifo_async`` against a queue model with two unrelated clocks: random
               valid/ready, both sides always on (the slower side must move data on at least
               90 % of its cycles at ``LOG_DEPTH`` >= 4), reset of both sides under traffic,
               drain; order, occupancy bound, hold rules, latency bounds and no word from before
               a reset. 12 runs: 400/312.5 MHz both ways, 4:1 clock ratios, depths 4 to 64,
               widths 1 to 64; two of them (``ram_*``) with ``RAM_STORAGE`` 1 (behavioural
               array; the macro models are not run in ``dv/``)
============== =================================================================================

Resets. Each side has its own synchronous reset. Each side is also reset by the other side's
reset, taken through ``omr_sync_reset`` (2 stages), so a reset on either side flushes the whole
FIFO; words held are lost. Both resets are asserted together at power-up; either may later be
asserted alone. Either way a reset must stay high for at least 8 cycles of the slower clock (the
integration guide asks 16 at power-up). The pointer synchronizer is one stage longer than the
reset synchronizer: when one side's reset moves its pointer to zero (a change of several bits at
once), the other side is in reset before the synchronized pointer can carry a mixed value into its
logic.

Constraints for integration: the paths into the first stage of each synchronizer and the paths
from the entry flops to the read-side output register are asynchronous; constrain them with a
maximum delay of one destination clock period (datapath only), and keep the skew between the bits
of one Gray pointer within that period.

omr_sync_bit
------------

============== =================================================================================
Function       multi-flop synchronizer for levels and Gray-coded values (bits are sampled
               independently); a library synchronizer cell would replace the chain here
Parameters     ``WIDTH`` (>= 1), ``STAGES`` (>= 2)
Ports          ``clk``, ``d[WIDTH-1:0]``, ``q[WIDTH-1:0]``
Latency        ``STAGES`` cycles (one more when the first stage resolves late); no reset, no
               logic between stages
Checker        ``q`` equals ``d`` delayed by ``STAGES`` cycles (no metastability in simulation)
Test           ``tb_sync_bit``: input changing on the same clock or on an unrelated clock, as
               random levels and as a Gray counter; ``q`` checked against the input sampled
               ``STAGES`` edges earlier, Gray count never jumping ahead. 5 runs, widths 1 to
               16, 2 to 4 stages
============== =================================================================================

omr_sync_reset
--------------

============== =================================================================================
Function       reset synchronizer for synchronous active-high resets: ``rst_in`` from any
               domain through ``omr_sync_bit``, so both edges of ``rst_out`` are synchronous to
               ``clk``
Parameters     ``STAGES`` (>= 2)
Ports          ``clk``, ``rst_in``, ``rst_out``
Latency        ``STAGES`` cycles after each edge of ``rst_in``; ``rst_in`` must stay high for at
               least two ``clk`` periods
Checker        ``rst_out`` equals ``rst_in`` delayed by ``STAGES`` cycles; a reset pulse shorter
               than two cycles is flagged
Test           ``tb_sync_reset``: random pulses and gaps from an unrelated clock; assertion within
               ``STAGES`` edges of the rise, release exactly ``STAGES`` edges after the fall.
               4 runs, 2 to 4 stages, source clocks faster and slower than ``clk``
============== =================================================================================

omr_skid_buffer
---------------

============== =================================================================================
Function       two-entry register slice that cuts every path between its two sides
Parameters     ``WIDTH`` (>= 1)
Ports          ``clk``, ``rst``; ``s_valid``, ``s_ready``, ``s_data``; ``m_valid``, ``m_ready``,
               ``m_data``
Latency        one cycle; one transfer per cycle
Timing         ``s_ready``, ``m_valid`` and ``m_data`` are registers. An output register and a
               skid register; the skid register takes the word accepted in a cycle where the
               output register is full and held. ``s_ready`` is low during reset.
Checker        handshake rules, ``m_valid`` exactly when a word is held, ``s_ready`` exactly when
               fewer than two are held, word order against a reference queue
Test           ``tb_skid_buffer`` against a queue model: random and bursty backpressure, both
               sides always on (one transfer per cycle expected), reset under traffic; order,
               occupancy, readys and registered outputs checked every cycle. 5 runs, widths 1,
               16 and 512
============== =================================================================================

omr_prio_enc
------------

============== =================================================================================
Function       index and one-hot of the lowest set bit (the highest with ``MSB_FIRST``);
               ``out_idx`` and ``out_onehot`` are zero when no bit is set
Parameters     ``N`` (>= 2), ``MSB_FIRST`` (0 or 1)
Ports          ``in[N-1:0]``; ``out_valid``, ``out_idx[$clog2(N)-1:0]``, ``out_onehot[N-1:0]``
Latency        combinational: a binary tree of 2:1 selections, ``$clog2(N)`` levels; the one-hot
               is ``out_valid`` shifted by ``out_idx``
Checker        immediate assertions (combinational cell), evaluated after a ``#0`` so that
               they see the settled values of the time step: valid, one-hot, index, priority,
               idle. The tree's node vectors carry Verilator's ``split_var`` so that the
               simulator evaluates them node by node rather than iterating over one vector.
Test           ``tb_prio_enc`` against a software search: every input value for ``N`` <= 12,
               otherwise random values of every density plus all one-hot and thermometer
               patterns. 15 runs, ``N`` from 2 to 512, both directions
============== =================================================================================

omr_qp_notice
-------------

============== =================================================================================
Function       input register of the QP notice (Architecture document, "QP notice") for a unit
               that ends the work of a QP's earlier life. A notice taken whose state is reset or
               init (the QP's life ended) sets ``end_valid`` for the next cycle with its QPN in
               ``end_qpn``; with ``STOP_ON_ERROR`` 1 every state other than ready-to-send does
               (the error state too), for a unit that only sends for the QP (the RDMA Read
               responder's table). A unit that completes or reports work (CQEs, flushes, error
               reports) keeps ``STOP_ON_ERROR`` 0, so a QP that firmware moves to the error
               state keeps its completions and its flush. A ready-to-send notice ends nothing
Parameters     ``QPN_W`` (>= 1), ``STOP_ON_ERROR`` (0 or 1, default 0)
Ports          ``clk``, ``rst``; ``s_valid`` (one cycle per notice taken on the ``qpcfg``
               stream), ``s_qpn[QPN_W-1:0]``, ``s_state[2:0]``; ``end_valid``,
               ``end_qpn[QPN_W-1:0]``
Latency        one cycle; ``end_valid`` is a reset register, ``end_qpn`` a register loaded by
               ``s_valid``; no ready (one notice per cycle at most, each held for one cycle)
Checker        ``end_valid`` is the previous cycle's ``s_valid`` with an ending state (as the
               parameter selects); ``end_qpn`` is then that notice's QPN
Test           ``tb_qp_notice`` against a software model of the register: random notices of
               every state value 0 to 7, back to back and spaced, reset under notices, both
               parameter values; 4 runs: ``QPN_W`` 14, 6 and 1 with ``STOP_ON_ERROR`` 0, 14
               with 1
============== =================================================================================

omr_arb_rr
----------

============== =================================================================================
Function       round robin: after requester ``i`` is accepted, the requesters above ``i`` come
               first and ``i`` last; requester 0 first after reset
Parameters     ``N`` (>= 2)
Ports          ``clk``, ``rst``; ``req[N-1:0]``, ``accept``; ``grant[N-1:0]``, ``grant_valid``,
               ``grant_idx``
Latency        grant combinational from ``req`` and the registered priority mask (two
               ``omr_prio_enc`` trees and a 2:1 mux); the mask moves on an accepted grant only
Hazards        ``accept`` without ``grant_valid`` is ignored. A grant not accepted may move to
               another requester when ``req`` changes.
Checker        one-hot, requested, ``grant_valid`` exactly when a request is present, index
               consistent, and the grant equal to the round-robin choice computed from the last
               accepted requester
Test           ``tb_arb_rr`` against a software round-robin model (cycle by cycle once its
               pointer is known): random and held requests, all requesting with every grant
               accepted (grant counts within one), reset under traffic. 8 runs, ``N`` from 2 to
               33
============== =================================================================================

omr_arb_drr
-----------

============== =================================================================================
Function       weighted deficit round-robin arbiter (rule below)
Parameters     ``N`` (>= 2), ``QUANTUM_W`` (>= 1, default 16), ``COST_W`` (>= 1, default 16)
Ports          ``clk``, ``rst``; ``req[N-1:0]``, ``cost[N*COST_W-1:0]`` (head-item cost of each
               requester), ``quantum[N*QUANTUM_W-1:0]`` (weights), ``accept``; ``grant``,
               ``grant_valid``, ``grant_idx``
Latency        grant combinational from ``req``, ``cost``, ``quantum`` and the registered
               pointer and deficits: moving between requesters costs no cycle
State          current requester (pointer), a flag that it has received its quantum for this
               visit, and a deficit of ``max(QUANTUM_W, COST_W) + 1`` bits per requester
Checker        one-hot, requested, index consistent, the accepted requester becomes current,
               and grant present whenever requests are present and every requesting
               requester's quantum covers its cost
Test           ``tb_arb_drr``: the service share of every backlogged requester against its
               quantum within the DRR bound, no lost cycle when every quantum covers every
               cost, bounded wait, and a directed check of deficits carried and lost. 12 runs,
               ``N`` from 2 to 8, equal, weighted, small, unit and random quanta
============== =================================================================================

Rule, in the order of one round starting at the current requester:

1. The current requester keeps the grant while its deficit covers its head cost; each accepted
   grant subtracts the cost.
2. Otherwise the grant goes to the next requester, in round-robin order, whose deficit plus its
   quantum covers its cost; it becomes current and is charged from deficit plus quantum.
   Requesters passed on the way keep deficit plus quantum (deficits build up over rounds when a
   quantum is smaller than a cost).
3. If no other requester qualifies, the current requester starts its next visit: deficit plus
   quantum, if that covers its cost.
4. If nobody qualifies, ``grant_valid`` is low for the cycle and every requester is credited one
   quantum (one round passes). This needs a quantum below a cost: with every quantum at least the
   largest cost of its requester, ``grant_valid`` is high whenever any request is.
5. A requester that is not requesting has its deficit cleared.

A requester that is not current holds less than its cost, so deficit plus quantum cannot overflow
the deficit width. Timing: the grant path is a deficit-plus-quantum add, a compare with the cost
and a ``$clog2(N)``-level priority tree; intended for the small ``N`` of the schedulers (4
classes, 5 DMA clients).

omr_clock_gate
--------------

============== =================================================================================
Function       integrated clock gate: ``gclk`` follows ``clk`` in the cycles whose enable
               (``en | test_en``) was high at the rising edge; low otherwise. A latch
               transparent while ``clk`` is low holds the enable through the high phase, so
               ``gclk`` cannot glitch.
Parameters     none
Ports          ``clk``; ``en``, ``test_en``; ``gclk``
Latency        none (``en`` is timed like a flop input to the rising edge of ``clk``)
Implementation ``OMR_ASAP7_MACROS``: the ASAP7 ``ICGx1_ASAP7_75t_R`` cell (``CLK``, ``ENA``,
               ``SE``, ``GCLK``); otherwise a behavioural latch and AND. The latch is intended
               (Verilator ``LATCH`` waiver; the elaboration latch check must exclude the latch
               driving ``en_latched``). The platform lists ``ICG*`` as do-not-use for
               synthesis, which does not stop an explicit instance but the instance must be kept
               (not resized away) by the flow.
Checker        ``gclk`` low over each low phase of ``clk``, and over each high phase equal to
               the enable captured at its rising edge
Test           ``tb_clock_gate`` against a software model of a clock gate: enables changing
               in the low phase (taking effect at the next rising edge) and in the high phase
               (which must not reach ``gclk``), ``gclk`` checked at six points of every cycle,
               every ``gclk`` edge coinciding with a ``clk`` edge. 3 runs: the behavioural
               latch (``clock_gate``) and the ASAP7 cell model (``clock_gate/asap7``). A copy
               with the latch removed fails it (glitches in the high phase).
============== =================================================================================

omr_place_align
---------------

============== =================================================================================
Function       data side of a DMA scatter writer: a 4-entry queue of jobs {discard, last piece of
               the payload, bytes} in request order; a placement job packs its bytes from byte 0
               of its first write beat (a piece starting inside a payload beat is built from the
               held rest of that beat and the next, two byte shifters); a discard job consumes
               the payload's beats up to ``s_data_last``; the write data leave through a
               register slice
Parameters     ``DATA_W``
Users          ``omr_resp_place`` (responder) and ``omr_rdq_place`` (Read response placement)
Checker        ``omr_place_align_chk``: no payload beat consumed without a job, no job pushed
               into a full queue
Test           through the responder unit test and the top-level Write, Send and Read runs; no
               test of its own
============== =================================================================================

omr_multi_queue
---------------

``NUM_QUEUES`` logical FIFOs kept as linked lists of cells in one shared buffer of ``NUM_CELLS``
cells with a free list: the dynamic multi-queue of JingZhao: A Framework for Rapid NIC
Prototyping, section 4.1.3 and appendix A. All state is in ``omr_ram_1r1w`` RAMs, so
``NUM_QUEUES`` can be 16,384.

============== =================================================================================
Function       per-queue FIFOs in one shared cell buffer with a free list
Parameters     ``NUM_QUEUES`` (>= 2), ``NUM_CELLS`` (>= 2), ``WIDTH`` (>= 1); none needs to be
               a power of two. ``PEEK`` (0 or 1, default 0) adds the head look-up below
Ports          ``clk``, ``rst``; enqueue request ``s_enq_valid``, ``s_enq_ready``,
               ``s_enq_qid``, ``s_enq_data``; dequeue request ``s_deq_valid``, ``s_deq_ready``,
               ``s_deq_qid``; dequeue response ``m_deq_valid``, ``m_deq_qid``, ``m_deq_data``,
               ``m_deq_empty``; ``free_count``; ``init_done``. With ``PEEK`` = 1,
               ``s_deq_qid`` and ``m_deq_qid`` have one more bit at the top (bit
               ``log2(NUM_QUEUES)``): 1 asks for a head look-up
Latency        ``DEQ_LATENCY`` = 2: the response of a dequeue accepted in cycle t is valid in
               cycle t + 2, in request order, with no backpressure. ``m_deq_empty`` = 1: the
               queue was empty, ``m_deq_data`` is then undefined.
Throughput     One enqueue and one dequeue accepted per cycle, any queues, including both on
               one queue every cycle. ``s_deq_ready`` = ``init_done``; ``s_enq_ready`` is low
               while no cell is free.
Ordering       An enqueue and a dequeue accepted in the same cycle are ordered enqueue first:
               a dequeue of an empty queue returns the word enqueued to it in the same cycle.
Look-up        A dequeue request with the look-up bit set reads the queue's head like a pop
               (same latency, response, empty flag and ``m_deq_qid``, which repeats the whole
               request word) but commits nothing: the head, the epoch bits and the free list
               are unchanged, so the hazard overrides of later requests skip it. Look-ups and
               pops of one queue may follow each other in every cycle; a pop after a look-up
               returns the same record.
Reset          Every RAM port is idle while ``rst`` is high. After reset an init walk of
               ``NUM_QUEUES`` cycles clears the per-queue state; ``init_done`` and both readys
               are low until it ends.
Checker        request handshakes (valid held with stable payload), queue numbers in range, no
               acceptance before ``init_done``, one response ``DEQ_LATENCY`` cycles after each
               accepted dequeue with its queue number, ``free_count`` <= ``NUM_CELLS``, no
               enqueue ready without a free cell, the free-cell FIFO never refusing a freed
               cell, a cell freed exactly by a non-empty response that is no look-up, the head
               of a non-empty queue being a cell index
Test           ``tb_multi_queue`` against a queue model (one queue per queue id): enqueues and
               dequeues with random idle cycles over hot queues, the queue just used and random
               queues (empty dequeues included), single-queue phases, fill until no cell is
               free, drain, resets under traffic; every response checked at ``DEQ_LATENCY``
               with queue id, empty flag and data, ``free_count`` and ``s_enq_ready`` at quiet
               points. 7 runs: 16,384 x 1,024, 64 x 128, 4 x 16, and the non-power-of-two
               sizes 48 x 264 (the context cache's cell count) and 5 x 13 (queues x cells),
               all with ``PEEK`` = 0. The look-up is exercised only inside the requester ACK
               handling (a private smoke bench and the top-level tests); the
               unit test does not cover it yet
============== =================================================================================

Storage. Per queue the state is split by writer so that each RAM has one writer:

================== ===================== =========== ==========================================
RAM                word                  written by  read by
================== ===================== =========== ==========================================
enqueue state      tail, enqueue epoch   enqueue     enqueue (accepted request's queue)
enqueue copy       tail, enqueue epoch   enqueue     dequeue
first cell         cell                  enqueue     dequeue
dequeue state      head, dequeue epoch,  dequeue     dequeue
                   emptied
dequeue epoch copy dequeue epoch         dequeue     enqueue
next pointer       cell (per cell)       enqueue     dequeue
cell data          ``WIDTH`` (per cell)  enqueue     dequeue
================== ===================== =========== ==========================================

The enqueue epoch bit flips on an enqueue into an empty queue, the dequeue epoch bit when the
last cell of a queue is dequeued; a queue is empty when the two are equal, and its head is its
last cell when head = tail (the cells of one queue are distinct). An enqueue into an empty
queue writes its cell into the first-cell RAM and the dequeue side, whose "emptied" flag is set
by the dequeue that emptied the queue, takes its next head from there; any other enqueue writes
the next pointer of the tail. Per queue this is 4 x ``CELL_W`` + 5 bits (``CELL_W`` =
ceil(log2(``NUM_CELLS``))), plus ``NUM_CELLS`` x (``WIDTH`` + 2 x ``CELL_W``) bits for the
cell data, the next pointers and the free-cell FIFO. A count per queue is not kept: no port
exposes it, and the epoch bits carry the emptiness in 2 bits instead of two counts.

Free list: an ``omr_fifo_sync`` of ``NUM_CELLS`` cell indices receives every dequeued cell; an
enqueue takes its cell from it, or, while it is empty, from a counter of never-used cells, so
the free list needs no initialization. ``free_count`` counts a dequeued cell at once; the cell
can be allocated once it leaves the FIFO a few cycles later, so ``s_enq_ready`` can stay low for
those cycles while ``free_count`` is not zero.

Reset hazard: in the first cycle of a reset the pipeline registers still hold their power-up or
pre-reset values. With a cell or queue count that is not a power of two, such a value can name a
cell or queue beyond the RAM depth, so every RAM enable is gated with ``!rst`` (the init walk
starts when ``rst`` falls).

Pipeline and hazards:

- Stage 0 (acceptance): the enqueue's cell is allocated and its data written; the enqueue reads
  the enqueue state and the dequeue epoch copy of its queue, the dequeue reads the enqueue copy,
  first cell and dequeue state of its queue. Each new request's queue is compared with those of
  the requests ahead; the results are registered.
- Stage 1: RAM words are one cycle old. The enqueue takes tail and epoch from the enqueue one
  cycle ahead when it was to the same queue (it committed while this one read), and the dequeue
  epoch from the dequeues one and two cycles ahead (not yet written). It commits: enqueue
  state and copy, first cell or the tail's next pointer. The dequeue takes the enqueue side's
  state from the same-cycle enqueue (ordered first) or the one a cycle ahead, and its own state
  from the dequeues one cycle ahead (in stage 2: its new head is the next pointer arriving from
  RAM in this cycle) or two cycles ahead (written in the previous cycle). It reads data and next
  pointer of the head; if the enqueue in stage 1 writes that next pointer in the same cycle,
  the written value is bypassed into stage 2.
- Stage 2: the dequeue commits head (the next pointer), epoch and emptied flag, returns the
  head cell to the free list and presents the response; data comes straight from the data RAM's
  output register.
- Timing loop: dequeuing one queue every cycle follows one next pointer per cycle. The loop is
  next-pointer RAM output, bypass mux, state forwarding mux, head mux, RAM read address; all
  mux selects come from registers.

omr_csum_tree
-------------

Pipelined 16-bit one's-complement sum (the Internet checksum before its final inversion) over
the beats of a packet.

============== =================================================================================
Function       one's-complement sum of the kept bytes from the ``s_first`` to the ``s_last``
               beat
Parameters     ``DATA_W``: multiple of 16, >= 32 (128 and 512 are used)
Ports          ``clk``, ``rst``; ``s_valid``, ``s_first``, ``s_last``, ``s_data``, ``s_keep``;
               ``m_valid``, ``m_sum[15:0]``
Latency        ``LATENCY`` = ``LEVELS``/2 + 2 cycles from the ``s_last`` beat to ``m_valid``,
               ``LEVELS`` = ceil(log2(``DATA_W``/16)): 4 at 512 bits, 3 at 128 bits
Throughput     one beat per cycle, back-to-back packets, no backpressure; ``s_valid`` may be
               low between the beats of a packet
Result         folded 16-bit sum, not inverted; 0x0000 only when every counted byte is zero
               (as the usual software fold gives), 0xFFFF for other multiples of 0xFFFF
Checker        ``s_first`` only outside a packet and every other beat inside one, known keep,
               one result ``LATENCY`` cycles after each ``s_last`` beat and none otherwise,
               known result
Test           ``tb_csum_tree`` against a software one's-complement sum: directed end-around
               carry and all-masked cases, random packets of 1 to 150 beats with random keep on
               every beat, random bytes under keep = 0 and while ``s_valid`` is low. 6 runs at
               128 and 512 bits: idle cycles, back to back, reset under traffic
============== =================================================================================

Byte k of a beat is ``s_data[8k+7:8k]``; byte 2j is the high byte of word j. Bytes with keep = 0
count as zero, with any keep pattern. Words are formed by position in the beat: a region that
starts at an odd byte of a beat gives the byte-swapped sum, which the user swaps back.

Pipeline: the beat's words go through a binary adder tree that keeps the carries (level l adds
pairs of (15 + l)-bit sums). A register follows every second adder level, counted back from the
accumulator, so no stage has more than two adder levels (at 512 bits: mask and levels 1-2,
levels 3-4, level 5 and the accumulator). The accumulator is a 32-bit register plus a carry bit
that enters the next addition as carry-in: the end-around carry is deferred by one beat, so the
loop holds one 32-bit adder. Since 2^16 and 2^32 are congruent to 1 modulo 0xFFFF, the output
stage folds the 32 bits and the carry with two 17-bit additions and maps the one remaining
overflow (0x10000) to 0x0001.

omr_crc32
---------

Pipelined CRC-32 of IEEE 802.3: reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF,
final XOR 0xFFFFFFFF (the value ``zlib.crc32`` returns).

============== =================================================================================
Function       CRC-32 of the kept bytes from the ``s_first`` to the ``s_last`` beat
Parameters     ``DATA_W``: power of two, >= 32 (128 and 512 are used)
Ports          ``clk``, ``rst``; ``s_valid``, ``s_first``, ``s_last``, ``s_data``, ``s_keep``;
               ``m_valid``, ``m_crc[31:0]``
Latency        ``LATENCY`` = 3 + ceil(log2(``DATA_W``/8)/2) cycles from the ``s_last`` beat to
               ``m_valid``: 6 at 512 bits, 5 at 128 bits
Throughput     one beat per cycle, back-to-back packets, no backpressure; ``s_valid`` may be
               low between the beats of a packet
Input          byte k of a beat is the k-th message byte of the beat, bit 0 first. keep is all
               ones except on the ``s_last`` beat, where it is a run of 1 to ``DATA_W``/8 ones
               from byte 0.
Checker        packet framing as for the checksum, keep all ones before the last beat and a run
               of ones from byte 0 on it, one result ``LATENCY`` cycles after each ``s_last``
               beat and none otherwise, known result
Test           ``tb_crc32`` against zlib's ``crc32()`` (through DPI-C): directed lengths around
               the beat size, the check string "123456789" (0xCBF43926), all-zero and all-one
               packets, random packets of 1 to 9,000 bytes. 6 runs at 128 and 512 bits: idle
               cycles, back to back, reset under traffic
============== =================================================================================

How the pipeline works. The CRC register is linear over GF(2): processing a beat d of
N = ``DATA_W`` bits from state S gives S' = F S + C d, where F = A^N is the fixed 32 x 32
matrix that advances the state over N zero bits (A is one register step) and C is the 32 x N
matrix of the beat's contribution from a zero state; column i of C is A^(N-1-i) times the
polynomial. Bytes with keep = 0 enter as zeros.

- Stage 1 registers, for each of the 32 state bits, the parity of (data AND row of C) over each
  64-bit chunk of the beat: AND plus a six-level XOR tree.
- Stage 2 XORs the chunk parities into the 32-bit contribution C d.
- Stage 3 is the only feedback loop: state = F state + C d, or (F 0xFFFFFFFF) + C d on the
  first beat (F 0xFFFFFFFF is a constant). Each bit of F state is an XOR of at most 32 state
  bits, so the loop is about six XOR2 levels deep whatever ``DATA_W`` is.
- A short last beat of m bytes has also been advanced over z = ``DATA_W``/8 - m trailing zero
  bytes. U = A^-8 (undo one zero byte) exists because the polynomial has a constant term; the
  correction stages multiply by U^(2^i) for each set bit i of z, two bits per stage
  (log2(``DATA_W``/8) fixed matrices in ceil(log2(``DATA_W``/8)/2) stages instead of one
  matrix per possible length). z comes from the keep run by edge detection and an OR tree; the
  last stage applies the final XOR.

The matrices are computed at elaboration by constant functions in the module (stepping the
register bit by bit from basis vectors), so they follow ``DATA_W`` without a generated table.

omr_toeplitz
------------

Toeplitz hash as defined for receive-side scaling (Microsoft RSS).

============== =================================================================================
Function       32-bit Toeplitz hash of ``s_data`` under ``key``
Parameters     ``IN_W`` (>= 1; 96 for the IPv4 addresses and ports), ``KEY_W`` (>= ``IN_W`` +
               31; default ``IN_W`` + 32; the usual 40-byte key is 320)
Ports          ``clk``, ``rst``; ``s_valid``, ``s_data[IN_W-1:0]``; ``key[KEY_W-1:0]``;
               ``m_valid``, ``m_hash[31:0]``
Latency        ``LATENCY`` = 2 cycles from ``s_valid`` to ``m_valid``; one input per cycle, no
               backpressure
Bit order      ``s_data[IN_W-1]`` is the first input bit (MSB of the first byte);
               ``key[KEY_W-1]`` is the first key bit. For each set input bit i, counted from
               the first, the 32 key bits starting at key bit i are XORed into the result, the
               first of them into ``m_hash[31]``. Key bits after bit ``IN_W`` + 30 are unused.
Key            sampled with the input in stage 1: a key change applies from the next input on
Checker        known input and key when ``s_valid``, one result ``LATENCY`` cycles after each
               input and none otherwise, known result
Test           ``tb_toeplitz`` against a software Toeplitz hash: the published RSS verification
               key and IPv4 2-tuple and 4-tuple vectors (typed in as figures and also checked
               against the software hash), random inputs under random keys with idle cycles.
               4 runs: ``IN_W`` 96 (with and without idle cycles), 64 and 37
============== =================================================================================

Pipeline: hash bit 31 - b is the parity of (input AND the ``IN_W`` key bits starting at key bit
b). Stage 1 registers that parity for each 32-bit chunk of the input (AND plus a five-level XOR
tree), stage 2 XORs the chunk parities.

What was run
------------

- Unit tests: every run listed in this chapter's ``tests.list`` files through
  ``dv/scripts/run_tests.py`` (Verilator 5.052, assertions on, random initial state): 122 runs,
  122 passed (arbiters 20, CRC-32 6, checksum 6, FIFOs 24, multi-queue 7, priority encoder 15,
  RAMs 23, register slice 5, synchronizers 9, Toeplitz 4, clock gate 3).
- ``tb_arb_rr`` built with ``--coverage`` (which changes Verilator's evaluation order) runs
  clean with the priority encoder's checker; before its ``#0`` it failed at time 0.
- Verilator 5.052 ``--lint-only -Wall`` (clean, with the clock-gate ``LATCH`` waiver) and slang
  11 with ``-Werror`` (clean), each with and without ``OMR_ASAP7_MACROS``, over several
  parameter sets per cell (``DATA_W`` 32 to 1,024 for the packet cells, ``IN_W``/``KEY_W``
  96/128, 96/127, 288/320 and 40/71, multi-queue sizes 16 x 64 x 32, 16,384 x 4,096 x 64,
  2 x 2 x 1 and 5 x 13 x 32); Yosys ``read_slang`` elaboration with the latch, undriven and
  multiple-driver checks (clean except the intended clock-gate latch); illegal parameters
  stopping elaboration in Verilator and slang. The multi-queue (at the sizes above and 16,384 x
  264 x 1,060) and the priority encoder (``N`` 2, 5, 8, 33, 512) were linted again in their
  present form, clean; ``make lint-verilator lint-slang`` and ``make elab`` of the whole design
  (both configurations) are clean.
- Pre-placement timing at 2.5 ns (Yosys and ABC on the ASAP7 RVT slow-corner libraries,
  OpenROAD ``repair_design``/``repair_timing`` without wire parasitics, 500 ps input and
  output delays): worst setup slack 1.35 ns for the CRC at 512 bits, 1.10 ns for the checksum
  at 512 bits, 1.73 ns for the Toeplitz hash at 288 bits, 0.15 ns for the multi-queue at 16
  queues x 64 cells x 8 bits with its RAMs as flops (read multiplexers included). Placement,
  routing, the hold corner, the RAM macros' own timing and the other cells were not run.
- Not run: formal proofs of the FIFOs and arbiters.
