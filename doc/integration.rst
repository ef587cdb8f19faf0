Integration
===========

Top level
---------

``rtl/omr_top.v`` is the block. Its sources are listed in ``rtl/omr.f`` (include directory
``rtl/include``); the configuration is selected by the ``CONFIG`` parameter
(:doc:`configurations`). ``OMR_ASAP7_MACROS`` (define) maps RAM wrappers over 4,096 bits and
the clock gate to ASAP7 macros and cells for synthesis; without it the behavioural models are
used.

Ports
-----

============================ ========= ======== ==================================================
Port group                   Direction Domain   Notes
============================ ========= ======== ==================================================
``core_clk``, ``core_rst``   in        core     400 MHz; synchronous active-high reset
``mac_clk``, ``mac_rst``     in        mac      312.5 MHz; synchronous active-high reset
``m_axi_aw*``                out/in    core     AXI4 write address: ID ``AXI_WID_W`` (5; 3), 48-bit
                                                address, INCR bursts up to 1 KB, never crossing
                                                4 KB; ``awcache`` 0011, ``awprot`` 000, ``awqos`` 0
``m_axi_w*``                 out/in    core     ``DATA_W`` (512; 128) data, strobes
``m_axi_b*``                 in/out    core     write response; SLVERR/DECERR reported to the client
``m_axi_ar*``                out/in    core     read address: ID ``AXI_RID_W`` (6; 3), up to 64 (8)
                                                reads outstanding, one ID per outstanding burst
``m_axi_r*``                 in/out    core     read data, out of order across IDs
``s_axil_*``                 in/out    core     AXI4-Lite subordinate, 32-bit, 32-bit address
                                                (:doc:`registers`)
``m_axis_tx_*``              out/in    mac      AXI4-Stream TX: ``tdata`` ``DATA_W``, ``tkeep``,
                                                ``tlast``, ``tuser`` (0 but on the one
                                                terminating beat, ``tlast`` and ``tuser`` 1, that
                                                ends a frame already started when ``core_rst`` is
                                                asserted alone: :doc:`units/txb`), ``tvalid``,
                                                ``tready``
``s_axis_rx_*``              in        mac      AXI4-Stream RX: ``tdata``, ``tkeep``, ``tlast``,
                                                ``tuser`` (error on the last beat), ``tvalid``; no
                                                ``tready``
``irq[7:0]``                 out       core     level interrupts, one per vector
============================ ========= ======== ==================================================

Stream frames carry the frame from the destination MAC address to the end of the CRC-32 trailer;
the MAC adds and strips the preamble and FCS (:doc:`transport`).

Clocks and resets
-----------------

- Both resets are synchronous and active high. Assert both for at least 16 cycles of the slower
  clock, with both clocks running; release them in any order.
- After ``core_rst`` falls, units clear their RAM-held state (the longest walk is the doorbell
  scheduler's state walk: about 2,050 core_clk cycles in enclosure-100g). Firmware polls
  ``STATUS.init_done`` before writing any register other than the identification registers.
- Either reset may be asserted alone later, for at least 8 cycles of the slower clock; the
  frame FIFOs between the domains see the other side's reset through reset synchronizers and
  flush. Frames in flight are lost; the reliable transport recovers them. AXI4 transactions
  outstanding at a ``core_rst`` are not fenced, so the AXI fabric must be reset with
  ``core_rst`` or be idle.
- The only crossings are the TX and RX frame FIFOs (Gray-code pointers) and the reset
  synchronizers (``omr_fifo_async``, ``omr_sync_reset`` in ``rtl/common``).

Timing budget at the ports
--------------------------

Every port but the clocks is timed against its domain's clock (``mac_clk``: ``mac_rst``,
``s_axis_rx_*``, ``m_axis_tx_*``; ``core_clk``: every other port). A path through a port is one
period of that clock (2,500 ps on ``core_clk``, 3,200 ps on ``mac_clk``), split between the SoC
and the block (``syn/constraints.sdc``):

================================ ============================= ==============================
Budget                           SoC side                      Block
================================ ============================= ==============================
input, setup                     at most 30 % of the period    70 %: port to its register
                                 from its register to the port
output, setup                    at most 30 % of the period    70 %: its register to the port
                                 from the port to its register
                                 (setup included)
input, hold (fast corner)        may change at the clock edge  covers its own registers' hold
                                 (minimum external delay 0)    and clock latency
output, hold (fast corner)       needs the output held 50 ps   holds each output 50 ps after
                                 after the clock edge          the edge (minimum external
                                                               delay -50 ps)
drive and load                   drives each input like an     drives 3 fF on each output
                                 ASAP7 ``BUFx2`` cell
================================ ============================= ==============================

The SoC side's 30 % and the block's 70 % add up to one period on each port. The paths between
the two clock domains stay inside the block, where they are bounded (:doc:`synthesis`,
"Constraints").

Memory
------

The block reads and writes, through the AXI4 port, only the structures firmware places in DRAM:
send and receive queues, QP contexts (``CTX_BASE``, 128 B per QP: 2 MB for 16,384 QPs), CQ
rings, and the data buffers named in WQEs and in received Write packets. All of these are
48-bit byte addresses; data buffers may have any alignment.
