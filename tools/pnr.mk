# Layout of the whole design: synthesis, then laypnr under OpenROAD-flow-scripts, then eqcheck

PNR_THREADS ?= $(JOBS)
PNR_WORK = $(abspath $(OUT)/pnr)
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_DESIGN)/base
LAYPNR_EXE ?= $(shell command -v laypnr)

# The stock flow's Makefile, with the steps below added and laypnr in place of openroad. It runs its
# steps one at a time (-j1), because under a parallel make it stops with no rule for the floorplan
# SDC.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile -f $(abspath tools/pnr_steps.mk) \
	DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_THREADS) \
	OPENROAD_EXE=$(LAYPNR_EXE)

PNR_CHECK_TOOLS = for tool in gatesyn laypnr eqcheck; do \
	command -v $$tool > /dev/null || { echo "pnr: $$tool is not installed"; exit 1; }; done; \
	if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; fi

# Synthesis writes the netlist where the flow's own synthesis would, so make is told with -o that
# both files are up to date; otherwise the flow runs its own synthesis over them.
PNR_SYNTH = $(PNR_FLOW) pnr-synth
PNR_LAYOUT = $(PNR_FLOW) finish -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc
PNR_LEC = $(PNR_FLOW) pnr-lec
