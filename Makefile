# Omaha-RNIC build: lint, test, elab (CI), plus sim (one RDMA Write with a transcript),
# coverage (outside CI for now) and regs (regenerate the register outputs and the FuseSoC cores).
# Every target fails when a tool it needs is missing or a step cannot run.

SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c
CONFIGS      := 0 1
CONFIG_NAME_0 := enclosure-100g
CONFIG_NAME_1 := boot-25g
TOP          := omr_top
FILELIST     := rtl/omr.f
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR := /tmp

RTL_SRC      := $(shell find rtl -name '*.v' -o -name '*.vh' | sort)
DV_SRC       := $(shell find dv -name '*.sv' -o -name '*.svh' | sort)
FORMAT_SRC   := $(filter %.v %.sv,$(RTL_SRC) $(DV_SRC))

.PHONY: all lint lint-verilator lint-slang lint-units lint-format lint-regs lint-cores \
        lint-driver test sim coverage elab regs clean

all: lint test elab

lint: lint-verilator lint-slang lint-units lint-format lint-regs lint-cores lint-driver

# Verilator -Wall on each shipped configuration; waivers (each with its reason) in lint/verilator.vlt
lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "lint: verilator -Wall CONFIG=$$c"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(FILELIST) --top-module $(TOP) \
	    -GCONFIG=$$c || exit 1; \
	done

# slang on each shipped configuration; warnings are errors
lint-slang:
	@for c in $(CONFIGS); do \
	  echo "lint: slang CONFIG=$$c"; \
	  slang -q --error-limit 50 -Werror -f $(FILELIST) --top $(TOP) -G CONFIG=$$c || exit 1; \
	done

# Units built but not yet instantiated in omr_top, linted alone with the parameters of each
# shipped configuration (Verilator -Wall and slang): <module>:<enclosure-100g>:<boot-25g>
LINT_KEY_0   := DATA_W=512,KEY_ENTRIES=128,PAGE_ENTRIES=256
LINT_KEY_1   := DATA_W=128,KEY_ENTRIES=16,PAGE_ENTRIES=32
LINT_RAW_0   := RAW_QUEUES=64,RSS_ENTRIES=128,MAX_MTU=4096,TAG_W=9
LINT_RAW_1   := RAW_QUEUES=4,RSS_ENTRIES=128,MAX_MTU=1024,TAG_W=6
LINT_UNITS   := omr_key_unit:$(LINT_KEY_0):$(LINT_KEY_1) \
                omr_raw_steer:$(LINT_RAW_0):$(LINT_RAW_1)
lint-units:
	@for u in $(LINT_UNITS); do \
	  top=$${u%%:*}; rest=$${u#*:}; \
	  for params in "$${rest%%:*}" "$${rest#*:}"; do \
	    gv=$$(echo "$$params" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	    gs=$$(echo "$$params" | tr ',' '\n' | sed 's/^/-G /' | tr '\n' ' '); \
	    echo "lint: $$top $$params"; \
	    verilator --lint-only -Wall lint/verilator.vlt -f $(FILELIST) --top-module $$top \
	      $$gv || exit 1; \
	    slang -q --error-limit 50 -Werror -f $(FILELIST) --top $$top $$gs || exit 1; \
	  done; \
	done

# Verible's format check over every RTL and testbench source. verible-verilog-format exits 0
# on a file it cannot parse or cannot format (a syntax error, or "Formatted output is
# lexically different from the input"), with only a message on stderr; so a file fails as not
# checked when Verible prints anything on stderr but its "Needs formatting." verdict, or exits
# with a code other than 0, or 1 with that verdict. Verible does not parse a macro used as a
# type, as the top-level test classes use FORMAT_MACRO in their constructors: each file is
# checked as a temporary copy in which that macro is replaced by FORMAT_MACRO_ID, an
# identifier of the same length, so that the copy's line lengths, columns and wrapping are
# those of the file itself.
FORMAT_MACRO    := `OMR_TB_VIFS_T(CONFIG)
FORMAT_MACRO_ID := omr_tb_vifs_t_config__
lint-format:
	@echo "lint: verible-verilog-format --verify ($(words $(FORMAT_SRC)) files)"
	@if [ $$(printf '%s' '$(FORMAT_MACRO)' | wc -c) -ne \
	     $$(printf '%s' '$(FORMAT_MACRO_ID)' | wc -c) ]; then \
	  echo "lint-format: FORMAT_MACRO and FORMAT_MACRO_ID differ in length"; exit 1; \
	fi
	@tmp=$$(mktemp -d); trap 'rm -rf "$$tmp"' EXIT; bad=0; \
	for f in $(FORMAT_SRC); do \
	  c="$$tmp/$$(basename $$f)"; \
	  sed 's/$(FORMAT_MACRO)/$(FORMAT_MACRO_ID)/g' $$f > "$$c"; \
	  rc=0; verible-verilog-format --flagfile=.verible-format --verify "$$c" \
	    >/dev/null 2>"$$tmp/err" || rc=$$?; \
	  if [ $$rc -eq 1 ] && [ "$$(cat "$$tmp/err")" = "$$c: Needs formatting." ]; then \
	    echo "needs formatting: $$f"; bad=1; \
	  elif [ $$rc -ne 0 ] || [ -s "$$tmp/err" ]; then \
	    echo "NOT CHECKED (Verible exit $$rc, error below): $$f"; \
	    head -n 3 "$$tmp/err" | sed "s|$$c|$$f|g"; bad=1; \
	  fi; \
	done; exit $$bad

# The shipped driver compiles warning-free as C11 and as C++ (the top-level testbench runs it
# through DPI-C, compiled as C++), and so does its testbench bridge
lint-driver:
	gcc -std=c11 -Wall -Wextra -Werror -pedantic -fsyntax-only sw/omr_driver.c
	g++ -x c++ -std=c++17 -Wall -Wextra -Werror -fsyntax-only sw/omr_driver.c
	g++ -std=c++17 -Wall -Wextra -Werror -fsyntax-only dv/tests/top/omr_drv_bridge.cc

# The committed register header, reference and test register table match the SystemRDL source
lint-regs:
	python3 sw/gen_regs.py --check
	python3 dv/scripts/gen_reg_table.py --check

# The FuseSoC core files of both configurations match rtl/omr.f
lint-cores:
	python3 dv/scripts/gen_cores.py --check

# Self-checking unit and top-level tests; one summary line "N passed, M failed".
# PARALLEL=N: builds at a time (default: half the cores), and runs at a time while builds
# remain (then one run per core); TOP_JOBS=N: compile jobs of each top-level build (default 4).
PARALLEL     ?=
TOP_JOBS     ?=
RUN_TESTS    := python3 dv/scripts/run_tests.py --build $(BUILD)/tests \
                $(if $(PARALLEL),--parallel $(PARALLEL)) $(if $(TOP_JOBS),--top-jobs $(TOP_JOBS))
test:
	python3 dv/tests/py/test_check_frames.py
	$(RUN_TESTS)

# One RDMA Write from instance A to instance B at boot-25g (the run top/sim_write_boot of
# make test, same build) with a transcript: QPs created, WQE posted, CQE, frames on the link.
# It leaves both TX dumps (pcap) in its run folder and, with WAVES=1, a waveform tb_top.fst
# (a separate build with --trace-fst).
WAVES        ?= 0
sim:
	$(RUN_TESTS) --transcript \
	  $(if $(filter 1,$(WAVES)),--extra=--trace-fst --plusarg=+waves) top/sim_write_boot

# Line, branch and functional (covergroup) coverage: every run (or those whose names contain
# COVERAGE_SEL) in coverage builds of their own, merged and reported per unit against the 90 %
# goal, with every covergroup bin never hit. Outside make test for now; fails when a run fails
# or anything is below the goal.
COVERAGE_SEL ?=
coverage:
	@status=0; python3 dv/scripts/run_tests.py --build $(BUILD)/coverage \
	  $(if $(PARALLEL),--parallel $(PARALLEL)) --extra="--coverage-line --coverage-user" \
	  $(COVERAGE_SEL) || status=1; \
	python3 dv/scripts/coverage_report.py $(BUILD)/coverage || status=1; exit $$status

# Yosys reads the whole design (read_slang) on each configuration, and each unit of LINT_UNITS
# alone, and fails on any latch, combinational loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@for c in $(CONFIGS); do \
	  echo "elab: yosys CONFIG=$$c"; \
	  yosys -q -l $(BUILD)/elab/elab_$$c.log -p "read_slang -f $(FILELIST) --top $(TOP) \
	    -G CONFIG=$$c; hierarchy -top $(TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert -noinit" || { echo "elab failed: see $(BUILD)/elab/elab_$$c.log"; exit 1; }; \
	done
	@for u in $(LINT_UNITS); do \
	  top=$${u%%:*}; rest=$${u#*:}; n=0; \
	  for params in "$${rest%%:*}" "$${rest#*:}"; do \
	    gs=$$(echo "$$params" | tr ',' '\n' | sed 's/^/-G /' | tr '\n' ' '); \
	    echo "elab: yosys $$top CONFIG=$$n"; \
	    yosys -q -l $(BUILD)/elab/elab_$${top}_$$n.log -p "read_slang -f $(FILELIST) --top $$top \
	      $$gs; hierarchy -top $$top; proc; flatten; opt_clean; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	      check -assert -noinit" || \
	      { echo "elab failed: see $(BUILD)/elab/elab_$${top}_$$n.log"; exit 1; }; \
	    n=$$((n + 1)); \
	  done; \
	done

# Regenerate the register header and register reference from the SystemRDL source
regs:
	python3 sw/gen_regs.py
	python3 dv/scripts/gen_reg_table.py
	python3 dv/scripts/gen_cores.py

clean:
	rm -rf $(BUILD)

# Synthesis and layout (make synth, make pnr): outside the per-landing CI
include syn/syn.mk
