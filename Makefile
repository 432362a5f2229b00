# Tincal-RC: lint, elaboration checks, tests and protocol models

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))
PYTHON ?= $(if $(wildcard build/venv/bin/python),build/venv/bin/python,python3)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

BUILD := build

# Shipped builds of tcl_rc_syn
BUILDS := default min max
default_PARAMS := PORTS=4 DATA_BITS=512 TAGS=256 BUFFER_KIB=64 AXI_ID_BITS=8
min_PARAMS := PORTS=1 DATA_BITS=256 TAGS=32 BUFFER_KIB=8 AXI_ID_BITS=4
max_PARAMS := PORTS=8 DATA_BITS=512 TAGS=1024 BUFFER_KIB=256 AXI_ID_BITS=12

TOP_LIST := rtl/tcl_rc.f
TOP_SOURCES := -f $(TOP_LIST) syn/tcl_rc_syn.sv
COMMON_SOURCES := -f rtl/tcl_common.f -f rtl/tcl_asap7_models.f syn/tcl_common_lint.sv
MACROS := $(notdir $(basename $(filter rtl/asap7/fake%,$(file <rtl/tcl_asap7_models.f))))

# Waivers. SYNCASYNCNET: rst_ni is used in the disable iff clause of every
# concurrent assertion, which Verilator counts as a synchronous use of an
# asynchronous reset. The file-level waivers in syn/lint_waivers.vlt carry
# their own reasons.
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET syn/lint_waivers.vlt
SLANG_LINT := $(SLANG) -q -Werror

.PHONY: help lint elab test regress coverage mutants targets model format clean lint-common lint-units \
	elab-common \
	$(addprefix target-,$(TARGETS)) \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint   Verilator -Wall and slang on the common blocks and on each build ($(BUILDS))"
	@echo "make elab   Yosys structural checks (latches, loops, drivers) on the same"
	@echo "make test   pytest over $(TESTS) with $(JOBS) workers, tests marked regress left out,"
	@echo "            with line, branch and cover point data in $(COVERAGE_DATA)"
	@echo "make coverage  merge the data of make test and check it against the limits"
	@echo "make regress  every test, the regress set included, on seeds $(REGRESS_SEEDS) (outside CI)"
	@echo "make mutants  one-line RTL faults of the enabled units, each against its named test"
	@echo "make targets  measured targets (target-r-busy, target-latency, target-timeout,"
	@echo "            target-link-throughput, target-ur-flood, target-write-throughput,"
	@echo "            target-containment, target-dma-throughput and target-peer-throughput)"
	@echo "make synth  OpenROAD flow synthesis and setup slack of one build (outside CI)"
	@echo "make synth-size  cells, flops and macros per instance after generic synthesis"
	@echo "make gate   smoke test on the min build's synthesized netlist in Icarus (outside CI)"
	@echo "make budgets  port budgets of the unit layouts from make synth of both builds (outside CI)"
	@echo "make pnr    unit layouts through the OpenROAD flow, UNIT=name for one (outside CI)"
	@echo "make model  Murphi protocol models (dv/murphi/model.mk)"
	@echo "make formal SymbiYosys proofs at small sizes (dv/formal/formal.mk)"
	@echo "make format verible-verilog-format on every SystemVerilog file"

lint: lint-common lint-units $(addprefix lint-,$(BUILDS))

lint-common:
	$(VERILATOR_LINT) $(COMMON_SOURCES) --top-module tcl_common_lint
	$(SLANG_LINT) $(COMMON_SOURCES) --top tcl_common_lint

# Layout tops of the units, which Verilator cannot read (a type parameter taken from a class)
UNIT_TOPS := $(basename $(notdir $(wildcard syn/units/tcl_*_syn.sv)))

lint-units:
	@for top in $(UNIT_TOPS); do \
	  echo "slang $$top"; \
	  $(SLANG_LINT) -f $(TOP_LIST) -f rtl/tcl_asap7_models.f syn/units/tcl_unit_pkg.sv \
	    syn/units/$$top.sv --top $$top || exit 1; \
	done

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR_LINT) $(TOP_SOURCES) --top-module tcl_rc_syn $(addprefix -G,$($*_PARAMS))
	$(SLANG_LINT) $(TOP_SOURCES) --top tcl_rc_syn $(addprefix -G ,$($*_PARAMS))

elab: elab-common $(addprefix elab-,$(BUILDS))

# Ports 1 to 7 are copies of port 0, so only port 0 goes through check
# (every port still goes through the latch and loop checks).
PORT_COPIES := gen_port\[[1-9]

elab-common:
	@mkdir -p $(BUILD)/elab/common
	ELAB_TOP=tcl_common_lint \
	ELAB_FILES="rtl/tcl_common.f rtl/tcl_asap7_models.f syn/tcl_common_lint.sv" \
	ELAB_PARAMS="" ELAB_MACROS="$(MACROS)" ELAB_WORK=$(BUILD)/elab/common \
	$(YOSYS) -q -l $(BUILD)/elab/common.log -c syn/elab.tcl \
	  || { echo "elab-common failed, see $(BUILD)/elab/common.log" >&2; exit 1; }

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab/$*
	ELAB_TOP=tcl_rc_syn ELAB_FILES="$(TOP_LIST) syn/tcl_rc_syn.sv" \
	ELAB_PARAMS="$($*_PARAMS)" ELAB_MACROS="$(MACROS)" ELAB_WORK=$(BUILD)/elab/$* \
	ELAB_CHECK_SKIP='$(PORT_COPIES)' \
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl \
	  || { echo "elab-$* failed, see $(BUILD)/elab/$*.log" >&2; exit 1; }

# TESTS narrows the run, for example TESTS=dv/common
TESTS ?= dv
COVERAGE_DATA := $(BUILD)/coverage
REGRESS_SEEDS := 1 7 11

# Given together on one command line, the targets below run in this order even under -j:
# lint and elab, test, coverage, formal, mutants.
test: | $(filter lint elab,$(MAKECMDGOALS))
coverage: | $(filter test,$(MAKECMDGOALS))
mutants: | $(filter lint elab test coverage formal,$(MAKECMDGOALS))
formal: | $(filter lint elab test coverage,$(MAKECMDGOALS))

test:
	rm -rf $(COVERAGE_DATA)
	$(PYTHON) -m pytest $(TESTS) -n $(JOBS) --maxschedchunk 2 -m "not regress" --ignore=dv/mutants

coverage:
	$(PYTHON) dv/coverage/check_coverage.py $(COVERAGE_DATA) $(BUILD)/coverage-report

# Every test on each seed, with its coverage data apart from that of make test
regress:
	@mkdir -p $(BUILD)/regress
	@status=0; for seed in $(REGRESS_SEEDS); do \
	  echo "make regress: seed $$seed, log in $(BUILD)/regress/seed$$seed.log"; \
	  rm -rf $(BUILD)/regress/coverage$$seed; \
	  TCL_SEED=$$seed TCL_COVERAGE_DIR=$(abspath $(BUILD))/regress/coverage$$seed \
	    $(PYTHON) -m pytest $(TESTS) -n $(JOBS) --maxschedchunk 2 --ignore=dv/mutants \
	    -p no:cacheprovider \
	    --junitxml=$(BUILD)/regress/seed$$seed.xml > $(BUILD)/regress/seed$$seed.log 2>&1 \
	    || status=1; \
	  tail -n 1 $(BUILD)/regress/seed$$seed.log; \
	done; exit $$status

# One-line faults of the units whose own tests pass, each on a copy of the tree
mutants:
	$(PYTHON) -m pytest dv/mutants -n $(JOBS) -p no:cacheprovider -rA

# Measured targets; each prints TARGET lines with the figure and its limit
TARGET_TESTS_r-busy := r_busy
TARGET_TESTS_latency := cpl_to_r_latency
TARGET_TESTS_timeout := timeout_window or timeout_burst_under_load
TARGET_TESTS_link-throughput := mrrs_throughput
TARGET_TESTS_ur-flood := ur_flood_32_tags
TARGET_TESTS_write-throughput := write_throughput
TARGET_TESTS_containment := contain_answer_time
TARGET_TESTS_dma-throughput := dma_throughput
TARGET_TESTS_peer-throughput := peer_throughput
TARGETS := r-busy latency timeout link-throughput ur-flood write-throughput containment \
	dma-throughput peer-throughput

targets: $(addprefix target-,$(TARGETS))

$(addprefix target-,$(TARGETS)): target-%:
	@mkdir -p $(BUILD)/targets
	$(PYTHON) -m pytest dv/top/test_top.py -n $(JOBS) -k "$(TARGET_TESTS_$*)" -rA \
	  > $(BUILD)/targets/$*.log 2>&1 || { tail -n 40 $(BUILD)/targets/$*.log; exit 1; }
	@grep -h '^TARGET ' $(BUILD)/targets/$*.log || \
	  { echo "target-$*: no TARGET line in $(BUILD)/targets/$*.log" >&2; exit 1; }

include syn/orfs/orfs.mk
include dv/formal/formal.mk
include syn/orfs/pnr.mk

ifneq ($(wildcard dv/murphi/model.mk),)
include dv/murphi/model.mk
else
model:
	@echo "make model: dv/murphi/model.mk is missing, so there is no Murphi model to run" >&2
	@exit 1
endif

format:
	find rtl syn dv \( -name '*.sv' -o -name '*.svh' \) -print0 | xargs -0 $(VERIBLE_FORMAT) --inplace

clean:
	rm -rf $(BUILD)
