# Layout of one unit of the 8 KiB-bank build, chosen by UNIT (the module name without gsi_)

ifeq ($(strip $(UNIT)),)
  $(error UNIT is not set; give a unit of the Makefile's PNR_UNITS)
endif

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = gsi_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/rtl/,$(shell grep -v '^\s*\(//\|$$\)' $(PROJECT_DIR)/rtl/gsi_ifu.f))
export SDC_FILE      = $(PROJECT_DIR)/syn/pnr/gsi_unit.sdc

# unit parameters of the 8 KiB-bank build (rtl/build/full8k.f)
TCM_PARAMS := TCM_BANK_BYTES 8192
PARAMS_regs   := $(TCM_PARAMS)
PARAMS_ftg    := $(TCM_PARAMS) BTB_BANK_SETS 16
PARAMS_fetch  := $(TCM_PARAMS)
PARAMS_tcm    := $(TCM_PARAMS)
PARAMS_prefetch := $(TCM_PARAMS)
PARAMS_scrub  := $(TCM_PARAMS)
# Units past 40,000 cells at full size are laid out smaller. The FTG is about 77,000 cells with
# its BTB of 64 sets a bank, of which the BTB alone is about 55,000, so the FTG is laid out with 16
# sets a bank and the BTB alone with 32. The decompressor's 256-word dictionary is about 49,000
# cells, so it is laid out with 128 words.
PARAMS_btb    := SETS 32
PARAMS_decomp := DICT_DEPTH 128
export VERILOG_TOP_PARAMS = $(PARAMS_$(UNIT))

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
# The fetch side, loop control and the external port have about 1,600 to 3,900 port bits for few
# cells, so their cores are left sparse to give every pin a place on the edge. The TCM is mostly its
# eight macros, and at 30% its cells sat so thinly between them that the clock tree took eight
# levels and a register-to-port path of the loader's events missed setup, so its core is denser.
UTILIZATION_fetch  := 35
UTILIZATION_loop   := 20
UTILIZATION_xfetch := 35
UTILIZATION_tcm    := 35
UTILIZATION_icache := 40
UTILIZATION_scrub  := 30
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),50)
export CORE_ASPECT_RATIO = 1
# The cache's cells are spread thinner than the others': at 0.60 its router left 56 spacing and
# short violations after its last round.
DENSITY_icache := 0.50
export PLACE_DENSITY = $(or $(DENSITY_$(UNIT)),0.60)

# Hold is fixed with a small margin at the fast corner, where the flow checks it.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# per-corner timing, unrouted nets
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/unit_report.tcl
