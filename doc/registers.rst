.. Generated from rtl/regs/omr_regs.rdl by `python3 sw/gen_regs.py`; do not edit. Doorbell array sized for enclosure-100g (NUM_QP = 16384).

Registers
=========

AXI4-Lite subordinate, 32-bit data, 32-bit byte address. Every register is 32 bits wide and must be accessed with 32-bit aligned accesses. Registers occupy 0x0000_0000 to 0x0000_0FFF; the doorbell pages occupy 0x0400_0000 + QPN * 0x1000 for QPN below the configuration's QP count.

Unmapped addresses (anything not listed here, including the doorbell pages of QPNs at or above the QP count and the page offsets other than 0x0 and 0x8) answer SLVERR on reads and on writes; a read of an unmapped address returns 0 and a write to one has no effect. Writes to read-only registers and fields are ignored and answer OKAY. Reads of write-only registers return 0. AWPROT and ARPROT are ignored.

Byte strobes: a write with some WSTRB bits clear updates only the enabled bytes of a storage register; to a doorbell or command register (SQ_DB, RQ_DB, QP_CMD, CQ_CMD, CQ_CI_DB, AEQ_CTRL, CNT_CTRL, SCHED_CTRL.step, TRACE_CTRL.start, stop and force_trig and the write-1-to-clear registers IRQ_STATUS and CQ_ERR) it acts on the whole written word as if every strobe were set. A write with no strobe set has no effect and answers OKAY.

Write responses are held, never dropped: a doorbell write whose doorbell cannot be accepted (doorbell FIFO of the scheduler full, context port busy) keeps its write response back until it is accepted; a write to the QP setup registers while QP_CMD.busy is set, or to the CQ setup registers while CQ_CMD.busy is set, is held until the command completes.

The trace buffer's registers (TRACE_*, the Trace buffer document) occupy 0x0000_1000 to 0x0000_104C; the rest of its page, 0x0000_1050 to 0x0000_1FFF, is unmapped. Reserved for later work, and unmapped (SLVERR) until it is built: 0x0000_2000 to 0x0000_2FFF, debug window for descriptor cells, timer-wheel slots and key entries. The QP context staging window (QP_CTX_DATA with QP_CMD.op = read) is the debug window for context lines and is built.

Configuration outputs of the register file (plain core_clk levels, changed only while the function is idle): CTRL.enable cfg_enable; SRC_MAC cfg_src_mac; SRC_IP cfg_src_ip; UDP_PORT cfg_udp_port; CTX_BASE cfg_ctx_base; SCHED_QUANTUM[c] cfg_sched_quantum[16c+15:16c]; SCHED_CTRL.freeze cfg_sched_freeze; SCHED_CTRL.step cfg_sched_step (one-cycle pulse); DESC_REFILL cfg_desc_refill_thresh; RATE_TICK cfg_rate_tick; ACK_REQ_INTERVAL cfg_ack_req_interval; ACK_COALESCE cfg_ack_coalesce_count and cfg_ack_coalesce_timer; SEND_WINDOW cfg_psn_window and cfg_seg_limit; RETX_TICK cfg_retx_tick; IRQ_MOD[v] cfg_irq_mod_count[8v+7:8v] and cfg_irq_mod_timer[16v+15:16v]; IRQ_MOD_TICK cfg_irq_mod_tick; IRQ_ENABLE cfg_irq_enable; IRQ_STATUS writes cfg_irq_clear, AEQ_CTRL cfg_aeq_pop and cfg_aeq_clear_lost, CQ_ERR writes cfg_cq_err_clear (one-cycle pulses).

Counter events: every unit drives an 8-bit slice of the 128-entry event vector (the RX parser 16 bits); CNT_SEL selects an index. Slices: 0 doorbell scheduler, 8 descriptor cache, 16 segmenter, 24 context cache, 32 DMA engine, 40 TX frame builder, 48 RX parser (48 + drop reason for each drop), 64 responder, 72 requester ACK handling, 80 completion unit, 88 register file, 96 RX parser second slice (4 bits: DISABLED and REFUSED drops), 100 responder second slice (4 bits: refusals by NAK, Send packets past the receive buffer, queued work of a QP's earlier life ended), 104 retransmit timer wheel (4 bits), 108 read-request table (4 bits), 112 Read response placement (8 bits), 120 to 127 unassigned (never pulse). The meaning of each bit is listed in the unit's microarchitecture document.

Map
---

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Offset
     - Register
     - Function
   * - ``0x00000000``
     - ``ID``
     - Identification
   * - ``0x00000004``
     - ``VERSION``
     - Version
   * - ``0x00000008``
     - ``CONFIG``
     - Configuration
   * - ``0x00000010``
     - ``CTRL``
     - Global control
   * - ``0x00000014``
     - ``STATUS``
     - Global status
   * - ``0x00000018``
     - ``SCRATCH``
     - Scratch
   * - ``0x00000020``
     - ``SRC_MAC_LO``
     - Source MAC, low
   * - ``0x00000024``
     - ``SRC_MAC_HI``
     - Source MAC, high
   * - ``0x00000028``
     - ``SRC_IP``
     - Source IP
   * - ``0x0000002C``
     - ``UDP_PORT``
     - UDP port
   * - ``0x00000030``
     - ``CTX_BASE_LO``
     - QP context base, low
   * - ``0x00000034``
     - ``CTX_BASE_HI``
     - QP context base, high
   * - ``0x00000040 + 0x4 * n``
     - ``SCHED_QUANTUM[4]``
     - Scheduler quantum
   * - ``0x00000050``
     - ``SCHED_CTRL``
     - Scheduler control
   * - ``0x00000054``
     - ``DESC_REFILL``
     - Descriptor refill threshold
   * - ``0x00000058``
     - ``RATE_TICK``
     - Rate limiter tick
   * - ``0x0000005C``
     - ``ACK_REQ_INTERVAL``
     - ACK request interval
   * - ``0x00000060``
     - ``ACK_COALESCE``
     - ACK coalescing
   * - ``0x00000064``
     - ``SEND_WINDOW``
     - Send window
   * - ``0x00000068``
     - ``RETX_TICK``
     - Retransmit timer tick
   * - ``0x00000100``
     - ``QP_CMD``
     - QP command
   * - ``0x00000104``
     - ``QP_CTX_MASK``
     - QP context write mask
   * - ``0x00000180 + 0x4 * n``
     - ``QP_CTX_DATA[32]``
     - QP context staging window
   * - ``0x00000200``
     - ``CQ_BASE_LO``
     - CQ base, low
   * - ``0x00000204``
     - ``CQ_BASE_HI``
     - CQ base, high
   * - ``0x00000208``
     - ``CQ_LOG_SIZE``
     - CQ size
   * - ``0x0000020C``
     - ``CQ_VECTOR``
     - CQ interrupt vector
   * - ``0x00000210``
     - ``CQ_CMD``
     - CQ command
   * - ``0x00000214``
     - ``CQ_CI_DB``
     - CQ consumer index doorbell
   * - ``0x00000218``
     - ``CQ_PI``
     - CQ indices
   * - ``0x0000021C``
     - ``CQ_STATE``
     - CQ state
   * - ``0x00000220``
     - ``CQ_ERR``
     - CQ error status
   * - ``0x00000300``
     - ``IRQ_STATUS``
     - Interrupt status
   * - ``0x00000304``
     - ``IRQ_ENABLE``
     - Interrupt enable
   * - ``0x00000308``
     - ``IRQ_MOD_TICK``
     - Interrupt moderation time base
   * - ``0x00000320 + 0x4 * n``
     - ``IRQ_MOD[8]``
     - Interrupt moderation
   * - ``0x00000400``
     - ``AEQ_DATA``
     - Asynchronous event, head
   * - ``0x00000404``
     - ``AEQ_STATUS``
     - Asynchronous event queue status
   * - ``0x00000408``
     - ``AEQ_CTRL``
     - Asynchronous event queue control
   * - ``0x00000410``
     - ``RX_DROP_LAST``
     - Last RX drop
   * - ``0x00000414``
     - ``RX_DROP_TOTAL``
     - RX drop total
   * - ``0x00000420``
     - ``AEQ_BASE_LO``
     - Event queue ring base, low
   * - ``0x00000424``
     - ``AEQ_BASE_HI``
     - Event queue ring base, high
   * - ``0x00000428``
     - ``AEQ_CFG``
     - Event queue ring configuration
   * - ``0x0000042C``
     - ``AEQ_CI``
     - Event queue ring consumer index
   * - ``0x00000430``
     - ``AEQ_PI``
     - Event queue ring producer index and status
   * - ``0x00000800 + 0x4 * n``
     - ``CNT_SEL[64]``
     - Counter select
   * - ``0x00000900``
     - ``CNT_CTRL``
     - Counter control
   * - ``0x00000A00 + 0x8 * n``
     - ``CNT_SHADOW[64].LO``
     - Counter shadow, low
   * - ``0x00000A04 + 0x8 * n``
     - ``CNT_SHADOW[64].HI``
     - Counter shadow, high
   * - ``0x00001000``
     - ``TRACE_CTRL``
     - Trace control
   * - ``0x00001004``
     - ``TRACE_STATUS``
     - Trace status
   * - ``0x00001008``
     - ``TRACE_WR_PTR``
     - Trace write index
   * - ``0x0000100C``
     - ``TRACE_TRIG_IDX``
     - Trace trigger index
   * - ``0x00001010``
     - ``TRACE_COUNT``
     - Trace record count
   * - ``0x00001014``
     - ``TRACE_LOST``
     - Trace lost records
   * - ``0x00001018``
     - ``TRACE_PRE``
     - Trace pre-trigger depth
   * - ``0x0000101C``
     - ``TRACE_POST``
     - Trace post-trigger depth
   * - ``0x00001020``
     - ``TRACE_QPN_MATCH``
     - Trace QPN filter value
   * - ``0x00001024``
     - ``TRACE_QPN_MASK``
     - Trace QPN filter mask
   * - ``0x00001028``
     - ``TRACE_OPC_FILTER``
     - Trace opcode filter
   * - ``0x0000102C``
     - ``TRACE_TRIG_CTRL``
     - Trace trigger control
   * - ``0x00001030``
     - ``TRACE_TRIG_QPN_MATCH``
     - Trace trigger QPN value
   * - ``0x00001034``
     - ``TRACE_TRIG_QPN_MASK``
     - Trace trigger QPN mask
   * - ``0x00001038``
     - ``TRACE_DEPTH``
     - Trace depth
   * - ``0x0000103C``
     - ``TRACE_RD_IDX``
     - Trace read index
   * - ``0x00001040 + 0x4 * n``
     - ``TRACE_RD_DATA[4]``
     - Trace read data
   * - ``0x04000000 + 0x1000 * n``
     - ``DB[16384].SQ_DB``
     - SQ doorbell
   * - ``0x04000008 + 0x1000 * n``
     - ``DB[16384].RQ_DB``
     - RQ doorbell

Fields
------

ID (0x00000000)
~~~~~~~~~~~~~~~

Fixed identification value 0x4F4D5243, ASCII 'OMRC'.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``id``
     - RO
     - 0x4F4D5243
     - Identification value.

VERSION (0x00000004)
~~~~~~~~~~~~~~~~~~~~

Version of the block and of this register map.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``minor``
     - RO
     - 0x0
     - Minor version.
   * - 31:16
     - ``major``
     - RO
     - 0x1
     - Major version.

CONFIG (0x00000008)
~~~~~~~~~~~~~~~~~~~

Sizes of the built configuration (constants of the hardware).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 4:0
     - ``qpn_w``
     - RO
     - hardware
     - log2 of the number of QPs (14 in enclosure-100g, 6 in boot-25g).
   * - 12:8
     - ``cqn_w``
     - RO
     - hardware
     - log2 of the number of CQs (10 in enclosure-100g, 4 in boot-25g).
   * - 16
     - ``config``
     - RO
     - hardware
     - Configuration: 0 enclosure-100g, 1 boot-25g.

CTRL (0x00000010)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``enable``
     - RW
     - 0x0
     - Block enable. 0: the scheduler hands out no QP and the RX parser drops every frame with drop reason DISABLED, counted and recorded as every drop is (Transport, Checks on receive). Set it after STATUS.init_done reads 1 and the configuration registers are written.

STATUS (0x00000014)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``init_done``
     - RO
     - hardware
     - 1 when every unit has finished clearing its RAM-held state after reset (AND of unit_init_done). Write no register other than ID, VERSION and CONFIG before it reads 1.
   * - 1
     - ``qp_cmd_busy``
     - RO
     - hardware
     - Copy of QP_CMD.busy.
   * - 2
     - ``cq_cmd_busy``
     - RO
     - hardware
     - Copy of CQ_CMD.busy.
   * - 15:8
     - ``unit_init_done``
     - RO
     - hardware
     - Initialization done, one bit per unit with RAM-held state (bit order as wired at the top level; unused bits read 1).

SCRATCH (0x00000018)
~~~~~~~~~~~~~~~~~~~~

Software-owned state (for example a driver generation count); no hardware effect.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``value``
     - RW
     - 0x0
     - Scratch value.

SRC_MAC_LO (0x00000020)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``mac``
     - RW
     - 0x0
     - Source MAC address bits 31:0 (the last four bytes on the wire). Change only while CTRL.enable is 0.

SRC_MAC_HI (0x00000024)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``mac``
     - RW
     - 0x0
     - Source MAC address bits 47:32 (the first two bytes on the wire).

SRC_IP (0x00000028)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``ip``
     - RW
     - 0x0
     - Source IPv4 address of transmitted frames; received frames must carry it as their destination address (drop reason IP_HDR otherwise). Change only while CTRL.enable is 0.

UDP_PORT (0x0000002C)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``port``
     - RW
     - 0x4D52
     - UDP destination port of the protocol, transmitted and checked on receive.

CTX_BASE_LO (0x00000030)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:7
     - ``base``
     - RW
     - 0x0
     - DRAM base of the QP contexts (128 bytes per QP, in QPN order), bits 31:7; the base is 128-byte aligned and bits 6:0 read 0. Change only before the first QP is created.

CTX_BASE_HI (0x00000034)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``base``
     - RW
     - 0x0
     - QP context base bits 47:32.

SCHED_QUANTUM[4] (0x00000040 + 0x4 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Deficit round-robin quantum of service class n (register n), in packets. A quantum of 0 is legal (the class is then served only after other classes have spent theirs).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``quantum``
     - RW
     - 0x10
     - Quantum in packets.

SCHED_CTRL (0x00000050)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``freeze``
     - RW
     - 0x0
     - 1: the scheduler hands out no QP except on a step.
   * - 1
     - ``step``
     - WO, pulse
     - 0x0
     - Write 1 while frozen: hand out exactly one QP. Reads 0.

DESC_REFILL (0x00000054)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 3:0
     - ``thresh``
     - RW
     - 0x4
     - The descriptor cache refills a cell when fewer than this many valid segments remain ahead of the request index and the SQ holds more.

RATE_TICK (0x00000058)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``tick``
     - RW
     - 0x0
     - core_clk cycles per rate-limiter tick; 0 means 256.

ACK_REQ_INTERVAL (0x0000005C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - ``interval``
     - RW
     - 0x0
     - The requester sets the ack-request bit on every Nth packet as well as on the last packet of each message; 0: on last packets only.

ACK_COALESCE (0x00000060)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - ``count``
     - RW
     - 0x10
     - The responder sends an ACK after this many unacknowledged packets; 0 means 1.
   * - 31:16
     - ``timer``
     - RW
     - 0x200
     - The responder sends an ACK this many core_clk cycles after the first unacknowledged packet; 0: off.

SEND_WINDOW (0x00000064)
~~~~~~~~~~~~~~~~~~~~~~~~

Requester send window, applied by the segmenter to every QP before each packet and each WQE (Architecture, Send window). A QP that reaches either limit ends its turn and is parked until an ACK moves its window. Change only while the requester is idle. Set ACK_REQ_INTERVAL, or the peer's ACK_COALESCE timer, whenever psn_window is not above the peer's ACK_COALESCE count: otherwise a message longer than the window waits at each window edge for a retransmit timeout.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``psn_window``
     - RW
     - 0x100
     - The segmenter sends a packet only while next_psn - una_psn (mod 2^24) is below this many PSNs; 0: no PSN window.
   * - 31:16
     - ``seg_limit``
     - RW
     - 0x80
     - The segmenter loads a WQE only while sq_next - sq_done (mod 2^16) is below this many SQ segments; 0: no limit.

RETX_TICK (0x00000068)
~~~~~~~~~~~~~~~~~~~~~~

Tick of the retransmit timer wheel (Retransmit timer wheel, Codes): timeout code c (1 to 31) of a QP is 2^(c-1) ticks, an RNR wait 2^(2 + code/4) ticks. The reset value is the block's RETX_TICK parameter (1,024 cycles, 2.56 us at 400 MHz). A change takes effect within the tick running; timers already running keep their tick counts.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``tick``
     - RW
     - 0x400
     - core_clk cycles per wheel tick; 0 stops the wheel (no check, no timeout). Values 1 to 3 are below the wheel's shortest tick of 4 cycles: the wheel then falls behind and loses ticks, so timeouts come late.

QP_CMD (0x00000100)
~~~~~~~~~~~~~~~~~~~

Writing this register starts a command on the QP context of qpn through the context cache. op 0 (write): the words of QP_CTX_DATA selected by QP_CTX_MASK are written into the context line (a masked write, posted to the context cache); if mask bit 0 is set, a QP notice follows (the Architecture document, QP notice): the scheduler receives the QP's service class (word 0 bits 9:8), and the reset or init state (word 0 bits 2:0) ends the work of the QP's earlier life that every unit holds (the read-request table's Reads at every state other than ready-to-send). op 1 (read): the whole context line is read into QP_CTX_DATA (this is the debug window for context lines; it reads the current line under traffic). busy is set by the write and clears when the write has been accepted by the context cache, the scheduler and the retransmit timer wheel, or when the read data is in QP_CTX_DATA. Writes to QP_CMD, QP_CTX_MASK and QP_CTX_DATA while busy are held until it clears. A qpn at or above the QP count is ignored (the command completes with no effect).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``qpn``
     - RW
     - 0x0
     - QP number.
   * - 16
     - ``op``
     - RW
     - 0x0
     - 0 write, 1 read.
   * - 31
     - ``busy``
     - RO
     - hardware
     - 1 while the command is in progress.

QP_CTX_MASK (0x00000104)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``mask``
     - RW
     - 0xFFFF
     - Bit w selects 64-bit context word w (QP_CTX_DATA words 2w and 2w+1) for a write command.

QP_CTX_DATA[32] (0x00000180 + 0x4 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

128-byte staging window for one QP context line. Register k holds bits [32k+31:32k] of the 1024-bit line (little-endian: context word w is registers 2w and 2w+1).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``data``
     - RW
     - 0x0
     - Context line bits [32k+31:32k].

CQ_BASE_LO (0x00000200)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:5
     - ``base``
     - RW
     - 0x0
     - Base of the CQ ring for CQ_CMD create, bits 31:5 (32-byte aligned; bits 4:0 read 0).

CQ_BASE_HI (0x00000204)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``base``
     - RW
     - 0x0
     - Base of the CQ ring, bits 47:32.

CQ_LOG_SIZE (0x00000208)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 3:0
     - ``log_size``
     - RW
     - 0x0
     - log2 of the number of 32-byte CQEs in the ring, 0 to 15, for CQ_CMD create.

CQ_VECTOR (0x0000020C)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 2:0
     - ``vector``
     - RW
     - 0x0
     - Interrupt vector of the CQ, for CQ_CMD create.
   * - 8
     - ``irq_en``
     - RW
     - 0x1
     - 1: the CQ's CQEs count towards its vector's interrupt moderation; 0: the CQ is polled and raises no interrupt.

CQ_CMD (0x00000210)
~~~~~~~~~~~~~~~~~~~

Writing this register starts a command on CQ cqn in the completion unit. op 0 (create): the CQ takes CQ_BASE, CQ_LOG_SIZE and CQ_VECTOR, its producer and consumer indices are set to 0 and its overflow flag is cleared; it is enabled. op 1 (read): CQ_PI and CQ_STATE receive the CQ's state. op 2 (destroy): the CQ is disabled; CQEs for it are dropped and reported. busy is set by the write and clears when the completion unit has taken the command (create, destroy) or returned the state (read). Writes to the CQ setup registers while busy are held until it clears. A cqn at or above the CQ count is ignored (a read returns zeros).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``cqn``
     - RW
     - 0x0
     - CQ number.
   * - 17:16
     - ``op``
     - RW
     - 0x0
     - 0 create, 1 read, 2 destroy, 3 reserved (no effect).
   * - 31
     - ``busy``
     - RO
     - hardware
     - 1 while the command is in progress.

CQ_CI_DB (0x00000214)
~~~~~~~~~~~~~~~~~~~~~

Firmware writes the consumer index of CQ cqn after it has consumed CQEs. The index counts CQEs modulo 2^16 (the ring slot is ci mod 2^log_size). The CQ is full when the producer index is 2^log_size ahead of the consumer index; a CQE for a full CQ is dropped, sets the CQ's overflow flag and is reported (CQ_ERR, asynchronous event queue).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``ci``
     - WO
     - 0x0
     - Consumer index.
   * - 31:16
     - ``cqn``
     - WO
     - 0x0
     - CQ number.

CQ_PI (0x00000218)
~~~~~~~~~~~~~~~~~~

Result of the last CQ_CMD read.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``pi``
     - RO
     - hardware
     - Producer index (CQEs written, modulo 2^16).
   * - 31:16
     - ``ci``
     - RO
     - hardware
     - Consumer index (as last written by firmware).

CQ_STATE (0x0000021C)
~~~~~~~~~~~~~~~~~~~~~

Result of the last CQ_CMD read.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``enabled``
     - RO
     - hardware
     - 1: the CQ is enabled.
   * - 1
     - ``overflow``
     - RO
     - hardware
     - 1: a CQE was dropped because the CQ was full (cleared by create).
   * - 2
     - ``irq_en``
     - RO
     - hardware
     - Interrupt enable of the CQ.
   * - 11:8
     - ``log_size``
     - RO
     - hardware
     - log2 of the ring size.
   * - 18:16
     - ``vector``
     - RO
     - hardware
     - Interrupt vector.

CQ_ERR (0x00000220)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``overflow``
     - RW1C
     - 0x0
     - A CQE was dropped because its CQ was full. Write 1 to clear.
   * - 1
     - ``invalid``
     - RW1C
     - 0x0
     - A CQE was dropped because its CQ number was out of range or the CQ was not enabled. Write 1 to clear.
   * - 2
     - ``write_err``
     - RW1C
     - 0x0
     - A CQE write got an AXI error response. Write 1 to clear.
   * - 31:16
     - ``cqn``
     - RO
     - 0x0
     - CQ number of the most recent of these errors.

IRQ_STATUS (0x00000300)
~~~~~~~~~~~~~~~~~~~~~~~

Bit v is set when vector v's moderation fires (see IRQ_MOD). irq[v] is high while status bit v and IRQ_ENABLE bit v are both set. A CQE counts towards its vector when its write response has arrived, so the CQE is in memory before the interrupt.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - ``status``
     - RW1C
     - 0x0
     - Pending interrupt per vector. Write 1 to clear.

IRQ_ENABLE (0x00000304)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - ``enable``
     - RW
     - 0x0
     - Enable of the irq output per vector.

IRQ_MOD_TICK (0x00000308)
~~~~~~~~~~~~~~~~~~~~~~~~~

Unit of the moderation timers (IRQ_MOD.timer) of every vector: one timer unit is tick core_clk cycles. A vector's timer counts units from its first pending CQE, the first unit ending at the next boundary of the shared time base, so the interrupt comes between (timer - 1) * tick + 1 and timer * tick cycles after that CQE. At 400 MHz, tick 400 makes the unit 1 us and the longest hold 65.5 ms; tick 65535 gives up to 10.7 s.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``tick``
     - RW
     - 0x1
     - core_clk cycles per moderation timer unit; 0 and 1 mean one cycle.

IRQ_MOD[8] (0x00000320 + 0x4 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Moderation of vector n (register n): IRQ_STATUS bit n is set when count CQEs of the vector's CQs have been written since it last fired, or timer units of IRQ_MOD_TICK after the first such CQE, whichever comes first.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - ``count``
     - RW
     - 0x1
     - CQEs per interrupt; 0 means 1.
   * - 31:16
     - ``timer``
     - RW
     - 0x0
     - Time from the first pending CQE to the interrupt, in units of IRQ_MOD_TICK; 0: no timer.

AEQ_DATA (0x00000400)
~~~~~~~~~~~~~~~~~~~~~

The oldest entry of the 16-entry on-chip asynchronous error event queue (used while AEQ_CFG.enable is 0), 0 when the queue is empty. Codes: 1 CQ overflow (id = CQN; reported once until the CQ is created again), 2 CQE for an invalid or disabled CQ (id = CQN), 3 CQE write error response (id = CQN), 4 QP moved to the error state (id[15:0] = QPN, id[23:16] = the CQE status code of the cause).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 23:0
     - ``id``
     - RO
     - hardware
     - QPN or CQN the event is about.
   * - 31:24
     - ``code``
     - RO
     - hardware
     - Event code; 0 when the queue is empty.

AEQ_STATUS (0x00000404)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 5:0
     - ``count``
     - RO
     - hardware
     - Entries in the queue.
   * - 8
     - ``lost``
     - RO
     - hardware
     - 1: an event was lost because the queue was full (cleared by AEQ_CTRL).

AEQ_CTRL (0x00000408)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``pop``
     - WO, pulse
     - 0x0
     - Write 1: remove the head entry.
   * - 1
     - ``clear_lost``
     - WO, pulse
     - 0x0
     - Write 1: clear AEQ_STATUS.lost, AEQ_PI.overflow and AEQ_PI.write_err.

RX_DROP_LAST (0x00000410)
~~~~~~~~~~~~~~~~~~~~~~~~~

Record of the most recent dropped RX frame, kept by the RX parser, including the QP-state drops that the responder and the requester ACK handling report to it (zero after reset).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 3:0
     - ``reason``
     - RO
     - hardware
     - Drop reason (OMR_DROP_* codes: 1 MAC error, 2 EtherType, 3 IPv4 header, 4 IPv4 checksum, 5 length, 6 UDP port, 7 UDP checksum, 8 CRC-32, 9 opcode, 10 QPN range, 11 QP state, 12 buffer full, 13 too long, 14 received while disabled, 15 request refused by the responder); 0 when nothing was dropped.
   * - 31:8
     - ``qpn``
     - RO
     - hardware
     - Destination QPN of the frame (0 when dropped before the transport header).

RX_DROP_TOTAL (0x00000414)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``total``
     - RO
     - hardware
     - Dropped RX frames since reset, all reasons including QP state, modulo 2^32 (counted by the RX parser).

AEQ_BASE_LO (0x00000420)
~~~~~~~~~~~~~~~~~~~~~~~~

Bits 31:5 of the DRAM address of the asynchronous event queue ring; the base must be aligned to the ring size (32 bytes times 2^AEQ_CFG.log_size).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:5
     - ``base``
     - RW
     - 0x0
     - Base address bits 31:5.

AEQ_BASE_HI (0x00000424)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``base``
     - RW
     - 0x0
     - Base address bits 47:32.

AEQ_CFG (0x00000428)
~~~~~~~~~~~~~~~~~~~~

Any write also sets the ring's producer index (AEQ_PI.pi) to 0: set AEQ_BASE_* and AEQ_CI = 0 first, then AEQ_CFG. With enable 1 every asynchronous event is written as a 32-byte entry (Data structures, asynchronous event queue entry) into the ring instead of the on-chip queue; an event finding the ring full is not written and sets AEQ_PI.overflow.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``enable``
     - RW
     - 0x0
     - 1: events go to the ring in DRAM; 0: to the on-chip queue (AEQ_DATA).
   * - 6:4
     - ``vector``
     - RW
     - 0x0
     - Interrupt vector raised (through its moderation) when an entry's write has completed.
   * - 11:8
     - ``log_size``
     - RW
     - 0x0
     - Log2 of the ring's entry count (0 to 15).

AEQ_CI (0x0000042C)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``ci``
     - RW
     - 0x0
     - Entries consumed by firmware, modulo 2^16.

AEQ_PI (0x00000430)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``pi``
     - RO
     - hardware
     - Entries written into the ring since AEQ_CFG was written, modulo 2^16.
   * - 16
     - ``overflow``
     - RO
     - hardware
     - 1: an event found the ring full and was not written (cleared by AEQ_CTRL.clear_lost).
   * - 17
     - ``write_err``
     - RO
     - hardware
     - 1: an entry write got an error response (cleared by AEQ_CTRL.clear_lost).

CNT_SEL[64] (0x00000800 + 0x4 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Counter n (register n) counts the pulses of event index event (0 to 127).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 6:0
     - ``event``
     - RW
     - 0x0
     - Event index.

CNT_CTRL (0x00000900)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``snapshot``
     - WO, pulse
     - 0x0
     - Write 1: in one cycle, copy all 64 counters (including an event counted in that cycle) into their shadows and clear them; no event is lost or counted twice.

CNT_SHADOW[64].LO (0x00000A00 + 0x8 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``value``
     - RO
     - 0x0
     - Bits 31:0.

CNT_SHADOW[64].HI (0x00000A04 + 0x8 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``value``
     - RO
     - 0x0
     - Bits 47:32.

TRACE_CTRL (0x00001000)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``start``
     - WO, pulse
     - 0x0
     - Write 1: start a capture (state PRE; write index, TRACE_COUNT, TRACE_LOST, the timestamp and the triggered and wrapped flags set to 0). Reads 0.
   * - 1
     - ``stop``
     - WO, pulse
     - 0x0
     - Write 1 (with start 0): stop the capture (state IDLE). Reads 0.
   * - 2
     - ``force_trig``
     - WO, pulse
     - 0x0
     - Write 1 in state PRE: the next record written is the trigger record. Reads 0.
   * - 14:8
     - ``src_en``
     - RW
     - 0x0
     - Source enables, bit s for source s (0 TX request header, 1 TX read response, 2 TX ACK or NAK, 3 RX request header, 4 RX response header, 5 scheduler hand-out, 6 context cache miss).

TRACE_STATUS (0x00001004)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 1:0
     - ``state``
     - RO
     - hardware
     - State: 0 IDLE, 1 PRE (capturing, before the trigger), 2 POST (capturing after the trigger), 3 DONE. 0 after reset.
   * - 2
     - ``triggered``
     - RO
     - hardware
     - 1: the trigger record was written (TRACE_TRIG_IDX is valid).
   * - 3
     - ``wrapped``
     - RO
     - hardware
     - 1: the write index wrapped since the start (the oldest record is at TRACE_WR_PTR).

TRACE_WR_PTR (0x00001008)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``index``
     - RO
     - hardware
     - Index of the next record to be written, modulo the trace depth.

TRACE_TRIG_IDX (0x0000100C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``index``
     - RO
     - hardware
     - Index of the trigger record (valid while TRACE_STATUS.triggered is 1).

TRACE_COUNT (0x00001010)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``count``
     - RO
     - hardware
     - Records written since the start, saturating at 2^32 - 1.

TRACE_LOST (0x00001014)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``count``
     - RO
     - hardware
     - Records that passed the filter but found their source's input register still waiting for the write port, since the start, saturating at 2^32 - 1.

TRACE_PRE (0x00001018)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``depth``
     - RW
     - 0x0
     - Records written after the start before a record may trigger.

TRACE_POST (0x0000101C)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``depth``
     - RW
     - 0x0
     - Records written after the trigger record before the state becomes DONE.

TRACE_QPN_MATCH (0x00001020)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 23:0
     - ``qpn``
     - RW
     - 0x0
     - QPN compared under TRACE_QPN_MASK.

TRACE_QPN_MASK (0x00001024)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 23:0
     - ``mask``
     - RW
     - 0x0
     - QPN bits the filter compares (0: every QP passes).

TRACE_OPC_FILTER (0x00001028)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Applies to sources 0 to 4 (the header records).

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - ``match``
     - RW
     - 0x0
     - Opcode compared under mask.
   * - 15:8
     - ``mask``
     - RW
     - 0x0
     - Opcode bits the filter compares (0: every opcode passes).

TRACE_TRIG_CTRL (0x0000102C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 6:0
     - ``src_mask``
     - RW
     - 0x0
     - Sources whose records may trigger, bit s for source s (0: no trigger).
   * - 15:8
     - ``opc_match``
     - RW
     - 0x0
     - Opcode the trigger compares under opc_mask (sources 0 to 4).
   * - 23:16
     - ``opc_mask``
     - RW
     - 0x0
     - Opcode bits the trigger compares.

TRACE_TRIG_QPN_MATCH (0x00001030)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 23:0
     - ``qpn``
     - RW
     - 0x0
     - QPN the trigger compares under TRACE_TRIG_QPN_MASK.

TRACE_TRIG_QPN_MASK (0x00001034)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 23:0
     - ``mask``
     - RW
     - 0x0
     - QPN bits the trigger compares (0: any QP).

TRACE_DEPTH (0x00001038)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 16:0
     - ``depth``
     - RO
     - hardware
     - Records in the trace buffer: 4,096 at enclosure-100g, 256 at boot-25g.

TRACE_RD_IDX (0x0000103C)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``index``
     - RW
     - 0x0
     - Record that TRACE_RD_DATA reads, modulo the trace depth.

TRACE_RD_DATA[4] (0x00001040 + 0x4 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word n (bits 32n+31:32n) of the record at TRACE_RD_IDX. Reads have no side effect.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``data``
     - RO
     - hardware
     - Record word.

DB[16384].SQ_DB (0x04000000 + 0x1000 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SQ producer index, in 64-byte segments, modulo 2^16. Written into the QP context (word 11, sq_pi) through the context cache, then pushed to the scheduler's doorbell FIFO once the context write is accepted; the write response waits while the FIFO is full or the context write is pending.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``pi``
     - WO
     - 0x0
     - SQ producer index.

DB[16384].RQ_DB (0x04000008 + 0x1000 * n)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

RQ producer index, in 64-byte segments, modulo 2^16. Written into the QP context (word 11) through the context cache.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``pi``
     - WO
     - 0x0
     - RQ producer index.
