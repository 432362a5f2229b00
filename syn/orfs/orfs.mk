# make synth: the OpenROAD flow's synthesis of one build, then its setup slack

ORFS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORFS_BUILD ?= $(ORFS_ROOT)/build/orfs
ORFS_CORES ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))

# Build sizes, the default build unless given
TCL_PORTS ?= 4
TCL_DATA_BITS ?= 512
TCL_TAGS ?= 256
TCL_BUFFER_KIB ?= 64
TCL_AXI_ID_BITS ?= 8

ORFS_VARIANT = p$(TCL_PORTS)_d$(TCL_DATA_BITS)_t$(TCL_TAGS)_b$(TCL_BUFFER_KIB)_i$(TCL_AXI_ID_BITS)
# ABC maps with the flow's area script. Its speed script had not mapped the host front end of
# the default build after an hour on the machine, and the setup repair of placement works on
# the mapped netlist either way.
SYNTH_ABC_AREA ?= 1

ORFS_MAKE = $(MAKE) --no-print-directory -C $(ORFS_BUILD) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ORFS_ROOT)/syn/orfs/config.mk NUM_CORES=$(ORFS_CORES) ABC_AREA=$(SYNTH_ABC_AREA) \
	TCL_PORTS=$(TCL_PORTS) TCL_DATA_BITS=$(TCL_DATA_BITS) TCL_TAGS=$(TCL_TAGS) \
	TCL_BUFFER_KIB=$(TCL_BUFFER_KIB) TCL_AXI_ID_BITS=$(TCL_AXI_ID_BITS)
ORFS_LOGS = $(ORFS_BUILD)/logs/asap7/tcl_rc_syn/$(ORFS_VARIANT)
ORFS_RESULTS = $(ORFS_BUILD)/results/asap7/tcl_rc_syn/$(ORFS_VARIANT)
ORFS_TIMING_LOG = $(ORFS_LOGS)/tcl_timing_synth.log
ORFS_PATHS_LOG = $(ORFS_LOGS)/tcl_paths_synth.log

# Every summary line must be there and parse, and any other tcl_ line of the
# summary that does not parse fails as well
SYNTH_SUMMARY_CHECK = \
	/^tcl_cells / { if ($$0 ~ /^tcl_cells [0-9]+$$/) cells++; else bad++ } \
	/^tcl_macros / { if ($$0 ~ /^tcl_macros [0-9]+$$/) macros++; else bad++ } \
	/^tcl_flops / { if ($$0 ~ /^tcl_flops [0-9]+$$/) flops++; else bad++ } \
	/^tcl_slack / { if ($$0 ~ /^tcl_slack wns -?[0-9]+\.[0-9] tns -?[0-9]+\.[0-9] worst -?[0-9]+\.[0-9]$$/) slack++; else bad++ } \
	END { exit !(cells == 1 && flops == 1 && macros == 1 && slack == 1 && bad == 0) }

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		{ echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	mkdir -p $(ORFS_BUILD)
	$(ORFS_MAKE) synth
	rm -f $(ORFS_TIMING_LOG)
	$(ORFS_MAKE) run RUN_SCRIPT=$(ORFS_ROOT)/syn/orfs/report_timing.tcl \
		RUN_LOG_NAME_STEM=tcl_timing_synth TCL_ODB=1_synth.odb TCL_SDC=1_synth.sdc > /dev/null
	@test -f $(ORFS_TIMING_LOG) || { echo "synth: $(ORFS_TIMING_LOG) is missing"; exit 1; }
	@awk '$(SYNTH_SUMMARY_CHECK)' $(ORFS_TIMING_LOG) || \
		{ echo "synth: a summary line is missing or does not parse in $(ORFS_TIMING_LOG)"; exit 1; }
	rm -f $(ORFS_PATHS_LOG)
	$(ORFS_MAKE) run RUN_SCRIPT=$(ORFS_ROOT)/syn/orfs/report_paths.tcl \
		RUN_LOG_NAME_STEM=tcl_paths_synth TCL_ODB=1_synth.odb TCL_SDC=1_synth.sdc > /dev/null
	@grep -E '^tcl_(cells|flops|macros|slack) ' $(ORFS_TIMING_LOG)
	@grep '^tcl_path ' $(ORFS_PATHS_LOG) || { echo "synth: no named paths in $(ORFS_PATHS_LOG)"; exit 1; }
	@grep -h '^Elapsed time' $(ORFS_LOGS)/1_1_yosys_canonicalize.log $(ORFS_LOGS)/1_2_yosys.log \
		| sed 's/^/synth: /' || { echo "synth: no run time in $(ORFS_LOGS)"; exit 1; }
	@echo "synth: $(ORFS_CORES) cores, worst paths in $(ORFS_TIMING_LOG) and $(ORFS_PATHS_LOG)"

# make synth-size: cells, flops and macros of every instance after Yosys's
# generic synthesis, one port of the build and the shared units
SIZE_REPORT = $(BUILD)/size/$(ORFS_VARIANT).txt
SIZE_MACRO_REPORT = $(BUILD)/size/$(ORFS_VARIANT)_macros.txt

.PHONY: synth-size
synth-size:
	@mkdir -p $(BUILD)/size
	SIZE_PARAMS="PORTS=$(TCL_PORTS) DATA_BITS=$(TCL_DATA_BITS) TAGS=$(TCL_TAGS) \
	  BUFFER_KIB=$(TCL_BUFFER_KIB) AXI_ID_BITS=$(TCL_AXI_ID_BITS)" \
	SIZE_MACROS="$(MACROS)" SIZE_REPORT=$(SIZE_REPORT) SIZE_MACRO_REPORT=$(SIZE_MACRO_REPORT) \
	$(YOSYS) -q -l $(BUILD)/size/$(ORFS_VARIANT).log -c syn/orfs/size.tcl
	@grep -q '^tcl_size tcl_rc_syn ' $(SIZE_REPORT) || \
		{ echo "synth-size: no total in $(SIZE_REPORT)"; exit 1; }
	@echo "synth-size: $(SIZE_REPORT) and $(SIZE_MACRO_REPORT)"

# make gate: the top-level smoke test on the synthesized netlist of the
# smallest build, in Icarus Verilog from X. The netlist is made again when a
# source is newer.
GATE_SIZES := TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4
GATE_VARIANT := p1_d256_t32_b8_i4
GATE_NETLIST = $(ORFS_BUILD)/results/asap7/tcl_rc_syn/$(GATE_VARIANT)/1_2_yosys.v
GATE_SOURCES := $(filter-out +incdir+%,$(file <$(ORFS_ROOT)/rtl/tcl_rc.f)) syn/tcl_rc_syn.sv \
	syn/orfs/config.mk syn/orfs/canonicalize.tcl

.PHONY: gate
gate: $(GATE_NETLIST)
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing"; exit 1; }
	$(PYTHON) syn/gate/gate.py --netlist $(GATE_NETLIST) --build $(BUILD)/gate/$(GATE_VARIANT) \
		--params $(patsubst TCL_%,%,$(GATE_SIZES))

$(GATE_NETLIST): $(GATE_SOURCES)
	$(MAKE) --no-print-directory synth $(GATE_SIZES)
