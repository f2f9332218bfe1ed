# Layout of the whole design, 8 KiB-bank build (rtl/build/full8k.f)

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = gsi_ifu
export DESIGN_NICKNAME = ifu

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/rtl/,$(shell grep -v '^\s*\(//\|$$\)' $(PROJECT_DIR)/rtl/gsi_ifu.f))
export SDC_FILE      = $(PROJECT_DIR)/syn/gsi_ifu.sdc

# top parameters of the build list, one -GNAME=VALUE a line
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z_0-9]*\)=\(.*\)$$/\1 \2/p' $(PROJECT_DIR)/rtl/build/full8k.f)

# The in-flight queue and the dictionary need several reads a cycle, so they stay in flops although
# they are over the flow's 4,096-bit limit.
export SYNTH_MEMORY_MAX_BITS = 16384

# corners and macros
export CORNER  = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# Hold is fixed with a small margin at the fast corner, where the flow checks it.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# per-corner timing, unrouted nets
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/layout_report.tcl
