# Layout of one unit

ACF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ACF_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Read every RTL file and let slang elaborate the unit alone. A unit that
# needs a wrapper for layout has it in syn/ under its own name.
export VERILOG_FILES = $(addprefix $(ACF_ROOT)/,$(shell grep -v '^-' $(ACF_ROOT)/rtl/acf.f)) \
  $(wildcard $(ACF_ROOT)/syn/$(UNIT).sv)
export VERILOG_DEFINES = -D ACF_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(ACF_ROOT)/syn/pnr/acf.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=2000000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Map the lane's GF tables (up to 47,104 bits) to logic as make synth does,
# since the flow stops at 4,096 bits of inferred memory by default
export SYNTH_MEMORY_MAX_BITS = 65536

# Add the RAM macro of the flip-map banks and the delay line
export ADDITIONAL_LIBS = $(ACF_PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export ADDITIONAL_LEFS = $(ACF_PLATFORM_DIR)/lef/fakeram7_256x256.lef
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time at the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20
export NUM_CORES ?= 2

# Report slack per corner and the routed nets after the final report
export POST_FINAL_REPORT_TCL = $(ACF_ROOT)/syn/pnr/corner_slack.tcl
