# Tool commands and options, included by the top-level Makefile

TOP ?= gsi_ifu
JOBS ?= $(shell nproc)

# lint
VERILATOR ?= verilator
SLANG ?= slang
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt
LINT_SLANG = $(SLANG) --quiet --top $(TOP) -Wextra -Werror

# elaboration check, with the SRAM macros as black boxes
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches \
	--ours syn/fakeram.sv --empty-blackboxes
ELAB_LOG_ERRORS = ^(Warning|ERROR)

# simulation, one test a call
SIM = tools/sim.sh

# synthesis at the slow corner
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/fakeram_256x128.lib \
	$(ASAP7_LIB_DIR)/fakeram7_256x32.lib \
	$(ASAP7_LIB_DIR)/fakeram7_64x256.lib
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(JOBS) \
	SYNTH_STAGES="$(SYNTH_STAGES)" gatesyn tools/synth.tcl

# An SDC line that can't be run is only a warning (SDC-002), and a clock out of reach only a note
# (FLOW-042), so the log is searched for both.
SYNTH_LOG_ERRORS = SDC-002|FLOW-042

# Gate-level simulation with the kit's functional cell models. The netlist starts unknown, because
# no register is given an initial value, and specify blocks are off, so there is no timing.
ASAP7_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v))
GLS = $(SIM) -nospecify --timescale 1ns/1ps --threads $(JOBS) --build-threads $(JOBS) \
	$(addprefix -v ,$(GLS_CELL_MODELS))

# Equivalence of the synthesized full design with its RTL, with the inner stages of the same run as
# hints and the macros compared at their pins. eqcheck refuses inputs in its own folder and paths
# through links, so it runs in the folder of the job on copies one folder below.
SYNTH_LEC_BUDGET_S ?= 3600
SYNTH_REF = gatesyn ref --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS))

# $(1): folder of the job, with the netlist, reference and stages in in/
define SYNTH_LEC
	printf '%s\n' \
		"input_paths:" \
		"  - ['in/ref.v', 'in/ref.v.boxes']" \
		"  - ['in/netlist.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$(TOP)'" \
		"verilog_design2_top: '$(TOP)'" \
		"liberty_files: [$(shell echo $(foreach lib,$(SYNTH_LIBS),'$(lib)') | sed 's/ /, /g')]" \
		"mode: replace" \
		"golden_x: free" \
		"coarse_cells: true" \
		"clock: ['i_clk']" \
		"hints: ['in/stages']" \
		"budget_wall_s: $(SYNTH_LEC_BUDGET_S)" \
		"threads: $(JOBS)" \
		"report_json: 'lec.json'" \
		"log_file: 'lec.log'" > $(1)/job.yaml
	cd $(1) && eqcheck --config job.yaml > lec.out 2>&1; status=$$?; echo "$$status" > lec.status; \
		tail -3 lec.out; \
		if [ $$status -ne 0 ]; then echo "synth-lec: equivalence not proved (exit $$status)"; exit 1; fi
endef

include tools/pnr.mk
