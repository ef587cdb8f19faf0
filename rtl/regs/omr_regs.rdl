// omr_regs.rdl: the AXI4-Lite register map of Omaha-RNIC, the one machine-readable source of the
// register map. The register RTL (rtl/regs/) is hand-written and checked against this source by a
// test; the C header sw/omr_regs.h and the reference doc/registers.rst are generated from it by
// sw/gen_regs.py (which runs the PeakRDL C-header exporter and prints the reStructuredText
// tables through systemrdl-compiler).
//
// Parameter NUM_QP sizes the doorbell page array: 16384 in enclosure-100g, 64 in boot-25g. The
// committed header and reference use the enclosure-100g value.

addrmap omr_regs #(longint unsigned NUM_QP = 16384) {
    name = "Omaha-RNIC registers";
    desc = "AXI4-Lite subordinate, 32-bit data, 32-bit byte address. Every register is 32 bits
wide and must be accessed with 32-bit aligned accesses. Registers occupy 0x0000_0000 to
0x0000_0FFF; the doorbell pages occupy 0x0400_0000 + QPN * 0x1000 for QPN below the
configuration's QP count.

Unmapped addresses (anything not listed here, including the doorbell pages of QPNs at or
above the QP count and the page offsets other than 0x0 and 0x8) answer SLVERR on reads and on
writes; a read of an unmapped address returns 0 and a write to one has no effect. Writes to
read-only registers and fields are ignored and answer OKAY. Reads of write-only registers
return 0. AWPROT and ARPROT are ignored.

Byte strobes: a write with some WSTRB bits clear updates only the enabled bytes of a storage
register; to a doorbell or command register (SQ_DB, RQ_DB, QP_CMD, CQ_CMD, CQ_CI_DB,
AEQ_CTRL, CNT_CTRL, SCHED_CTRL.step, TRACE_CTRL.start, stop and force_trig and the write-1-to-clear registers IRQ_STATUS and CQ_ERR)
it acts on the whole written word as if every strobe were set. A write with no strobe set has no effect and answers OKAY.

Write responses are held, never dropped: a doorbell write whose doorbell cannot be accepted
(doorbell FIFO of the scheduler full, context port busy) keeps its write response back until
it is accepted; a write to the QP setup registers while QP_CMD.busy is set, or to the CQ setup
registers while CQ_CMD.busy is set, is held until the command completes.

The trace buffer's registers (TRACE_*, the Trace buffer document) occupy 0x0000_1000 to
0x0000_104C; the rest of its page, 0x0000_1050 to 0x0000_1FFF, is unmapped. Reserved for later
work, and unmapped (SLVERR) until it is built: 0x0000_2000 to 0x0000_2FFF, debug window for
descriptor cells, timer-wheel slots and key entries. The QP context staging window (QP_CTX_DATA with QP_CMD.op = read) is the debug
window for context lines and is built.

Configuration outputs of the register file (plain core_clk levels, changed only while the
function is idle): CTRL.enable cfg_enable; SRC_MAC cfg_src_mac; SRC_IP cfg_src_ip; UDP_PORT
cfg_udp_port; CTX_BASE cfg_ctx_base; SCHED_QUANTUM[c] cfg_sched_quantum[16c+15:16c];
SCHED_CTRL.freeze cfg_sched_freeze; SCHED_CTRL.step cfg_sched_step (one-cycle pulse);
DESC_REFILL cfg_desc_refill_thresh; RATE_TICK cfg_rate_tick; ACK_REQ_INTERVAL
cfg_ack_req_interval; ACK_COALESCE cfg_ack_coalesce_count and cfg_ack_coalesce_timer;
SEND_WINDOW cfg_psn_window and cfg_seg_limit; RETX_TICK cfg_retx_tick;
IRQ_MOD[v] cfg_irq_mod_count[8v+7:8v] and cfg_irq_mod_timer[16v+15:16v]; IRQ_MOD_TICK
cfg_irq_mod_tick; IRQ_ENABLE cfg_irq_enable; IRQ_STATUS writes cfg_irq_clear, AEQ_CTRL cfg_aeq_pop and cfg_aeq_clear_lost,
CQ_ERR writes cfg_cq_err_clear (one-cycle pulses).

Counter events: every unit drives an 8-bit slice of the 128-entry event vector (the RX parser
16 bits); CNT_SEL selects an index. Slices: 0 doorbell scheduler, 8 descriptor cache,
16 segmenter, 24 context cache, 32 DMA engine, 40 TX frame builder, 48 RX parser (48 + drop
reason for each drop), 64 responder, 72 requester ACK handling, 80 completion unit,
88 register file, 96 RX parser second slice (4 bits: DISABLED and REFUSED drops), 100 responder
second slice (4 bits: refusals by NAK, Send packets past the receive buffer, queued work of a
QP's earlier life ended), 104 retransmit
timer wheel (4 bits), 108 read-request table (4 bits), 112 Read response placement (8 bits), 120
to 127 unassigned (never pulse). The meaning of each bit is listed in the unit's
microarchitecture document.";

    default regwidth = 32;
    default accesswidth = 32;
    default sw = rw;
    default hw = r;

    // ---------------------------------------------------------------------------------------------
    // Identification and global control
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "Identification";
        desc = "Fixed identification value 0x4F4D5243, ASCII 'OMRC'.";
        field {
            sw = r;
            hw = na;
            desc = "Identification value.";
        } id[31:0] = 0x4F4D5243;
    } ID @ 0x000;

    reg {
        name = "Version";
        desc = "Version of the block and of this register map.";
        field {
            sw = r;
            hw = na;
            desc = "Minor version.";
        } minor[15:0] = 0x0000;
        field {
            sw = r;
            hw = na;
            desc = "Major version.";
        } major[31:16] = 0x0001;
    } VERSION @ 0x004;

    reg {
        name = "Configuration";
        desc = "Sizes of the built configuration (constants of the hardware).";
        field {
            sw = r;
            hw = w;
            desc = "log2 of the number of QPs (14 in enclosure-100g, 6 in boot-25g).";
        } qpn_w[4:0];
        field {
            sw = r;
            hw = w;
            desc = "log2 of the number of CQs (10 in enclosure-100g, 4 in boot-25g).";
        } cqn_w[12:8];
        field {
            sw = r;
            hw = w;
            desc = "Configuration: 0 enclosure-100g, 1 boot-25g.";
        } config[16:16];
    } CONFIG @ 0x008;

    reg {
        name = "Global control";
        field {
            desc = "Block enable. 0: the scheduler hands out no QP and the RX parser drops every
frame with drop reason DISABLED, counted and recorded as every drop is (Transport, Checks on
receive). Set it after STATUS.init_done reads 1 and the
configuration registers are written.";
        } enable[0:0] = 0;
    } CTRL @ 0x010;

    reg {
        name = "Global status";
        field {
            sw = r;
            hw = w;
            desc = "1 when every unit has finished clearing its RAM-held state after reset
(AND of unit_init_done). Write no register other than ID, VERSION and CONFIG before it reads 1.";
        } init_done[0:0];
        field {
            sw = r;
            hw = w;
            desc = "Copy of QP_CMD.busy.";
        } qp_cmd_busy[1:1];
        field {
            sw = r;
            hw = w;
            desc = "Copy of CQ_CMD.busy.";
        } cq_cmd_busy[2:2];
        field {
            sw = r;
            hw = w;
            desc = "Initialization done, one bit per unit with RAM-held state (bit order as
wired at the top level; unused bits read 1).";
        } unit_init_done[15:8];
    } STATUS @ 0x014;

    reg {
        name = "Scratch";
        desc = "Software-owned state (for example a driver generation count); no hardware effect.";
        field {
            desc = "Scratch value.";
        } value[31:0] = 0;
    } SCRATCH @ 0x018;

    // ---------------------------------------------------------------------------------------------
    // Network identity and context memory
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "Source MAC, low";
        field {
            desc = "Source MAC address bits 31:0 (the last four bytes on the wire). Change only
while CTRL.enable is 0.";
        } mac[31:0] = 0;
    } SRC_MAC_LO @ 0x020;

    reg {
        name = "Source MAC, high";
        field {
            desc = "Source MAC address bits 47:32 (the first two bytes on the wire).";
        } mac[15:0] = 0;
    } SRC_MAC_HI @ 0x024;

    reg {
        name = "Source IP";
        field {
            desc = "Source IPv4 address of transmitted frames; received frames must carry it as
their destination address (drop reason IP_HDR otherwise). Change only while CTRL.enable is 0.";
        } ip[31:0] = 0;
    } SRC_IP @ 0x028;

    reg {
        name = "UDP port";
        field {
            desc = "UDP destination port of the protocol, transmitted and checked on receive.";
        } port[15:0] = 0x4D52;
    } UDP_PORT @ 0x02C;

    reg {
        name = "QP context base, low";
        field {
            desc = "DRAM base of the QP contexts (128 bytes per QP, in QPN order), bits 31:7; the
base is 128-byte aligned and bits 6:0 read 0. Change only before the first QP is created.";
        } base[31:7] = 0;
    } CTX_BASE_LO @ 0x030;

    reg {
        name = "QP context base, high";
        field {
            desc = "QP context base bits 47:32.";
        } base[15:0] = 0;
    } CTX_BASE_HI @ 0x034;

    // ---------------------------------------------------------------------------------------------
    // Scheduler, descriptor cache, segmenter and responder configuration
    // ---------------------------------------------------------------------------------------------
    reg sched_quantum_t {
        name = "Scheduler quantum";
        desc = "Deficit round-robin quantum of service class n (register n), in packets. A
quantum of 0 is legal (the class is then served only after other classes have spent theirs).";
        field {
            desc = "Quantum in packets.";
        } quantum[15:0] = 16;
    };
    sched_quantum_t SCHED_QUANTUM[4] @ 0x040 += 4;

    reg {
        name = "Scheduler control";
        field {
            desc = "1: the scheduler hands out no QP except on a step.";
        } freeze[0:0] = 0;
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1 while frozen: hand out exactly one QP. Reads 0.";
        } step[1:1] = 0;
    } SCHED_CTRL @ 0x050;

    reg {
        name = "Descriptor refill threshold";
        field {
            desc = "The descriptor cache refills a cell when fewer than this many valid segments
remain ahead of the request index and the SQ holds more.";
        } thresh[3:0] = 4;
    } DESC_REFILL @ 0x054;

    reg {
        name = "Rate limiter tick";
        field {
            desc = "core_clk cycles per rate-limiter tick; 0 means 256.";
        } tick[15:0] = 0;
    } RATE_TICK @ 0x058;

    reg {
        name = "ACK request interval";
        field {
            desc = "The requester sets the ack-request bit on every Nth packet as well as on the
last packet of each message; 0: on last packets only.";
        } interval[7:0] = 0;
    } ACK_REQ_INTERVAL @ 0x05C;

    reg {
        name = "ACK coalescing";
        field {
            desc = "The responder sends an ACK after this many unacknowledged packets; 0 means 1.";
        } count[7:0] = 16;
        field {
            desc = "The responder sends an ACK this many core_clk cycles after the first
unacknowledged packet; 0: off.";
        } timer[31:16] = 512;
    } ACK_COALESCE @ 0x060;

    reg {
        name = "Send window";
        desc = "Requester send window, applied by the segmenter to every QP before each packet
and each WQE (Architecture, Send window). A QP that reaches either limit ends its turn and is
parked until an ACK moves its window. Change only while the requester is idle. Set
ACK_REQ_INTERVAL, or the peer's ACK_COALESCE timer, whenever psn_window is not above the peer's
ACK_COALESCE count: otherwise a message longer than the window waits at each window edge for a
retransmit timeout.";
        field {
            desc = "The segmenter sends a packet only while next_psn - una_psn (mod 2^24) is
below this many PSNs; 0: no PSN window.";
        } psn_window[15:0] = 256;
        field {
            desc = "The segmenter loads a WQE only while sq_next - sq_done (mod 2^16) is below
this many SQ segments; 0: no limit.";
        } seg_limit[31:16] = 128;
    } SEND_WINDOW @ 0x064;

    reg {
        name = "Retransmit timer tick";
        desc = "Tick of the retransmit timer wheel (Retransmit timer wheel, Codes): timeout code c
(1 to 31) of a QP is 2^(c-1) ticks, an RNR wait 2^(2 + code/4) ticks. The reset value is the
block's RETX_TICK parameter (1,024 cycles, 2.56 us at 400 MHz). A change takes effect within
the tick running; timers already running keep their tick counts.";
        field {
            desc = "core_clk cycles per wheel tick; 0 stops the wheel (no check, no timeout).
Values 1 to 3 are below the wheel's shortest tick of 4 cycles: the wheel then falls behind and
loses ticks, so timeouts come late.";
        } tick[15:0] = 1024;
    } RETX_TICK @ 0x068;

    // ---------------------------------------------------------------------------------------------
    // QP setup and context debug window
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "QP command";
        desc = "Writing this register starts a command on the QP context of qpn through the
context cache. op 0 (write): the words of QP_CTX_DATA selected by QP_CTX_MASK are written into
the context line (a masked write, posted to the context cache); if mask bit 0 is set, a QP
notice follows (the Architecture document, QP notice): the scheduler receives the QP's service
class (word 0 bits 9:8), and the reset or init state (word 0 bits 2:0) ends the work of the
QP's earlier life that every unit holds (the read-request table's Reads at every state other
than ready-to-send). op 1 (read): the whole
context line is read into QP_CTX_DATA (this is the debug window for context lines; it reads
the current line under traffic). busy is set by the write and clears when the write has been
accepted by the context cache, the scheduler and the retransmit timer wheel, or when the read data is in QP_CTX_DATA.
Writes to QP_CMD, QP_CTX_MASK and QP_CTX_DATA while busy are held until it clears. A qpn at or
above the QP count is ignored (the command completes with no effect).";
        field {
            swmod = true;
            desc = "QP number.";
        } qpn[15:0] = 0;
        field {
            swmod = true;
            desc = "0 write, 1 read.";
        } op[16:16] = 0;
        field {
            sw = r;
            hw = w;
            desc = "1 while the command is in progress.";
        } busy[31:31];
    } QP_CMD @ 0x100;

    reg {
        name = "QP context write mask";
        field {
            desc = "Bit w selects 64-bit context word w (QP_CTX_DATA words 2w and 2w+1) for a write
command.";
        } mask[15:0] = 0xFFFF;
    } QP_CTX_MASK @ 0x104;

    reg qp_ctx_data_t {
        name = "QP context staging window";
        desc = "128-byte staging window for one QP context line. Register k holds bits
[32k+31:32k] of the 1024-bit line (little-endian: context word w is registers 2w and 2w+1).";
        field {
            desc = "Context line bits [32k+31:32k].";
        } data[31:0] = 0;
    };
    qp_ctx_data_t QP_CTX_DATA[32] @ 0x180 += 4;

    // ---------------------------------------------------------------------------------------------
    // CQ setup
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "CQ base, low";
        field {
            desc = "Base of the CQ ring for CQ_CMD create, bits 31:5 (32-byte aligned; bits 4:0
read 0).";
        } base[31:5] = 0;
    } CQ_BASE_LO @ 0x200;

    reg {
        name = "CQ base, high";
        field {
            desc = "Base of the CQ ring, bits 47:32.";
        } base[15:0] = 0;
    } CQ_BASE_HI @ 0x204;

    reg {
        name = "CQ size";
        field {
            desc = "log2 of the number of 32-byte CQEs in the ring, 0 to 15, for CQ_CMD create.";
        } log_size[3:0] = 0;
    } CQ_LOG_SIZE @ 0x208;

    reg {
        name = "CQ interrupt vector";
        field {
            desc = "Interrupt vector of the CQ, for CQ_CMD create.";
        } vector[2:0] = 0;
        field {
            desc = "1: the CQ's CQEs count towards its vector's interrupt moderation; 0: the CQ is
polled and raises no interrupt.";
        } irq_en[8:8] = 1;
    } CQ_VECTOR @ 0x20C;

    reg {
        name = "CQ command";
        desc = "Writing this register starts a command on CQ cqn in the completion unit. op 0
(create): the CQ takes CQ_BASE, CQ_LOG_SIZE and CQ_VECTOR, its producer and consumer indices
are set to 0 and its overflow flag is cleared; it is enabled. op 1 (read): CQ_PI and CQ_STATE
receive the CQ's state. op 2 (destroy): the CQ is disabled; CQEs for it are dropped and
reported. busy is set by the write and clears when the completion unit has taken the command
(create, destroy) or returned the state (read). Writes to the CQ setup registers while busy are
held until it clears. A cqn at or above the CQ count is ignored (a read returns zeros).";
        field {
            swmod = true;
            desc = "CQ number.";
        } cqn[15:0] = 0;
        field {
            swmod = true;
            desc = "0 create, 1 read, 2 destroy, 3 reserved (no effect).";
        } op[17:16] = 0;
        field {
            sw = r;
            hw = w;
            desc = "1 while the command is in progress.";
        } busy[31:31];
    } CQ_CMD @ 0x210;

    reg {
        name = "CQ consumer index doorbell";
        desc = "Firmware writes the consumer index of CQ cqn after it has consumed CQEs. The
index counts CQEs modulo 2^16 (the ring slot is ci mod 2^log_size). The CQ is full when the
producer index is 2^log_size ahead of the consumer index; a CQE for a full CQ is dropped,
sets the CQ's overflow flag and is reported (CQ_ERR, asynchronous event queue).";
        field {
            sw = w;
            desc = "Consumer index.";
        } ci[15:0] = 0;
        field {
            sw = w;
            desc = "CQ number.";
        } cqn[31:16] = 0;
    } CQ_CI_DB @ 0x214;

    reg {
        name = "CQ indices";
        desc = "Result of the last CQ_CMD read.";
        field {
            sw = r;
            hw = w;
            desc = "Producer index (CQEs written, modulo 2^16).";
        } pi[15:0];
        field {
            sw = r;
            hw = w;
            desc = "Consumer index (as last written by firmware).";
        } ci[31:16];
    } CQ_PI @ 0x218;

    reg {
        name = "CQ state";
        desc = "Result of the last CQ_CMD read.";
        field {
            sw = r;
            hw = w;
            desc = "1: the CQ is enabled.";
        } enabled[0:0];
        field {
            sw = r;
            hw = w;
            desc = "1: a CQE was dropped because the CQ was full (cleared by create).";
        } overflow[1:1];
        field {
            sw = r;
            hw = w;
            desc = "Interrupt enable of the CQ.";
        } irq_en[2:2];
        field {
            sw = r;
            hw = w;
            desc = "log2 of the ring size.";
        } log_size[11:8];
        field {
            sw = r;
            hw = w;
            desc = "Interrupt vector.";
        } vector[18:16];
    } CQ_STATE @ 0x21C;

    reg {
        name = "CQ error status";
        field {
            sw = rw;
            onwrite = woclr;
            hw = w;
            hwset = true;
            desc = "A CQE was dropped because its CQ was full. Write 1 to clear.";
        } overflow[0:0] = 0;
        field {
            sw = rw;
            onwrite = woclr;
            hw = w;
            hwset = true;
            desc = "A CQE was dropped because its CQ number was out of range or the CQ was not
enabled. Write 1 to clear.";
        } invalid[1:1] = 0;
        field {
            sw = rw;
            onwrite = woclr;
            hw = w;
            hwset = true;
            desc = "A CQE write got an AXI error response. Write 1 to clear.";
        } write_err[2:2] = 0;
        field {
            sw = r;
            hw = w;
            desc = "CQ number of the most recent of these errors.";
        } cqn[31:16] = 0;
    } CQ_ERR @ 0x220;

    // ---------------------------------------------------------------------------------------------
    // Interrupts
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "Interrupt status";
        desc = "Bit v is set when vector v's moderation fires (see IRQ_MOD). irq[v] is high while
status bit v and IRQ_ENABLE bit v are both set. A CQE counts towards its vector when its write
response has arrived, so the CQE is in memory before the interrupt.";
        field {
            sw = rw;
            onwrite = woclr;
            hw = w;
            hwset = true;
            desc = "Pending interrupt per vector. Write 1 to clear.";
        } status[7:0] = 0;
    } IRQ_STATUS @ 0x300;

    reg {
        name = "Interrupt enable";
        field {
            desc = "Enable of the irq output per vector.";
        } enable[7:0] = 0;
    } IRQ_ENABLE @ 0x304;

    reg {
        name = "Interrupt moderation time base";
        desc = "Unit of the moderation timers (IRQ_MOD.timer) of every vector: one timer unit is
tick core_clk cycles. A vector's timer counts units from its first pending CQE, the first unit
ending at the next boundary of the shared time base, so the interrupt comes between
(timer - 1) * tick + 1 and timer * tick cycles after that CQE. At 400 MHz, tick 400 makes the
unit 1 us and the longest hold 65.5 ms; tick 65535 gives up to 10.7 s.";
        field {
            desc = "core_clk cycles per moderation timer unit; 0 and 1 mean one cycle.";
        } tick[15:0] = 1;
    } IRQ_MOD_TICK @ 0x308;

    reg irq_mod_t {
        name = "Interrupt moderation";
        desc = "Moderation of vector n (register n): IRQ_STATUS bit n is set when count CQEs of
the vector's CQs have been written since it last fired, or timer units of IRQ_MOD_TICK after
the first such CQE, whichever comes first.";
        field {
            desc = "CQEs per interrupt; 0 means 1.";
        } count[7:0] = 1;
        field {
            desc = "Time from the first pending CQE to the interrupt, in units of IRQ_MOD_TICK;
0: no timer.";
        } timer[31:16] = 0;
    };
    irq_mod_t IRQ_MOD[8] @ 0x320 += 4;

    // ---------------------------------------------------------------------------------------------
    // Asynchronous error event queue and RX drop status
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "Asynchronous event, head";
        desc = "The oldest entry of the 16-entry on-chip asynchronous error event queue (used
while AEQ_CFG.enable is 0), 0 when the queue is empty. Codes: 1 CQ overflow (id = CQN; reported
once until the CQ is created again), 2 CQE for an invalid or disabled CQ (id = CQN), 3 CQE write
error response (id = CQN), 4 QP moved to the error state (id[15:0] = QPN, id[23:16] = the CQE
status code of the cause).";
        field {
            sw = r;
            hw = w;
            desc = "QPN or CQN the event is about.";
        } id[23:0];
        field {
            sw = r;
            hw = w;
            desc = "Event code; 0 when the queue is empty.";
        } code[31:24];
    } AEQ_DATA @ 0x400;

    reg {
        name = "Asynchronous event queue status";
        field {
            sw = r;
            hw = w;
            desc = "Entries in the queue.";
        } count[5:0];
        field {
            sw = r;
            hw = w;
            desc = "1: an event was lost because the queue was full (cleared by AEQ_CTRL).";
        } lost[8:8];
    } AEQ_STATUS @ 0x404;

    reg {
        name = "Asynchronous event queue control";
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1: remove the head entry.";
        } pop[0:0] = 0;
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1: clear AEQ_STATUS.lost, AEQ_PI.overflow and AEQ_PI.write_err.";
        } clear_lost[1:1] = 0;
    } AEQ_CTRL @ 0x408;

    // ----- Asynchronous event queue ring in DRAM (completion unit) -----
    reg {
        name = "Event queue ring base, low";
        desc = "Bits 31:5 of the DRAM address of the asynchronous event queue ring; the base
must be aligned to the ring size (32 bytes times 2^AEQ_CFG.log_size).";
        field {
            desc = "Base address bits 31:5.";
        } base[31:5] = 0;
    } AEQ_BASE_LO @ 0x420;

    reg {
        name = "Event queue ring base, high";
        field {
            desc = "Base address bits 47:32.";
        } base[15:0] = 0;
    } AEQ_BASE_HI @ 0x424;

    reg {
        name = "Event queue ring configuration";
        desc = "Any write also sets the ring's producer index (AEQ_PI.pi) to 0: set AEQ_BASE_*
and AEQ_CI = 0 first, then AEQ_CFG. With enable 1 every asynchronous event is written as a
32-byte entry (Data structures, asynchronous event queue entry) into the ring instead of the
on-chip queue; an event finding the ring full is not written and sets AEQ_PI.overflow.";
        field {
            desc = "1: events go to the ring in DRAM; 0: to the on-chip queue (AEQ_DATA).";
        } enable[0:0] = 0;
        field {
            desc = "Interrupt vector raised (through its moderation) when an entry's write has
completed.";
        } vector[6:4] = 0;
        field {
            desc = "Log2 of the ring's entry count (0 to 15).";
        } log_size[11:8] = 0;
    } AEQ_CFG @ 0x428;

    reg {
        name = "Event queue ring consumer index";
        field {
            desc = "Entries consumed by firmware, modulo 2^16.";
        } ci[15:0] = 0;
    } AEQ_CI @ 0x42C;

    reg {
        name = "Event queue ring producer index and status";
        field {
            sw = r;
            hw = w;
            desc = "Entries written into the ring since AEQ_CFG was written, modulo 2^16.";
        } pi[15:0];
        field {
            sw = r;
            hw = w;
            desc = "1: an event found the ring full and was not written (cleared by
AEQ_CTRL.clear_lost).";
        } overflow[16:16];
        field {
            sw = r;
            hw = w;
            desc = "1: an entry write got an error response (cleared by AEQ_CTRL.clear_lost).";
        } write_err[17:17];
    } AEQ_PI @ 0x430;
    // ----- end of the event queue ring block -----

    reg {
        name = "Last RX drop";
        desc = "Record of the most recent dropped RX frame, kept by the RX parser, including the
QP-state drops that the responder and the requester ACK handling report to it (zero after
reset).";
        field {
            sw = r;
            hw = w;
            desc = "Drop reason (OMR_DROP_* codes: 1 MAC error, 2 EtherType, 3 IPv4 header,
4 IPv4 checksum, 5 length, 6 UDP port, 7 UDP checksum, 8 CRC-32, 9 opcode, 10 QPN range,
11 QP state, 12 buffer full, 13 too long, 14 received while disabled, 15 request refused by
the responder); 0 when nothing was dropped.";
        } reason[3:0];
        field {
            sw = r;
            hw = w;
            desc = "Destination QPN of the frame (0 when dropped before the transport header).";
        } qpn[31:8];
    } RX_DROP_LAST @ 0x410;

    reg {
        name = "RX drop total";
        field {
            sw = r;
            hw = w;
            desc = "Dropped RX frames since reset, all reasons including QP state, modulo 2^32
(counted by the RX parser).";
        } total[31:0];
    } RX_DROP_TOTAL @ 0x414;

    // ---------------------------------------------------------------------------------------------
    // Event counters
    // ---------------------------------------------------------------------------------------------
    reg cnt_sel_t {
        name = "Counter select";
        desc = "Counter n (register n) counts the pulses of event index event (0 to 127).";
        field {
            desc = "Event index.";
        } event[6:0] = 0;
    };
    cnt_sel_t CNT_SEL[64] @ 0x800 += 4;

    reg {
        name = "Counter control";
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1: in one cycle, copy all 64 counters (including an event counted in
that cycle) into their shadows and clear them; no event is lost or counted twice.";
        } snapshot[0:0] = 0;
    } CNT_CTRL @ 0x900;

    regfile cnt_shadow_t {
        name = "Counter shadow";
        desc = "48-bit value of counter n at the last CNT_CTRL.snapshot.";
        reg {
            name = "Counter shadow, low";
            field {
                sw = r;
                hw = w;
                desc = "Bits 31:0.";
            } value[31:0] = 0;
        } LO @ 0x0;
        reg {
            name = "Counter shadow, high";
            field {
                sw = r;
                hw = w;
                desc = "Bits 47:32.";
            } value[15:0] = 0;
        } HI @ 0x4;
    };
    cnt_shadow_t CNT_SHADOW[64] @ 0xA00 += 8;

    // ---------------------------------------------------------------------------------------------
    // Trace buffer (the Trace buffer document: sources, record format, filter, trigger, states)
    // ---------------------------------------------------------------------------------------------
    reg {
        name = "Trace control";
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1: start a capture (state PRE; write index, TRACE_COUNT, TRACE_LOST,
the timestamp and the triggered and wrapped flags set to 0). Reads 0.";
        } start[0:0] = 0;
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1 (with start 0): stop the capture (state IDLE). Reads 0.";
        } stop[1:1] = 0;
        field {
            sw = w;
            singlepulse = true;
            desc = "Write 1 in state PRE: the next record written is the trigger record. Reads 0.";
        } force_trig[2:2] = 0;
        field {
            desc = "Source enables, bit s for source s (0 TX request header, 1 TX read response,
2 TX ACK or NAK, 3 RX request header, 4 RX response header, 5 scheduler hand-out, 6 context
cache miss).";
        } src_en[14:8] = 0;
    } TRACE_CTRL @ 0x1000;

    reg {
        name = "Trace status";
        field {
            sw = r;
            hw = w;
            desc = "State: 0 IDLE, 1 PRE (capturing, before the trigger), 2 POST (capturing after
the trigger), 3 DONE. 0 after reset.";
        } state[1:0];
        field {
            sw = r;
            hw = w;
            desc = "1: the trigger record was written (TRACE_TRIG_IDX is valid).";
        } triggered[2:2];
        field {
            sw = r;
            hw = w;
            desc = "1: the write index wrapped since the start (the oldest record is at
TRACE_WR_PTR).";
        } wrapped[3:3];
    } TRACE_STATUS @ 0x1004;

    reg {
        name = "Trace write index";
        field {
            sw = r;
            hw = w;
            desc = "Index of the next record to be written, modulo the trace depth.";
        } index[15:0];
    } TRACE_WR_PTR @ 0x1008;

    reg {
        name = "Trace trigger index";
        field {
            sw = r;
            hw = w;
            desc = "Index of the trigger record (valid while TRACE_STATUS.triggered is 1).";
        } index[15:0];
    } TRACE_TRIG_IDX @ 0x100C;

    reg {
        name = "Trace record count";
        field {
            sw = r;
            hw = w;
            desc = "Records written since the start, saturating at 2^32 - 1.";
        } count[31:0];
    } TRACE_COUNT @ 0x1010;

    reg {
        name = "Trace lost records";
        field {
            sw = r;
            hw = w;
            desc = "Records that passed the filter but found their source's input register
still waiting for the write port, since the start, saturating at 2^32 - 1.";
        } count[31:0];
    } TRACE_LOST @ 0x1014;

    reg {
        name = "Trace pre-trigger depth";
        field {
            desc = "Records written after the start before a record may trigger.";
        } depth[15:0] = 0;
    } TRACE_PRE @ 0x1018;

    reg {
        name = "Trace post-trigger depth";
        field {
            desc = "Records written after the trigger record before the state becomes DONE.";
        } depth[15:0] = 0;
    } TRACE_POST @ 0x101C;

    reg {
        name = "Trace QPN filter value";
        field {
            desc = "QPN compared under TRACE_QPN_MASK.";
        } qpn[23:0] = 0;
    } TRACE_QPN_MATCH @ 0x1020;

    reg {
        name = "Trace QPN filter mask";
        field {
            desc = "QPN bits the filter compares (0: every QP passes).";
        } mask[23:0] = 0;
    } TRACE_QPN_MASK @ 0x1024;

    reg {
        name = "Trace opcode filter";
        desc = "Applies to sources 0 to 4 (the header records).";
        field {
            desc = "Opcode compared under mask.";
        } match[7:0] = 0;
        field {
            desc = "Opcode bits the filter compares (0: every opcode passes).";
        } mask[15:8] = 0;
    } TRACE_OPC_FILTER @ 0x1028;

    reg {
        name = "Trace trigger control";
        field {
            desc = "Sources whose records may trigger, bit s for source s (0: no trigger).";
        } src_mask[6:0] = 0;
        field {
            desc = "Opcode the trigger compares under opc_mask (sources 0 to 4).";
        } opc_match[15:8] = 0;
        field {
            desc = "Opcode bits the trigger compares.";
        } opc_mask[23:16] = 0;
    } TRACE_TRIG_CTRL @ 0x102C;

    reg {
        name = "Trace trigger QPN value";
        field {
            desc = "QPN the trigger compares under TRACE_TRIG_QPN_MASK.";
        } qpn[23:0] = 0;
    } TRACE_TRIG_QPN_MATCH @ 0x1030;

    reg {
        name = "Trace trigger QPN mask";
        field {
            desc = "QPN bits the trigger compares (0: any QP).";
        } mask[23:0] = 0;
    } TRACE_TRIG_QPN_MASK @ 0x1034;

    reg {
        name = "Trace depth";
        field {
            sw = r;
            hw = w;
            desc = "Records in the trace buffer: 4,096 at enclosure-100g, 256 at boot-25g.";
        } depth[16:0];
    } TRACE_DEPTH @ 0x1038;

    reg {
        name = "Trace read index";
        field {
            desc = "Record that TRACE_RD_DATA reads, modulo the trace depth.";
        } index[15:0] = 0;
    } TRACE_RD_IDX @ 0x103C;

    reg trace_rd_data_t {
        name = "Trace read data";
        desc = "Word n (bits 32n+31:32n) of the record at TRACE_RD_IDX. Reads have no side
effect.";
        field {
            sw = r;
            hw = w;
            desc = "Record word.";
        } data[31:0];
    };
    trace_rd_data_t TRACE_RD_DATA[4] @ 0x1040 += 4;

    // ---------------------------------------------------------------------------------------------
    // Doorbell pages
    // ---------------------------------------------------------------------------------------------
    regfile db_page_t {
        name = "Doorbell page";
        desc = "Doorbell page of QP n, 4 KB, at 0x0400_0000 + n * 0x1000, so that each QP's
doorbells can be mapped on their own.";
        reg {
            name = "SQ doorbell";
            desc = "SQ producer index, in 64-byte segments, modulo 2^16. Written into the QP
context (word 11, sq_pi) through the context cache, then pushed to the scheduler's doorbell
FIFO once the context write is accepted; the write response waits while the FIFO is full or
the context write is pending.";
            field {
                sw = w;
                desc = "SQ producer index.";
            } pi[15:0] = 0;
        } SQ_DB @ 0x0;
        reg {
            name = "RQ doorbell";
            desc = "RQ producer index, in 64-byte segments, modulo 2^16. Written into the QP
context (word 11) through the context cache.";
            field {
                sw = w;
                desc = "RQ producer index.";
            } pi[15:0] = 0;
        } RQ_DB @ 0x8;
    };
    db_page_t DB[NUM_QP] @ 0x04000000 += 0x1000;
};
