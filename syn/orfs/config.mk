# ORFS configuration of tcl_rc_syn on ASAP7, one clock at 533 MHz

TCL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = tcl_rc_syn

# Build sizes
TCL_PORTS ?= 1
TCL_DATA_BITS ?= 512
TCL_TAGS ?= 32
TCL_BUFFER_KIB ?= 8
TCL_AXI_ID_BITS ?= 4
export FLOW_VARIANT ?= p$(TCL_PORTS)_d$(TCL_DATA_BITS)_t$(TCL_TAGS)_b$(TCL_BUFFER_KIB)_i$(TCL_AXI_ID_BITS)
export VERILOG_TOP_PARAMS = PORTS $(TCL_PORTS) DATA_BITS $(TCL_DATA_BITS) TAGS $(TCL_TAGS) \
                            BUFFER_KIB $(TCL_BUFFER_KIB) AXI_ID_BITS $(TCL_AXI_ID_BITS)

# Sources from the design file list, without our own macro models
TCL_LIST := $(shell cat $(TCL_ROOT)/rtl/tcl_rc.f)
export VERILOG_INCLUDE_DIRS = $(addprefix $(TCL_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(TCL_LIST))))
export VERILOG_FILES = $(addprefix $(TCL_ROOT)/,$(filter-out +incdir+% rtl/asap7/%,$(TCL_LIST))) \
                       $(TCL_ROOT)/syn/tcl_rc_syn.sv
export SDC_FILE = $(TCL_ROOT)/syn/orfs/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Hierarchical synthesis. The ports share one module and the units below stay
# whole, so ABC maps each of them once and never the flat design.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 5000
export SYNTH_CANONICALIZE_TCL = $(TCL_ROOT)/syn/orfs/canonicalize.tcl
export TCL_KEEP_UNITS = tcl_port tcl_cpl_reasm tcl_rx_parser tcl_ob_write tcl_ob_read \
                        tcl_ib_engine tcl_ib_completer tcl_ob_order tcl_tag_tracker \
                        tcl_host_frontend tcl_regs tcl_p2p_router tcl_dma_master tcl_msg_unit \
                        tcl_err_log tcl_contain

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM and register-file macros, black boxes in synthesis
TCL_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(TCL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TCL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.55
export PRE_FLOORPLAN_TCL = $(TCL_ROOT)/syn/orfs/pre_floorplan.tcl

# Timing repair aims 10 ps past zero. The repair after global routing works on estimated
# parasitics, and the extracted ones of the final report differ by a few picoseconds.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(TCL_ROOT)/syn/orfs/repair_budget.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TCL_ROOT)/syn/orfs/repair_budget.tcl

# Layout of one unit: TCL_UNIT names the unit, whose top syn/units/<unit>_syn.sv
# takes the same build sizes. Every unit is a variant of this design.
ifneq ($(TCL_UNIT),)
export DESIGN_NICKNAME = tcl_rc_syn
export DESIGN_NAME = $(TCL_UNIT)_syn
export FLOW_VARIANT = $(TCL_UNIT)_p$(TCL_PORTS)_d$(TCL_DATA_BITS)_t$(TCL_TAGS)_b$(TCL_BUFFER_KIB)_i$(TCL_AXI_ID_BITS)
export VERILOG_FILES = $(addprefix $(TCL_ROOT)/,$(filter-out +incdir+% rtl/asap7/%,$(TCL_LIST))) \
                       $(TCL_ROOT)/syn/units/tcl_unit_pkg.sv $(TCL_ROOT)/syn/units/$(TCL_UNIT)_syn.sv
export POST_FINAL_REPORT_TCL = $(TCL_ROOT)/syn/orfs/pnr_signoff.tcl

# Port budgets of the unit at these sizes, from make budgets. constraint.sdc stops when the
# file is missing.
export TCL_BUDGET_FILE = $(TCL_ROOT)/syn/orfs/budgets/$(patsubst tcl_%,%,$(TCL_UNIT))_p$(TCL_PORTS)_d$(TCL_DATA_BITS)_t$(TCL_TAGS)_b$(TCL_BUFFER_KIB)_i$(TCL_AXI_ID_BITS).sdc

# A unit has a port bit for every two to twenty cells, so its die is sized for the pins
# as much as for the cells. The units named below need a longer edge than 30% gives, at
# two tracks between pins on M4 and M5.
TCL_UTILIZATION_tcl_dma_master = 15
# The inbound engine's hold buffers gather at its input pins, and at 30% detailed
# placement found no site within reach for 118 of its 6,497.
TCL_UTILIZATION_tcl_ib_engine = 20
export CORE_UTILIZATION = $(or $(TCL_UTILIZATION_$(TCL_UNIT)),30)

# The macro placer left a channel 1.1 um high between the ordering queues' macros, which the
# power grid could not repair (PDN-0179). A wider halo keeps such channels out.
TCL_HALO_tcl_ob_order = 4 4
export MACRO_PLACE_HALO = $(or $(TCL_HALO_$(TCL_UNIT)),2 2)
endif
