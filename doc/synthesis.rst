Synthesis and timing
====================

The block is synthesized and timed with the stock OpenROAD flow scripts on the ASAP7 platform:
Yosys with the slang front end for synthesis, OpenSTA inside OpenROAD for timing. ``syn/`` holds
the flow's design configurations, the timing constraints and one report script; nothing else is
added to the flow.

Files
-----

=============================== ===============================================================
File                            Contents
=============================== ===============================================================
``syn/config.mk``               design configuration for boot-25g (``CONFIG=1``): sources from
                                ``rtl/omr.f``, the ``OMR_ASAP7_MACROS`` define, the RAM macros'
                                LEF and Liberty views, corners, floorplan settings
``syn/config_enclosure.mk``     the same for enclosure-100g (``CONFIG=0``)
``syn/constraints.sdc``         clocks, crossing bounds, port delays, loads and drive (both
                                configurations, every flow stage)
``syn/report_paths.tcl``        post-synthesis report: worst setup paths, worst slack per clock
                                and per unit, cells and area per unit, clock-domain crossings
``syn/check_crossings.tcl``     the crossing check both report scripts run
``syn/rules-boot-25g.json``     the layout sign-off limits ``make pnr`` checks
``syn/syn.mk``                  the make targets below
=============================== ===============================================================

How to run
----------

``FLOW_HOME`` names the flow scripts' ``flow/`` folder; the targets fail without it. From the
repository root, with ``syn/syn.mk`` included by the ``Makefile``:

``make synth``
    every unit of ``syn/units.txt`` alone (the modules ``omr_top`` instantiates, with the
    parameters it passes them), on boot-25g and then enclosure-100g, by ``syn/synth_units.sh``:
    the flow's synthesis with ``syn/unit_config.mk`` (the settings of ``syn/config.mk`` but the
    top module and its parameters) and one constraints file for every unit,
    ``syn/unit_constraints.sdc`` (``clk`` at 400 MHz, ``mac_clk`` at 312.5 MHz where the unit
    has one, the crossing bounds of ``syn/constraints.sdc``, and the unit port budgets under
    Constraints), then ``syn/report_unit.tcl``. It writes one table per configuration,
    ``$(SYN_BUILD)/units/units-<configuration>.txt``: unit, cells, flip-flops, macros, area,
    worst setup slack at the slow corner before placement (reset inputs left out, as they are
    unbuffered before placement) on ``core_clk`` and ``mac_clk`` for the paths with a register
    at one end at least, and for the unit's combinational input-to-output paths, and the number
    of failing endpoints of all of them. A unit with both clocks also gets the crossing check
    (``synth_unit_crossings.rpt``); the target fails when it fails. ``SYN_UNITS="ack seg"``
    limits the run to some units. The target fails when a
    unit's synthesis or report fails or a figure is missing; it reports negative slack but does
    not fail on it.

``make synth-top``
    enclosure-100g whole: the flow's synthesis, then ``syn/report_paths.tcl`` (the flow's own
    post-synthesis metrics step is not run: it times the same netlist again and needs more
    memory). Reports go to
    ``$(SYN_BUILD)/enclosure-100g/reports/asap7/omr_enclosure_100g/base/``: ``synth_stat.txt``
    (the flow's cell list and area), ``synth_worst_paths.rpt`` (the 10 worst setup paths in
    full), ``synth_worst_summary.rpt`` (the same, one line each with logic levels),
    ``synth_clocks.rpt`` (worst slack per clock, and the reset inputs), ``synth_worst_units.rpt``,
    ``synth_area_units.rpt`` and ``synth_crossings.rpt``. The target fails when a step fails,
    a report is missing or the crossing check fails; it reports other negative slack but does
    not fail on it (layout sign-off is ``make pnr``).

``make synth-boot``
    the same for boot-25g, under ``$(SYN_BUILD)/boot-25g``.

``make pnr``
    boot-25g, the smallest shipped configuration, through the whole flow (floorplan, placement,
    clock tree, routing, finish), then the flow's metrics against ``syn/rules-boot-25g.json``:
    no router DRC violation and no negative setup or hold slack at the WC and BC corners. The
    specification takes a design of more than
    40,000 cells through the flow unit by unit (one configuration and one SDC, a repeated unit
    once); that unit-by-unit flow is not built, so ``make pnr`` synthesizes boot-25g, counts its
    cells and fails when there are more than 40,000.

Variables: ``SYN_BUILD`` (build folder, default ``build/syn``), ``SYN_NUM_CORES`` (the flow's
``NUM_CORES``, default ``nproc``), ``SYN_FLOW_ARGS`` (further flow variables, for example
``ABC_AREA=1``). The flow keeps one working folder per configuration and reruns only the stages
whose inputs changed. One layout at a time: ASAP7 layout of 60,000 cells takes about 18 GB.

Flow settings
-------------

- Front end ``SYNTH_HDL_FRONTEND = slang`` reading ``rtl/omr.f`` with ``-D OMR_ASAP7_MACROS`` and
  ``-G CONFIG=<n>``; ``SYNTH_ARGS = -noabc`` (Yosys's generic synthesis runs without its own ABC
  pass; the flow maps to ASAP7 cells with its ABC step afterwards).
- Mapping module by module: ``SYNTH_HIERARCHICAL = 1`` keeps every module of at least
  ``SYNTH_MINIMUM_KEEP_SIZE = 10000`` gate equivalents as a level of hierarchy (the units and
  their larger submodules) and flattens the smaller ones into it, and ``ABC_AREA = 1`` selects
  the flow's area-oriented ABC script, which still maps against the ``core_clk`` delay target.
  Reason: one ABC run over the whole flattened design did not finish in 27 minutes with the
  flow's speed script on boot-25g (340,000 generic gates), and the area script on the flattened
  enclosure-100g (563,000 generic gates) grew past 9 GB. The cost: no logic optimization across
  a kept module boundary, and the area script's mapping is less delay-driven than the speed
  script's.
- Standard cells: ASAP7 RVT, mapped at the slow corner (``CORNER = WC``); timing reported at the
  slow corner (WC) and, in layout, also at the fast corner (BC) (``CORNERS = WC BC``). The RAM
  macros have one Liberty view, used at both corners. The platform's adder map is not used
  (``ADDER_MAP_FILE`` empty); the flow maps adders with its Kogge-Stone map.
- RAMs: the technology wrappers ``omr_ram_sp`` and ``omr_ram_1r1w`` (:doc:`units/common_cells`)
  build every array over 4,096 bits from the platform's fakeram (one port) and fakeregfile (one
  read, one write port) macros, choosing the macro of smallest tiled area with its placement
  halo; smaller arrays are standard-cell registers. The flow refuses an inferred array over
  4,096 bits, so a RAM written outside the wrappers stops synthesis. ``syn/config.mk`` lists the
  LEF and Liberty views of every macro the wrappers can choose (``ADDITIONAL_LEFS``,
  ``ADDITIONAL_LIBS``); the flow reads them as black boxes. The Verilog models under
  ``rtl/common/asap7`` are for simulation only and are not read by synthesis.
- Floorplan: ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60``, ``MACRO_PLACE_HALO = 2 2``.

Constraints
-----------

``syn/constraints.sdc``, in picoseconds:

- ``core_clk``, period 2,500 ps (400 MHz), and ``mac_clk``, period 3,200 ps (312.5 MHz), at their
  ports. ``core_clk`` comes first: the flow takes the synthesis delay target from the first
  clock.
- Clock-domain crossings: the only paths between the clocks are those of the TX and RX frame
  FIFOs (``omr_fifo_async``) and of the reset synchronizers (``omr_sync_reset``). Every
  Gray-code pointer bit and reset lands on the first stage of a flop synchronizer, and a FIFO
  entry register is read into the other domain's output register only after the write pointer
  covering it has passed the synchronizer (the RX parser's instance, with ``RAM_STORAGE`` 1,
  keeps its entries in ``omr_ram_2c`` macros whose write and read clock pins are each timed in
  their own clock, so it has no such path). These paths are bounded as the Common cells
  document requires (``omr_fifo_async``, "Constraints for integration"), clock latency not
  counted (``set_max_delay -ignore_clock_latency``, the datapath-only bound): every path
  between the clocks at most one destination clock period (3,200 ps into ``mac_clk``, 2,500 ps
  into ``core_clk``); every path into the first stage of a Gray-pointer synchronizer at most
  the shorter period, 2,500 ps, both ways. OpenSTA has no ``set_max_skew``: as each bit's delay
  lies between 0 and that bound, the skew between the bits of one pointer stays within one
  period of either clock. Hold is not checked between the clocks (``set_false_path -hold``): with
  no phase relation a hold check has no meaning, and a first synchronizer stage that goes
  metastable is resolved by the next. ``syn/check_crossings.tcl`` (run by both report scripts)
  classifies every setup path between the clocks and fails when one is neither a synchronizer
  input nor a FIFO output path, is timed without its bound, has a bound above the one stated
  or has negative slack, or when no crossing or no Gray-pointer path is found
  (``synth_crossings.rpt``, ``synth_unit_crossings.rpt``). A path from a reset input port is
  checked for its bound; its slack is written but not failed before placement (the reset nets
  are unbuffered, below), and the flow's setup checks after placement time it against the same
  bound.
- Port delays, drive and load, every port but the clocks (the port budget of the Integration
  document, "Timing budget at the ports"): maximum external delay 30 % of the port's clock
  period on every input and output (750 ps on ``core_clk`` ports, 960 ps on ``mac_clk`` ports),
  so the SoC side's 30 % and the block's 70 % add up to one period; minimum external delay 0 on
  inputs and -50 ps on outputs, for the hold checks; every input driven by an ASAP7 ``BUFx2``
  cell, every output loaded with 3 fF. The ``mac_clk`` ports are ``mac_rst``, ``s_axis_rx_*``
  and ``m_axis_tx_*``; every other port is ``core_clk``. Hold is checked only in layout
  (``make pnr``, fast corner, after the clock tree); the post-synthesis reports give setup only.

- Units alone (``syn/unit_constraints.sdc``, ``make synth``): the same clocks and crossing
  bounds. A path between two units runs from a register of one unit through its output and the
  next unit's input to a register of that unit in one period, so each unit gets half: every
  port between units has a maximum external delay of 50 % of its clock period (1,250 ps on
  ``core_clk``, 1,600 ps on ``mac_clk``), and the two halves add up to one period. A unit's
  combinational input-to-output path (a valid/ready chain) is left no time by these budgets: its
  slack is minus its own delay, and it is reported on its own (``through`` in the table); only a
  timing run of the assembled design gives such a chain its share of the period. The ports of
  the block itself, which keep their names in the units (``m_axi_*``, ``s_axil_*``,
  ``m_axis_tx_*``, ``s_axis_rx_*``, ``irq``, and ``rst`` and ``mac_rst``, that is ``core_rst``
  and ``mac_rst``), get the block's budget above (30 % outside). Minimum external delays: 0 on
  inputs, 0 on outputs between units (the next unit's input check covers its own hold), -50 ps
  on the block's outputs; drive and load as above.

Report-only setting: before placement ``core_rst`` and ``mac_rst`` each drive every reset
register of their domain through one unbuffered net (the flow builds their buffer trees at
placement), so ``syn/report_paths.tcl`` first writes the worst path from each reset input and
its fanout to ``synth_clocks.rpt``, then sets a false path from the two reset inputs for the
rest of that report. The SDC, and so every flow stage, times the reset inputs like any other
input.

Limits of the post-synthesis figures: no wire parasitics exist before placement (wire load
is not modelled), clocks are ideal, and synthesis leaves high-fanout nets unbuffered (their
delay is overstated, and the wire delay of long nets is not counted). The slacks are estimates;
layout timing is the sign-off.

Results
-------

Units alone, boot-25g, with the constraints above (``make synth``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/synth_units.sh 1`` (the boot-25g half of ``make synth``) with ``SYN_NUM_CORES=3`` on a
shared machine, every unit of ``syn/units.txt`` on this tree. The units ``regs`` to ``txb`` were
synthesized before the last change of ``syn/unit_constraints.sdc`` and ``syn/report_unit.tcl``
and timed again with the final files on the same netlists (the report step of the script alone;
synthesis reads the SDC only for the clock period, which did not change). Cells are the flow's
standard cells and macros after synthesis, flip-flops the ``DFF`` cells; slacks are the worst
setup slack at the slow corner before placement, reset inputs left out: ``core_clk`` and
``mac_clk`` over the paths with a register at one end at least, "through" over the unit's
combinational input-to-output paths ("-": none); "failing" counts the failing endpoints of all
of them; "crossings" the failures of the crossing check ("-": one clock only).

===== ======= ====== ====== ================= =========== ========== ========== ======= =========
Unit  Cells   Flops  Macros Area um\ :sup:`2` core_clk ps mac_clk ps through ps failing crossings
===== ======= ====== ====== ================= =========== ========== ========== ======= =========
regs  36,601  4,968  2      5,296             +124.5      -          -264.3     1       -
sched 20,188  3,197  0      2,678             +444.0      -          -361.6     3       -
seg   128,565 19,047 4      17,816            +35.0       -          -729.0     5       -
desc  38,896  7,356  12     6,543             +145.2      -          -451.5     6       -
ctx   83,702  15,174 92     19,286            -381.8      -          -563.5     86      -
dma   37,481  5,875  7      6,926             +264.9      -          -          0       -
txb   115,223 21,210 4      17,485            +476.7      +1,965.9   -407.2     2       0
rxp   37,875  5,887  30     12,082            +614.9      +1,709.1   -          0       0
resp  108,370 18,981 19     17,981            -48.3       -          -695.7     18      -
rdrsp 11,015  1,792  7      2,078             +521.6      -          -          0       -
ack   93,832  10,255 0      11,469            -1,044.2    -          -540.8     207     -
rdq   17,682  2,359  2      2,812             +414.8      -          -195.7     1       -
cmpl  45,953  8,767  0      6,597             +25.2       -          -722.4     49      -
key   28,202  4,191  14     4,893             +547.2      -          -          0       -
raw   14,770  1,414  0      1,918             +670.4      -          -          0       -
trace 8,336   1,229  4      2,210             +461.3      -          -          0       -
===== ======= ====== ====== ================= =========== ========== ========== ======= =========

- Register paths: 13 of the 16 units have no failing endpoint on them. Three miss: ``ack``
  (-1,044.2 ps, a register-to-register path from the input register ``u_in_reg`` through the job
  table ``u_jobs`` to the decision register ``u_decide.creq_w15_reg``: logic depth, no stage over
  101 ps), ``ctx`` (-381.8 ps, from the input ``m_ctx_rsp_ready[0]`` to the request arbiter's
  slot free list ``u_req_arb/u_free_list``) and ``resp`` (-48.3 ps, from the input
  ``m_qperr_ready`` to ``u_psn/m_lk_slot``): the last two are ready inputs that reach deep
  logic, which the 50 % input budget does not leave room for.
- Combinational input-to-output paths: 10 units have some (for example ``ctx``
  ``s_ctx_req_write[1]`` to ``s_ctx_req_ready[0]``, ``txb`` ``s_rsp_rd_data_valid`` to
  ``s_rd_data_ready``, ``seg`` ``cfg_psn_window[8]`` to ``evt[3]``); under the unit budgets each
  fails by its own delay (195.7 to 729.0 ps). Whether such a chain fits one period across the
  units it passes is not known: the assembled design was not timed with these budgets.
- Crossings: both units with two clocks pass the crossing check. ``txb``: 151 paths into
  ``mac_clk`` (5 Gray, 1 reset synchronizer, 145 FIFO entry to output) and 6 back, worst Gray
  slack +2,376.7 ps against its 2,500 ps bound; ``rxp``: 6 each way (its entries are in macros),
  worst Gray slack +2,375.7 ps.
- Cells: seg (128,565), txb (115,223), resp (108,370), ack (93,832), ctx (83,702) and cmpl
  (45,953) are past the 40,000 cells per unit that a layout run takes.

Units changed since the table above, boot-25g, with the constraints above (``make synth``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/synth_units.sh 1 <build folder> <unit>`` (the boot-25g half of ``make synth
SYN_UNITS=<unit>``), one unit per run, on a shared machine, on the current RTL of the requester
ACK handling, responder, segmenter, completion unit, descriptor cache, TX frame builder, Read
response placement, retransmit timer wheel (listed in ``syn/units.txt`` from this stop on),
doorbell scheduler, context cache, DMA engine, register file and RDMA Read responder. A dash:
the figure was not recorded for that run. These rows supersede those units' rows in the table above
(repeated here as "before", or the unit's previous run where it was run twice). Columns as
above; none of these units has ``mac_clk``.

========= ======= ====== ====== ================= =========== ========== =======
Unit      Cells   Flops  Macros Area um\ :sup:`2` core_clk ps through ps failing
========= ======= ====== ====== ================= =========== ========== =======
ack       106,967 11,889 0      13,102            -1,433.5    -737.8     207
(before)  106,579 11,643 0      12,995            -1,353.5    -734.0     207
resp      119,179 20,538 19     19,503            +114.0      -488.2     3
(before)  123,227 21,333 19     20,004            +173.8      -520.6     3
seg       130,757 19,560 4      18,218            +60.3       -696.9     5
(before)  129,957 19,496 4      18,089            -35.7       -736.0     6
cmpl      46,675  8,833  0      -                 -22.1       -496.6     -
(before)  46,260  8,810  0      6,631             -78.4       -516.0     60
desc      39,570  7,466  12     -                 +161.1      -448.9     6
(before)  39,287  7,466  12     6,634             +208.7      -410.8     6
txb       124,696 23,389 -      -                 +458.2      -366.9     2
(before)  124,233 -      -      -                 -           -435.2     -
rdq       23,162  3,579  -      -                 +429.3      -198.2     -
(before)  22,654  -      -      -                 +399.5      -          -
retx      7,157   1,228  0      -                 +632        -145       -
sched     21,435  3,286  0      2,802             +465.4      -372.5     3
(before)  20,366  3,211  0      2,701             +464.1      -381.9     3
ctx       83,818  15,360 92     19,381            -313.2      -576.6     54
(before)  84,696  15,412 92     19,438            -388.9      -563.5     125
dma       38,026  5,935  7      6,984             +161.2      -          0
(before)  37,481  5,875  7      6,926             +264.9      -          0
regs      36,003  4,971  2      5,237             +161.6      -237.6     1
(before)  36,601  4,968  2      5,296             +124.5      -264.3     1
rdrsp     16,143  2,748  7      2,785             +543.5      -          0
(before)  15,617  2,731  7      2,751             +480.3      -          0
========= ======= ====== ====== ================= =========== ========== =======

- ``ack``: core_clk -1,433.5 ps with 203 failing endpoints; the worst path runs from the input
  ``rdq_free_valid`` (its 1,250 ps budget outside) through the job table ``u_jobs`` to the
  decision register ``u_decide.creq_w15_reg``: logic depth. Its through path:
  ``rdq_free_valid`` to ``m_rdq_alloc`` (4 failing endpoints). The QP notice (ended bits per job,
  input-buffer entry, output-queue entry and placement slot; 246 flip-flops) adds no logic to
  that path but a register term in the write-back request; the row "before" (the unit without
  it) was synthesized again on the same machine with its figures unchanged, and the slack of the
  same endpoint was -1,285.8 ps and -1,351.1 ps for two earlier states of the change whose
  differences are off that path: the 80 ps are read as the synthesis' variation (not shown
  otherwise; ACK handling document, Synthesis).
- ``resp``: no failing endpoint on core_clk; the worst path is still from the input
  ``m_qperr_ready`` into ``u_psn`` (``u_psn/m_lk_slot``), through the ``load`` net of the slot
  RAM reads. Through: ``m_qperr_ready`` to ``s_rxreq_hdr_ready`` (3 failing endpoints). The row
  "before" is the unit without the ending of its queued work and outputs at a QP notice,
  synthesized on the same day (an earlier flow run of nearly the same RTL gave +216.3 ps and
  -553.8 ps). The write records (64 x 8 flops at boot-25g) replace the 256 x 6 tag map; the
  scatter-error log, the action queue, the ACK FIFO and the CQE records have QPN copies and
  earlier-life bits: 795 flip-flops and 4,048 cells fewer. The slot header fields are selected
  by the offered entry rather than by the intake decision, which keeps the free-slot and
  request-path terms off those muxes: the through path is 32.4 ps shorter; the core_clk path is
  59.8 ps shorter in slack on the same endpoint (one buffer more inside ``u_psn``).
- ``seg``: no failing endpoint on core_clk (+60.3 ps, from the engine's slot register
  ``u_core/u_engine.eng_slot`` to the output ``evt[3]``; the row "before" had -35.7 ps there).
  Through: ``cfg_psn_window`` to ``evt`` (5 failing endpoints). The QP notice (per-slot ended
  bits, the output FIFOs' ended bits) adds 64 flip-flops.
- ``cmpl``: core_clk -22.1 ps from the CQ stage register ``u_cq/s1_idx_reg`` to the output
  ``s_qperr_ready`` (its 1,250 ps budget outside), the path of the row "before"; through
  -496.6 ps. At enclosure-100g (not in the table): 47,458 cells, -59.7 ps (the CQ context RAM to
  ``s_qperr_ready``), through -528.4 ps. The QP notice's compares are off that path.
- ``txb``: core_clk +458.2 ps, mac_clk +1,965.9 ps; through: ``s_rd_data_valid`` to
  ``s_rsp_rd_data_ready`` -366.9 ps (2 endpoints; -435.2 ps on the row "before", the unit
  without the QP notice synthesized the same day). enclosure-100g not run.
- ``rdq``: +429.3 ps, through -198.2 ps; enclosure-100g (not in the table) 56,280 cells,
  +261.5 ps.
- ``retx``: +632 ps; its grant path (input to output) -145 ps against the unit budgets. At
  enclosure-100g (not in the table): 8,734 cells, 144 macros, -3,160 ps on 1,792 endpoints, all
  unbuffered nets into the 128 macros of the next-pointer RAM; after the flow's
  ``repair_design -pre_placement`` +482 ps (fanout, which placement buffers).
- ``desc``: no failing endpoint on core_clk (worst from ``s2_idx_reg`` to the output ``evt``).
  Through: ``cfg_desc_refill_thresh`` to ``evt`` (6).
- ``sched``: no failing endpoint on core_clk (worst from the input ``cfg_sched_freeze`` to
  ``u_turn_table.qpn_reg``). Through: ``s_wake_valid`` to ``s_turn_ready`` (3).
- ``ctx``: core_clk -313.2 ps with 54 failing endpoints, all on the known path from the input
  ``m_ctx_rsp_ready`` into the request arbiter's slot free list; no path that starts at a
  register fails (worst +238 ps, read with a timing script outside the repository). Through:
  the request grant (``s_ctx_req_write`` to ``s_ctx_req_ready``).
- ``dma``: no failing endpoint (the two-entry AR queue, and at boot-25g 256-byte read bursts
  and the shares of omr_top: ``syn/units.txt``).
- ``regs``: no failing endpoint on core_clk; the QP notice's state field adds 3 flip-flops.
  Through: the one failing endpoint, as before.
- ``rdrsp``: no failing endpoint; the worst path runs from the engine's MTU code register
  ``u_seg.r_mtu_reg`` to the output ``m_rdrsp_slice_len`` (its 1,250 ps budget outside). The
  growth since the table above came with the changes before the QP notice (the tree without the
  notice, run the same way: 15,726 cells, 2,723 flip-flops, +505.3 ps); the notice adds 8
  flip-flops, and the ended bits of the input FIFO (QPN copies, bits, pointers) 17 more and 526
  cells ("before" is the notice without the FIFO ended bits).
- Cells: ``seg``, ``resp``, ``ack``, ``ctx`` and ``cmpl`` remain past the 40,000 cells of one
  layout run; ``desc`` (39,287), ``dma`` (38,026) and ``sched`` are within it.

boot-25g whole, with the constraints above (``make synth-boot``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-boot SYN_NUM_CORES=3`` on this tree (about 25 minutes for synthesis, 5 for
``syn/report_paths.tcl``): the assembled netlist, so a path through several units is timed
whole against ``syn/constraints.sdc``. 729,131 cells, of which 177 RAM macros and 119,094
flip-flops; cell area 122,982 um\ :sup:`2`.

- Setup at the slow corner before placement, reset inputs left out (``synth_clocks.rpt``):
  **-895.8 ps on core_clk** with 235 failing endpoints, +1,644.3 ps on mac_clk. The failing
  endpoints are in two units (``synth_worst_units.rpt``): ``u_ack``, 203 endpoints, worst
  -895.8 ps (from ``u_ack.u_in_reg`` through ``u_jobs`` to ``u_jobs/ph_reg`` and
  ``u_decide.creq_w15_reg``, 101 to 110 logic levels), and ``u_trace``, 32 endpoints, worst
  -330.2 ps (from the context cache's ``u_ctx/u_lookup/init_busy_reg`` to ``u_trace.lost_reg``,
  63 levels). Every other unit's worst endpoint is positive, the thinnest ``u_rxp`` (+1.3 ps)
  and ``u_resp`` (+81.7 ps), both from ``u_ctx/u_lookup/init_busy_reg``; output ports
  +1,512.8 ps.
- Reset inputs: ``core_rst`` +1,118.9 ps, ``mac_rst`` +1,498.1 ps (unbuffered nets).
- Crossings (``synth_crossings.rpt``): check passed, no failure. core_clk to mac_clk 157
  endpoints (10 Gray-pointer synchronizer inputs, 2 reset synchronizer inputs, 145 TX FIFO entry
  to output paths), mac_clk to core_clk 12 (10 Gray, 2 reset); worst Gray-pointer slack
  +2,375.7 ps against its 2,500 ps bound, worst TX FIFO output path +2,872.8 ps against 3,200 ps.

The figures below were measured under the previous constraints (30 % of the period outside
every port of a unit or of the block, the two clocks as asynchronous groups without crossing
bounds), each on the tree its paragraph names; their slacks are not comparable with the table
above.

DMA engine and context cache, boot-25g (``make synth SYN_UNITS="dma ctx"``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/synth_units.sh 1 build/syn dma`` and ``syn/synth_units.sh 1 build/syn ctx`` (the boot-25g
half of ``make synth SYN_UNITS="dma ctx"``), ``SYN_NUM_CORES=2``, on this tree: the DMA engine
with six read and four write clients and the parameters ``omr_top`` passes at boot-25g
(``syn/units.txt``: 4 KB reorder buffer, its shares, ``RD_ALIGNED``); the context cache with
write data and fill lines passed by handle (DMA engine and Context cache documents, "Area" and
"Execute stage"). Cells are the flow's standard cells and macros after synthesis; slack is the
worst setup slack on core_clk (400 MHz) at the slow corner before placement; no failing
endpoint in either.

===== ======= ========== ====== ================= =========== ===============================
Unit  Cells   Flip-flops Macros Area um\ :sup:`2` core_clk ps Before (cells)
===== ======= ========== ====== ================= =========== ===============================
dma   37,362  5,875      7      6,908.6           +856.6      60,108 (six read, three write)
ctx   76,503  13,932     92     18,288.0          +118.7      115,080 (whole lines in flops)
===== ======= ========== ====== ================= =========== ===============================

The DMA engine is within the 40,000 cells per layout run; the context cache is not (missed,
in the README's known issues). Of the context cache's 10,225 fewer flip-flops, the write data
and the fill line no longer travel with the operation: the arbiter register, the lookup's stage
2 and stage 3 registers, the four re-injection FIFO entries, the hit register and X2 carried
1,024 bits each, and the logical-queue cells 1,024 bits each (now a 16 x 1,024 write-data RAM,
in macros). What still holds whole lines in flops at boot-25g: the five response registers
(5 x 1,032), X3 and X4 of the execute stage with the forwarding select and the merge
(2 x 1,024), the fill assembly and fill-done register (896 + 1,033), and the 5:1 select of the
clients' 1,024-bit write data at acceptance. Going under 40,000 needs the word-granular client
ports (a request names its words, a response returns only those, over a path no wider than
the data path), which change every client unit and are not built.

The DMA engine's and the context cache's rows in the table below are superseded by these
figures. Run on the same tree: ``make lint``; the unit tests ``unit/dma_engine`` (6 of 6) and
``unit/ctx_cache`` (25 of 26; ``ctx_err_boot`` in the known failures); top-level boot-25g runs
``top/write_basic_boot``, ``top/write_backpressure_boot``, ``top/axi_err_gather_boot``,
``top/read_resp_boot`` and ``top/read_dup_boot`` pass; ``top/send_random_boot`` fails with the
responder's known sequence-error NAK on a loss-free link (one request frame dropped for lack of
buffer, counter ``rx_drop_12``, as in ``top/send_basic_boot``). Enclosure-100g was not
synthesized again for these two units.

The register file, RX parser and DMA engine before and after this round (boot-25g, same script
and settings; before: the first measurement above):

===== ================= ================= ============== ===================== ==================
Unit  Cells             Flip-flops        Macros         core_clk ps           mac_clk ps
===== ================= ================= ============== ===================== ==================
regs  69,221 -> 34,881  8,887 -> 4,833    0 -> 2         +1,107.7 -> +980.6    -
rxp   58,362 -> 37,859  10,198 -> 5,887   34 -> 30       +1,245.4 -> +1,164.5  +1,692.9 -> +1,720.2
dma   43,332 -> 38,524  7,594 -> 6,760    3 -> 3         +1,133.3 -> +1,156.8  -
===== ================= ================= ============== ===================== ==================

- ``regs``: the 64 event counters of 48 bits and their shadows are in one RAM of 64 x 104 bits
  (2 ``fakeregfile_64x64``), swept one row per cycle from per-event 8-bit running totals, instead
  of 64 flop counters with 128-way selects (the counter bank is 19,588 cells; it was 53,793 in
  the enclosure-100g whole-design run). The 128-byte context staging window stays in flops
  (1,024 flip-flops, under a tenth of the unit).
- ``rxp``: the clock-crossing FIFO's 16 entries (147 bits) are on 4 ``fakeregfile_32x46``
  through the new two-clock wrapper ``omr_ram_2c`` (the macro's read and write ports have their
  own clocks); each header record is written once, into a header RAM per queue (64 x 358 bits,
  6 ``fakeregfile_64x64`` each), under a slot handle, instead of travelling through the verdict's
  record FIFO, a verdict stage and the queue's header FIFO with their output registers; the
  allocation record shares the frame-record FIFO (64 x 101 bits, 2 ``fakeregfile_64x64``).
  Macros: 12 ``fakeregfile_128x64`` (buffer partitions and data-descriptor FIFOs), 14
  ``fakeregfile_64x64``, 4 ``fakeregfile_32x46`` (the crossing, 147 of 184 bits, 16 of 32 words
  used).
- ``dma``: the read output FIFOs have 4 entries instead of 6 (the credit loop is 4 cycles); they
  were the largest part. With six read clients (``NUM_RD=6``, the clients this round adds; shares
  2, 2, 6, 2, 2, 2 sixteenths) the same flow gives 60,108 cells (``omr_dma_rd_rob`` 33,395,
  ``omr_dma_rd_path`` 13,340): each read client keeps its own output FIFO, realignment register,
  order FIFO, splitter and request slices, about 7,200 cells per client at 128 bits.

RDMA Read requester units, boot-25g (``syn/synth_units.sh 1 build/syn rdq ack``, ``SYN_NUM_CORES``
2 or 3): the Read response placement unit and the requester ACK handling with Read responses
(``NJOBS=8 READ_RESP=1``, as ``omr_top`` instantiates it at boot-25g). The ACK handling's figure
before the Read requester is the same script on the previous tree with ``NJOBS=8`` (the table
above has the unit's default of 4 job slots):

===== ================= ================= ====== ================= ===================
Unit  Cells             Flip-flops        Macros Area um\ :sup:`2` core_clk ps
===== ================= ================= ====== ================= ===================
rdq   17,879            2,359             2      2,822             +798.4
ack   33,497 -> 52,967  4,691 -> 5,991    0      4,431 -> 6,577    -46.3 -> +14.6
===== ================= ================= ====== ================= ===================

No failing endpoint in either (the ACK handling had 17 before). The ACK handling's critical path
is the write-back pick: event input, merge match, pick, field select, decision, job phase; the
Read fields' terms of the decision (capped boundary at a Read's expected PSN, progress,
packets outstanding) are formed per job beside the pick, so the path holds only the select.
The ACK handling is over the 40,000 cells of a layout run: the per-job Read response fields
(PSN, position, length, placement slot, older-job mask, forced boundary, barrier) and the
classification's two job-field selects add about 19,000 cells. ``rdq``'s macros are the SGE RAM
(8 slots x 16 entries x 80 bits on 2 ``fakeregfile_128x64``). The enclosure-100g figures of both were not run.

Units alone, enclosure-100g (``syn/synth_units.sh 0 build/syn regs rxp dma``), this round's
register file, RX parser and DMA engine only (the other units were not run):

===== ======= ========== ====== ================= =========== ==========
Unit  Cells   Flip-flops Macros Area um\ :sup:`2` core_clk ps mac_clk ps
===== ======= ========== ====== ================= =========== ==========
regs  36,205  4,863      2      5,122             +1,120.0    -
rxp   99,336  12,487     143    49,740            +1,039.8    +1,505.7
dma   131,186 22,754     18     23,113            +785.7      -
===== ======= ========== ====== ================= =========== ==========

No failing endpoint. Macros: ``regs`` 2 ``fakeregfile_64x64``; ``rxp`` 128 ``fakeregfile_128x64``
(buffer partitions 64, header RAMs 48, data-descriptor FIFOs 8, header-slot FIFOs 8), 13
``fakeregfile_32x46`` (the crossing, 579 of 598 bits, 16 of 32 words), 2 ``fakeregfile_64x64``
(frame-record FIFO); ``dma`` 18 ``fakeregfile_128x64`` (the read reorder buffer). Before this round
these units were measured only inside the whole-design run below (``u_regs`` 69,872, ``u_rxp``
152,632, ``u_dma`` 142,303 cells; no slack was obtained). At enclosure-100g the RX parser's buffer
writer is 18,702 cells, mostly the two 512-slot header-slot bitmaps and their priority encoders.


Key and translation unit alone (``make synth SYN_UNITS=key``, that is ``syn/synth_units.sh 1``
and ``0`` with the unit ``key``, ``SYN_NUM_CORES=2`` or 3), on ``rtl/key``, which is
not yet instantiated in ``omr_top``. Three steps of the unit, each on both configurations:

1. a RAM per way holding tag and entry, read in full every lookup; request records and
   response FIFO in flops;
2. tags in a RAM per way, the entries in one RAM read at the hit way in the next cycle, the
   fill's identity from a register;
3. as 2, with the request record RAM and the tag RAMs of 256 bits or more on macros (the
   committed unit, measured on the tree whose ``omr_ram_1r1w`` is built on ``omr_ram_2c``;
   before that wrapper change the same unit gave 27,828 cells and +1,101.3 ps at boot-25g,
   29,526 cells and +1,021.2 ps at enclosure-100g).

==== ============== ======= ========== ====== ================= ===========
Step Configuration  Cells   Flip-flops Macros Area um\ :sup:`2` core_clk ps
==== ============== ======= ========== ====== ================= ===========
1    boot-25g       75,738  13,867     0      11,067            +1,079.5
1    enclosure-100g 42,437  6,902      28     9,307             -80.4
2    boot-25g       49,624  8,321      6      7,368             +1,073.6
2    enclosure-100g 42,305  6,675      14     8,685             +1,091.1
3    boot-25g       28,202  4,191      14     4,893             +1,071.5
3    enclosure-100g 29,453  4,167      18     7,071             +1,048.7
==== ============== ======= ========== ====== ================= ===========

Step 3 is within the 40,000 cells of a layout run at boot-25g and has no failing endpoint on
either configuration. Its macros: boot-25g 14 ``fakeregfile_32x46`` (key entries 16 x 206 bits
on 5, page entries 32 x 36 bits on 1, the four page tag RAMs of 8 x 42 bits on 4, request
records 16 x 154 bits on 4); enclosure-100g 6 ``fakeregfile_128x64`` (key entries 128 x 206
bits on 4, page entries 256 x 36 bits on 2), 4 ``fakeregfile_64x64`` (the page tag RAMs of
64 x 40 bits) and 8 ``fakeregfile_32x46`` (the key tag RAMs of 32 x 19 bits on 4, request
records on 4). Step 1 failed at enclosure-100g on 230 endpoints: the fill's set came through a
multiplexer from the landing walk slot and selected the set's valid bits over an unbuffered
net of large fanout (928 ps on one inverter). The largest flop arrays left are the response
FIFO (16 x 96 bits, in ``omr_fifo_sync``, whose RAM wrapper keeps arrays of 4,096 bits or less
in flops) and the pipeline registers.

Raw-queue RX steering alone (``make synth SYN_UNITS=raw``, ``SYN_NUM_CORES=2``), on
``rtl/raw`` (:doc:`units/raw`), which is not yet instantiated in ``omr_top``:

============== ======= ========== ====== ================= ===========
Configuration  Cells   Flip-flops Macros Area um\ :sup:`2` core_clk ps
============== ======= ========== ====== ================= ===========
boot-25g       14,770  1,414      0      1,918             +1,186.9
enclosure-100g 20,449  2,457      0      2,719             +1,231.8
============== ======= ========== ====== ================= ===========

No failing endpoint; within the 40,000 cells of a layout run at boot-25g. The flip-flops are
the staging and active keys (2 x 320 bits), the staging and active tables (2 x 768 bits at
enclosure-100g, 2 x 256 at boot-25g, both 128 entries; the boot-25g row was measured again
after its table went from 16 entries to the requirements' 128) and the pipeline registers; the rest is mostly the Toeplitz
hash's AND and XOR trees (96 input bits by 32 hash bits) and, at enclosure-100g, the 128-way
table select (at both since the boot-25g table has 128 entries). The worst path at both
configurations ends in stage P1's port-word select (at enclosure-100g
from ``s_hdr_len`` through the 802.1Q decision, 17 logic levels; at boot-25g from the EtherType
bytes of ``s_hdr_data``), with more than 1.2 ns to spare.

What was run, on the sources as they stood when this section was written, with
``SYN_NUM_CORES=2`` on a machine shared with other jobs:

- ``make synth-top`` (enclosure-100g, whole): synthesis completed (31 minutes); its timing did not
  (below).
- ``make synth-boot`` (boot-25g): run again with the constraints above (first section).
- ``make pnr``: not run (below).

enclosure-100g (``make synth-top``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesized (``synth_stat.txt``): 1,252,712 cells, of which
2,932 RAM macros (2,885 ``fakeregfile_128x64``, 43 ``fakeregfile_32x46``, 4
``fakeregfile_64x64``); cell area 969,448 um\ :sup:`2`, of which about 798,000 um\ :sup:`2` is
macros and 73,035 um\ :sup:`2` (7.5%) is registers. Per unit (the top-level instance; the
areas are sums of the report's three-digit figures, so they are approximate):

=========== ============ ======= ==================== ============================================
Unit        Cells        Macros  Area (um\ :sup:`2`)  Largest parts
=========== ============ ======= ==================== ============================================
``u_ack``   53,556       1,320   369,000              per-QP state RAMs of ``u_wqe_queue``
``u_ctx``   340,176      791     265,000              ``u_rsp`` 123,352 cells; ``u_drain`` RAMs
``u_sched`` 37,854       512     145,000              ``u_state_ram``, class-queue RAMs
``u_desc``  43,681       130     41,600               descriptor cell RAM
``u_rxp``   152,632      90      41,000               RX frame FIFO 49,839 cells
``u_txb``   221,754      43      41,000               TX frame FIFO 49,646, frame queues 58,625
``u_dma``   142,303      18      24,600               read reorder buffer 104,336 cells
``u_resp``  72,179       10      11,100
``u_seg``   72,480       2       10,300
``u_cmpl``  37,585       16      9,800
``u_regs``  69,872       0       9,300                counters 53,793 cells
top level   8,640        0       680
=========== ============ ======= ==================== ============================================

Timing: **none obtained.** Loading the 1.25 million-cell netlist into OpenROAD for timing
takes about 4.8 GB and timing it more: the flow's metrics step was killed by the machine's
out-of-memory killer at 6.5 GB, and ``syn/report_paths.tcl`` run alone was stopped at 6.6 GB
after 19 minutes with the shared machine out of memory. ``make synth-top`` needs a machine with
more free memory (or the unit-by-unit flow) to report enclosure-100g's slack.

Both frame FIFOs between the clock domains (``omr_fifo_async``, about 50,000 cells each) held
their entries in registers in this run. Since then the RX parser's (``omr_fifo_async`` with ``RAM_STORAGE`` 1) holds
them in the two-clock wrapper ``omr_ram_2c`` (13 ``fakeregfile_32x46`` at enclosure-100g); the TX
frame builder's is unchanged.

Not run
-------

- Post-synthesis timing of enclosure-100g (memory, see above): the main configuration's worst
  slack, failing paths and crossings are unknown.
- The units alone at enclosure-100g with the constraints above (``syn/synth_units.sh 0``).
- ``make pnr``: boot-25g synthesizes to 729,131 cells, past the 40,000 cells above which the
  specification takes the flow unit by unit. That flow (each unit synthesized and laid out on
  its own from the same configuration and SDC, a repeated unit once) is not built, and a
  whole-design layout of this size would need far more than the machine's memory. So no
  placement, clock tree, routing, DRC, fast-corner (BC) or hold timing, and no layout slack
  exists for either configuration.
- The synthesized netlist's top-level test and the Icarus start-from-X reset check are not
  built.
- Synthesis with the flow's speed-oriented ABC script on the whole design (stopped, see Flow
  settings).

Known limits
------------

- The post-synthesis slacks are estimates (no wires, ideal clocks, unbuffered high-fanout
  nets), and so is boot-25g's whole-design figure.
- Registers: boot-25g's whole netlist has 119,094 flip-flops: every array of 4,096 bits or less
  is built from registers, and so are the TX frame FIFO's entries (the RX one is on macros). The
  units' RAM choices, not the flow, set these sizes.
