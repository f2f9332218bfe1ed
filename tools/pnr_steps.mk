# Steps added to the stock flow's Makefile: gatesyn in place of its synthesis, and eqcheck of the
# routed netlist. Both read the flow's variables from the design's config.mk.

LEC_DIR = $(WORK_HOME)/lec/$(DESIGN_NICKNAME)
LEC_IN = $(LEC_DIR)/in
LEC_LIBS = $(WC_LIB_FILES)
LEC_BUDGET_S ?= 1800

.PHONY: pnr-synth pnr-lec

pnr-synth:
	rm -rf $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(OBJECTS_DIR) $(LEC_DIR)
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(OBJECTS_DIR) $(LEC_IN)
	SYNTH_GATESYN_STAGES=$(LEC_IN)/stages gatesyn --orfs -o $(RESULTS_DIR)/1_2_yosys.v \
		> $(LOG_DIR)/1_2_yosys.log 2>&1 || { tail -20 $(LOG_DIR)/1_2_yosys.log; exit 1; }
	cp $(SDC_FILE) $(RESULTS_DIR)/1_2_yosys.sdc
	gatesyn --orfs -ref $(LEC_IN)/ref.v > $(LOG_DIR)/1_2_reference.log 2>&1 \
		|| { tail -20 $(LOG_DIR)/1_2_reference.log; exit 1; }
	@! grep -E "SDC-002|FLOW-042" $(LOG_DIR)/1_2_yosys.log \
		|| { echo "$(DESIGN_NAME): constraints not applied or clock out of reach"; exit 1; }
	@grep -E "^\s*[0-9]+\s+[0-9.]+\s+cells$$" $(REPORTS_DIR)/synth_stat.txt | head -1 \
		| sed "s/^/$(DESIGN_NAME) synthesized: /"

# eqcheck refuses inputs in its own folder and paths through links, so it runs in LEC_DIR on copies
# one folder below.
pnr-lec:
	test -f $(RESULTS_DIR)/6_final.v || { echo "$(DESIGN_NAME): no routed netlist"; exit 1; }
	cp $(RESULTS_DIR)/6_final.v $(LEC_IN)/routed.v
	printf '%s\n' \
		"input_paths:" \
		"  - ['in/ref.v', 'in/ref.v.boxes']" \
		"  - ['in/routed.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$(DESIGN_NAME)'" \
		"verilog_design2_top: '$(DESIGN_NAME)'" \
		"liberty_files: [$(shell echo $(foreach lib,$(LEC_LIBS),'$(lib)') | sed 's/ /, /g')]" \
		"mode: replace" \
		"golden_x: free" \
		"coarse_cells: true" \
		"clock: ['i_clk']" \
		"hints: ['in/stages']" \
		"budget_wall_s: $(LEC_BUDGET_S)" \
		"threads: $(NUM_CORES)" \
		"report_json: 'lec.json'" \
		"log_file: 'lec.log'" > $(LEC_DIR)/job.yaml
	cd $(LEC_DIR) && eqcheck --config job.yaml > lec.out 2>&1; status=$$?; \
		echo "$$status" > $(LEC_DIR)/lec.status; \
		tail -3 $(LEC_DIR)/lec.out; \
		if [ $$status -ne 0 ]; then echo "$(DESIGN_NAME): equivalence not proved (exit $$status)"; exit 1; fi
