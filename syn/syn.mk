# Synthesis and layout targets, included by the top-level Makefile (run make from the
# repository root). They call the stock OpenROAD flow scripts in $(FLOW_HOME) with the design
# configurations in syn/ and build under $(SYN_BUILD); nothing is written into the sources.
#   make synth       every unit of syn/units.txt alone, on both configurations (syn/synth_units.sh):
#                    one table per configuration of cells, flip-flops, macros, area and worst
#                    setup slack per clock at the slow corner before placement, written to
#                    $(SYN_BUILD)/units-<configuration>.txt. SYN_UNITS limits it to some units.
#   make synth-top   enclosure-100g (CONFIG=0) whole: the flow's synthesis, then syn/report_paths.tcl
#                    (worst setup paths at the slow corner, worst slack per clock and per unit,
#                    cells and area per unit, clock-domain crossings). The flow's own
#                    post-synthesis metrics step is not run: it times the same netlist again and
#                    needs more memory than the machine had free for enclosure-100g.
#   make synth-boot  the same for boot-25g (CONFIG=1), the netlist make pnr starts from.
#   make pnr         boot-25g: the whole flow (synthesis to finish), then the flow's metrics
#                    checked against syn/rules-boot-25g.json (every net routed with no router DRC
#                    violation, no negative setup or hold slack at the WC and BC corners). The
#                    specification takes a design past 40,000 cells through the flow unit by unit;
#                    that flow is not built, so make pnr fails after synthesis when the netlist
#                    is larger.
# SYN_FLOW_ARGS passes further flow variables (for example ABC_AREA=1, the flow's faster
# area-oriented mapping script). Every target fails when FLOW_HOME does not name an OpenROAD
# flow installation or a step fails.

SYN_BUILD       ?= build/syn
SYN_NUM_CORES   ?= $(shell nproc)
SYN_FLOW_ARGS   ?=
SYN_PNR_MAX_CELLS = 40000
SYN_FLOW         = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    NUM_CORES=$(SYN_NUM_CORES) $(SYN_FLOW_ARGS)
SYN_ENCLOSURE    = $(SYN_FLOW) DESIGN_CONFIG=$(abspath syn/config_enclosure.mk) \
    WORK_HOME=$(abspath $(SYN_BUILD)/enclosure-100g)
SYN_BOOT         = $(SYN_FLOW) DESIGN_CONFIG=$(abspath syn/config.mk) \
    WORK_HOME=$(abspath $(SYN_BUILD)/boot-25g)
SYN_ENCLOSURE_RPT = $(abspath $(SYN_BUILD)/enclosure-100g)/reports/asap7/omr_enclosure_100g/base
SYN_BOOT_RPT     = $(abspath $(SYN_BUILD)/boot-25g)/reports/asap7/omr_boot_25g/base
SYN_REPORTS      = synth_worst_summary.rpt synth_clocks.rpt synth_worst_units.rpt \
    synth_area_units.rpt synth_crossings.rpt

.PHONY: synth synth-top synth-boot pnr syn-check-flow

syn-check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the OpenROAD flow scripts' flow/ folder"; exit 1; }

# $(1): flow command, $(2): reports folder
define syn_synth_and_report
	rm -f $(addprefix $(2)/,$(SYN_REPORTS) synth_worst_paths.rpt)
	$(1) synth
	$(1) run RUN_SCRIPT=$(abspath syn/report_paths.tcl) RUN_LOG_NAME_STEM=synth_report_paths
	for f in $(SYN_REPORTS); do test -s $(2)/$$f || { echo "missing report $$f"; exit 1; }; done
	grep -i "chip area\|cells$$" $(2)/synth_stat.txt | tail -n 2
	for f in $(SYN_REPORTS); do echo "== $$f"; cat $(2)/$$f; done
endef

SYN_UNITS ?=

synth: syn-check-flow
	SYN_NUM_CORES=$(SYN_NUM_CORES) syn/synth_units.sh 1 $(SYN_BUILD)/units $(SYN_UNITS)
	SYN_NUM_CORES=$(SYN_NUM_CORES) syn/synth_units.sh 0 $(SYN_BUILD)/units $(SYN_UNITS)

synth-top: syn-check-flow
	$(call syn_synth_and_report,$(SYN_ENCLOSURE),$(SYN_ENCLOSURE_RPT))

synth-boot: syn-check-flow
	$(call syn_synth_and_report,$(SYN_BOOT),$(SYN_BOOT_RPT))

# The flow runs one layout at a time; ASAP7 needs about 18 GB for 60,000 cells
pnr: syn-check-flow
	$(SYN_BOOT) synth
	@cells=$$(awk '/cells$$/ { n = $$1 } END { print n + 0 }' $(SYN_BOOT_RPT)/synth_stat.txt); \
	  echo "pnr: boot-25g netlist has $$cells cells (whole-flow limit $(SYN_PNR_MAX_CELLS))"; \
	  test $$cells -le $(SYN_PNR_MAX_CELLS) || \
	  { echo "pnr: FAILED: past $(SYN_PNR_MAX_CELLS) cells the flow runs unit by unit," \
	    "which is not built"; exit 1; }
	$(SYN_BOOT) finish
	$(SYN_BOOT) metadata-generate
	python3 $(FLOW_HOME)/util/checkMetadata.py -m $(SYN_BOOT_RPT)/metadata.json \
	  -r $(abspath syn/rules-boot-25g.json)
