Register file
=============

The register file (``rtl/regs``, top module ``omr_regfile``) is the AXI4-Lite subordinate of the
block. It holds the register map of :doc:`../registers` (machine-readable source
``rtl/regs/omr_regs.rdl``), decodes the doorbell pages, runs the QP and CQ setup commands, drives
the ``cfg_*`` configuration inputs of every unit and keeps the 64 event counters. The RTL is
hand-written; a register-map test checks it against the SystemRDL source.

Structure
---------

::

                 AXI4-Lite
                     |
            +--------v---------+
            | omr_regfile_axil |  AW, W, AR holding registers; B, R registers
            +--+------------+--+
      write req|            |read req / read data
            +--v------------v--+
            |  address decode  |  omr_regfile: target = bank | QP | CQ | counters | SQ DB | RQ DB
            +--+---+---+---+---+
               |   |   |   +---------------------------+
   +-----------v+ +v---v---------+ +-----------------+ +v---------------+
   | _bank      | | _qp_cmd      | | _cq_cmd         | | omr_counters   |
   | global,    | | QP_CMD, mask,| | CQ setup,       | | 64 x 48 bit,   |
   | cfg_*, IRQ,| | staging 128 B| | cqcmd / cqrsp   | | select, shadow |
   | AEQ, drop  | | ctx port,    | +-----------------+ +----------------+
   +------------+ | qpcfg        |<-- RQ doorbell --+
                  +--------------+                  |
                                         +----------+------+
                                         | omr_regfile_db  |--> db stream (scheduler)
                                         +-----------------+

=========================== ======================================================================
Module                      Function
=========================== ======================================================================
``omr_regfile``             address decode, write routing and holds, read data select, events
``omr_regfile_axil``        AXI4-Lite front end: one write and one read at a time
``omr_regfile_bank``        global registers, ``cfg_*`` outputs, interrupt, event-queue and RX
                            drop registers
``omr_regfile_qp_cmd``      QP command engine, staging window, context client port, ``qpcfg``
``omr_regfile_cq_cmd``      CQ setup registers, ``cqcmd``/``cqrsp`` streams, ``CQ_ERR``
``omr_regfile_db``          doorbell decoder, ``db`` output register
``omr_counters``            64 counters of 48 bits in RAM with atomic snapshot-and-clear
=========================== ======================================================================

Address decode
--------------

Bits 31:12 zero select the register page; the offsets listed in :doc:`../registers` are mapped,
every other offset is unmapped. Bits 31:12 equal to 1 select the trace page: offsets 0x000 to
0x04C (the ``TRACE_*`` registers) go to the trace buffer (:doc:`trace`), which ``omr_top``
instantiates beside the register file: the access is passed through the ``m_trc_*`` port
(``wr_en``, offset, data, the byte mask of bits 23:0; ``rd_en``, offset) and the trace returns
its registered read data on ``s_trc_rd_data`` one cycle after ``rd_en``, like every target here;
trace writes are never held. The rest of the trace page is unmapped. Bits 31:26 equal to 1 select the doorbell region: the page is
``qpn = addr[25:12]``; it is mapped only for ``qpn < NUM_QP`` and page offsets 0x0 (SQ) and 0x8
(RQ). Address bits 1:0 are ignored (accesses are 32-bit). Unmapped accesses answer SLVERR, reads
return 0, writes have no effect. Writes to read-only registers are ignored with OKAY; reads of
write-only registers return 0 with OKAY.

Write path and backpressure
---------------------------

AW and W are taken into their own registers in any order (``awready``/``wready`` high while the
register is empty). When both are held and no write response is waiting, the write is presented
to the decode. It is performed in the cycle its target does not hold it; BVALID follows one
cycle later (two cycles after AW and W were accepted). A target holds a write by:

- SQ doorbell: the ``db`` output register still holds a doorbell the scheduler's FIFO has not
  taken (``m_db_ready`` low). The write and its response wait, so no doorbell is lost; the
  register refills in the cycle it empties.
- RQ doorbell and ``QP_CMD``: the context request register is occupied.
- ``QP_CMD``, ``QP_CTX_MASK``, ``QP_CTX_DATA``: a QP command is busy.
- ``CQ_BASE_*``, ``CQ_LOG_SIZE``, ``CQ_VECTOR``, ``CQ_CMD``: a CQ command is busy or the CQ command
  register is occupied; ``CQ_CI_DB``: the CQ command register is occupied.

A write with no strobe set is answered OKAY without effect and never held. Storage registers
apply the byte strobes; command, doorbell and write-1-to-clear registers act on the whole word.

Read path
---------

One read at a time. Every target registers its read data in the cycle of the request; the decode
selects the target one cycle later, and the front end registers it into RDATA. RVALID is three
cycles after AR is accepted. All reads are free of side effects (the event queue is popped by a
write to ``AEQ_CTRL``).

QP command engine
-----------------

One context request register serves QP commands and RQ doorbells, so their requests reach the
context cache in AXI4-Lite write order.

- Write command (``QP_CMD.op = 0``): one masked write of the staging window with
  ``QP_CTX_MASK``; when the mask includes word 0, one ``qpcfg`` transfer ``{qpn, class, state}``
  (class from staging bits 9:8, state from staging bits 2:0) follows the accepted write. ``busy`` clears after the last of them.
- Read command (``op = 1``): a read with tag 0; ``busy`` clears when the response has been copied
  into the staging window. The staging window is therefore the debug window for context lines
  (a read returns the current line, under traffic, through the context cache's normal ordering).
- RQ doorbell: a masked write of context word 11 with ``rq_pi`` at bits 719:704 and zeros in the
  rest of the word; word 11 has no other writer (data structures, QP context table).

Staging writes are held while a command is busy, so the request payload driven from the staging
window is stable until accepted. Only one read is ever outstanding, so the response tag is not
decoded. A command for ``qpn >= NUM_QP`` completes at once with no request.

CQ setup interface
------------------

The register file and the completion unit share two streams defined here (both core_clk,
valid/ready):

``cqcmd`` (register file to completion unit)
    ``op[2]`` (0 create, 1 read, 2 destroy, 3 set consumer index), ``cqn[CQN_W]``,
    ``base[48]``, ``log_size[4]``, ``vector[3]``, ``irq_en``, ``ci[16]``. Create, read and destroy
    come from ``CQ_CMD`` (payload captured from ``CQ_BASE``, ``CQ_LOG_SIZE``, ``CQ_VECTOR`` at the
    write); set consumer index comes from ``CQ_CI_DB``.
``cqrsp`` (completion unit to register file, the answer to a read)
    ``pi[16]``, ``ci[16]``, ``enabled``, ``overflow``, ``irq_en``, ``log_size[4]``, ``vector[3]``,
    copied into ``CQ_PI`` and ``CQ_STATE``. The register file is always ready.

A CQ command for ``cqn >= NUM_CQ`` is ignored (a read then shows zeros in ``CQ_PI`` and
``CQ_STATE``). ``CQ_CMD.busy`` clears when a create or destroy is accepted, or when the read
answer arrives.

Configuration and status
------------------------

Every ``cfg_*`` input of the units is a register output (the list and reset values are in
:doc:`../registers`); ``cfg_sched_step``, ``cfg_irq_clear``, ``cfg_aeq_pop``,
``cfg_aeq_clear_lost`` and ``cfg_cq_err_clear`` are one-cycle pulses one cycle after the write.
The interrupt status, the event queue and the CQ error status live in the completion unit; the
register file reads them through ``sts_*`` inputs. ``STATUS.init_done`` is the AND of
``sts_init_done[NUM_INIT-1:0]`` (one bit per unit with an init walk; unused bits tied to 1).

The RX drop record (``RX_DROP_LAST``, ``RX_DROP_TOTAL``) is kept by the RX parser and read here
through ``sts_last_drop_reason[4]``, ``sts_last_drop_qpn[24]`` and ``sts_drop_count[32]``.

Counters
--------

``omr_counters`` keeps the counters in RAM (one ``omr_ram_1r1w`` of 64 rows of 104 bits, two
``fakeregfile_64x64`` macros): row n holds counter n, its shadow and ``last``, the 8-bit event
total the counter took at its last visit. The two 48-bit halves of a row swap roles at each
snapshot (``bank_reg`` names the counting half).

- Counting: the 128-bit event vector is registered, and every event has an 8-bit running total in
  flops (one pulse per event and cycle at most). A counter counts the pulses of the one event its
  ``CNT_SEL`` names, so it takes at most one increment per cycle; several counters selecting the
  same event each count it. A sweep visits one row per cycle in order: it reads the row, and one
  cycle later writes count + (total[select] - last) and last = total[select]. A row is revisited
  no sooner than 64 cycles later, so the read-modify-write needs no forwarding. A sweep round
  takes 64 cycles plus one per shadow read (which takes the RAM read port) and one per snapshot;
  the AXI4-Lite front end performs at most one read in three cycles, so a round is at most 97
  cycles (85 seen in the private bench below), and an 8-bit total difference never wraps.
- ``CNT_SEL`` write: held (the write response waits) until the sweep visits that counter, at most
  one round; the visit counts the old event's pulses up to the write and takes the new event's
  total as the base, so the select changes in the cycle of the write as before.
- Snapshot: a write of 1 to ``CNT_CTRL.snapshot`` produces one pulse. In that cycle the 128
  totals are copied (``snap_tot``), the halves swap and every row is marked stale; the sweep then
  folds snap_tot[select] - last into each stale row's shadow half and restarts its counting half
  at 0 with last = snap_tot[select]. The boundary is the pulse cycle, as before, so the snapshot
  is atomic across all 64 counters and no event is lost or counted twice. While rows are stale
  (at most one round), a read of a stale row's shadow waits (the register file holds the read),
  and a further ``CNT_CTRL`` snapshot or ``CNT_SEL`` write waits. After reset every row is stale
  with a zero base, so counters and shadows read 0 after the first round.
- Shadows are read as 32-bit low and 16-bit high words. Flops: 128 totals and 128 copies of 8
  bits, 64 selects of 7 bits, 64 stale bits, the event register. Timing: the widest stage is the
  write stage (a 128:1 select of 8 bits, an 8-bit subtract and a 48-bit add after the RAM
  output).

Events
------

``evt[7:0]`` (registered single-cycle pulses, index 88 + bit):

=== =============================================================================================
Bit Counts
=== =============================================================================================
0   SQ doorbell written into the ``db`` output register
1   RQ doorbell loaded into the context request register
2   cycle with a decoded write held by its target (doorbell FIFO full, command busy)
3   QP write command started
4   QP read command started
5   SLVERR response (unmapped read or write)
6   counter snapshot
7   CQ command or CQ consumer-index doorbell loaded
=== =============================================================================================

Not built yet
-------------

The debug window for descriptor cells, timer-wheel slots and key entries (0x2000 to 0x2FFF) is
reserved and answers SLVERR. The per-QP
retransmit and NAK counts are in context word 15 and read through the QP read command.

Verification status
-------------------

Run: Verilator ``--lint-only -Wall`` and slang ``-Werror`` on ``omr_regfile`` with
``CONFIG=0`` and ``CONFIG=1``; Yosys ``read_slang`` elaboration with the latch and ``check``
assertions of ``make elab`` on both; a private smoke simulation (not part of ``dv/``) of reset
values, scratch byte strobes, unmapped SLVERR, doorbell backpressure, QP write/read commands,
the RQ doorbell, CQ create/read and a counter snapshot, with the bound checkers
``omr_regfile_chk`` and ``omr_counters_chk``. The unit and register-map tests of ``dv/`` are
written separately.

Counter bank in RAM (this round): a private bench of ``omr_counters`` alone (outside the repository,
200,000 cycles) drove random event pulses in dense (3 in 4 per event and cycle) and sparse phases,
``CNT_SEL`` writes with full and partial strobes, 800 to 1,350 snapshots, and shadow and select
reads at the AXI4-Lite front end's highest rate (one in three cycles) and below, honouring
``wr_hold`` and ``rd_hold``, with the bound checker ``omr_counters_chk`` (its own flop model of the
64 counters, written before this design) comparing every read: no mismatch; the longest sweep round
seen was 85 cycles. Four planted faults (select change not rebased, stale read not held, snapshot
term left out of a stale read, in the first version) were each caught by the checker. The top-level
runs program counters at bring-up and read them at their end, and the RX injection tests compare
counters with their own tallies: all 34 boot-25g runs pass or fail only as listed in the known
failures, and at enclosure-100g ``top/regs_check``, ``rx_*``, ``write_basic``, ``write_random``,
``write_reset_core_a``, ``cq_overflow`` and ``lat_ack`` pass. The select write's hold and the held
shadow read have no test in ``dv/`` of their own.
