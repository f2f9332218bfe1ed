# Greipstad-IFU checks and builds

SHELL := bash
.SHELLFLAGS := -eo pipefail -c

include tools/tools.mk

BUILDS := full nokeystream nodecomp tcmonly
RTL_LIST := rtl/gsi_ifu.f
OUT := build
MODELS := $(wildcard dv/murphi/*.m)

.PHONY: lint lint-list test regress elab mutants formal coverage synth model pnr clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# lint of every shipped build
lint: lint-list $(addprefix lint-,$(BUILDS))

lint-list:
	@missing=$$(for file in rtl/*.sv; do grep -qx "$$(basename $$file)" $(RTL_LIST) || echo $$file; done); \
		if [ -n "$$missing" ]; then echo "not in $(RTL_LIST):" $$missing; exit 1; fi

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*"
	$(LINT_VERILATOR) -F $(RTL_LIST) -f rtl/build/$*.f
	$(LINT_SLANG) -F $(RTL_LIST) -f rtl/build/$*.f

# simulation
test:
	python3 dv/run_tests.py --sim "$(SIM)" --jobs $(JOBS) --out $(OUT)/sim

# every seed of the top-level tests, outside CI
regress:
	python3 dv/run_tests.py --regress --sim "$(SIM)" --jobs $(JOBS) --out $(OUT)/regress

# elaboration as synthesis reads it
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)/elab
	@echo "elab $*"
	@$(ELAB) -F $(RTL_LIST) -f rtl/build/$*.f > $(OUT)/elab/$*.log 2>&1 \
		|| { cat $(OUT)/elab/$*.log; echo "elab $*: failed"; exit 1; }
	@if grep -E "$(ELAB_LOG_ERRORS)" $(OUT)/elab/$*.log; then echo "elab $*: warnings"; exit 1; fi

# Line, branch and cover-point coverage on Verilator. CI builds the full configuration alone,
# because four top-level builds do not fit the time that CI has on two cores (doc/test_plan.rst).
# COVERAGE_BUILDS="full nokeystream nodecomp tcmonly" measures every build.
COVERAGE_BUILDS ?= full
COVERAGE_SEEDS ?= 1

coverage:
	python3 scripts/coverage.py --sim "$(SIM)" --jobs $(JOBS) --out $(OUT)/coverage \
		--builds $(COVERAGE_BUILDS) --seeds $(COVERAGE_SEEDS)

# planted faults of the units listed in dv/mutants/units.txt
mutants:
	python3 scripts/mutants.py run --sim "$(SIM)" --jobs $(JOBS) --out $(OUT)/mutants

# proofs, one SymbiYosys job for each dv/formal/*.sby
formal:
	python3 scripts/formal.py --jobs $(JOBS) --out $(OUT)/formal

# full-size synthesis of the default build; SYNTH_BUILD names another build list (full8k)
SYNTH_BUILD ?= full

synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "synth: FLOW_HOME is not set, so the PDK libraries can't be found"; exit 1; fi
	@mkdir -p $(OUT)/synth
	$(SYNTH) $(TOP) syn/gsi_ifu.sdc $(OUT)/synth $(RTL_LIST) rtl/build/$(SYNTH_BUILD).f 2>&1 | tee $(OUT)/synth/synth.log
	@if grep -E "$(SYNTH_LOG_ERRORS)" $(OUT)/synth/synth.log; then echo "synth: constraints not applied or clock out of reach"; exit 1; fi

# Equivalence of the synthesized full design with its RTL, outside CI. It covers the glue logic of
# the top level, which no unit layout holds.
SYNTH_LEC_DIR = $(abspath $(OUT)/synth-lec)

.PHONY: synth-lec

synth-lec:
	@rm -rf $(SYNTH_LEC_DIR)
	@mkdir -p $(SYNTH_LEC_DIR)/in
	$(MAKE) synth SYNTH_STAGES=$(SYNTH_LEC_DIR)/in/stages SYNTH_SLACK_INFO=1
	cp $(OUT)/synth/$(TOP).v $(SYNTH_LEC_DIR)/in/netlist.v
	$(SYNTH_REF) -o $(SYNTH_LEC_DIR)/in/ref.v -F $(RTL_LIST) -f rtl/build/$(SYNTH_BUILD).f \
		> $(SYNTH_LEC_DIR)/ref.log 2>&1 || { tail -20 $(SYNTH_LEC_DIR)/ref.log; exit 1; }
	$(call SYNTH_LEC,$(SYNTH_LEC_DIR))

# protocol models, outside CI
model:
	@if [ -z "$(MODELS)" ]; then echo "model: no protocol model (dv/murphi/*.m) exists yet, so nothing was checked"; exit 1; fi
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (apt-get install rumur)"; exit 1; }
	@mkdir -p $(OUT)/model
	@for model in $(MODELS); do \
		name=$$(basename $$model .m); \
		echo "model $$name"; \
		rumur --output $(OUT)/model/$$name.c $$model; \
		cc -O2 -mcx16 -o $(OUT)/model/$$name $(OUT)/model/$$name.c -lpthread; \
		timeout 300 $(OUT)/model/$$name || { echo "model $$name: failed or ran past 5 minutes"; exit 1; }; \
	done

# Layout of the whole design, 8 KiB-bank build, outside CI. The flow synthesizes it, lays it out at
# both corners and proves the routed netlist equal to its RTL. The proof's result is left to the
# layout check, so that a failed proof still shows the layout's table. PNR_DESIGN is the short name
# that syn/pnr/config.mk gives the design.
PNR_DESIGN := ifu

# targets run once the layout passes, such as the gate-level simulation
PNR_AFTER ?= gls

pnr:
	@$(PNR_CHECK_TOOLS)
	$(PNR_SYNTH)
	$(PNR_LAYOUT)
	$(PNR_LEC) || true
	python3 scripts/check_layout.py $(OUT)/pnr $(PNR_DESIGN)
	$(if $(PNR_AFTER),$(MAKE) $(PNR_AFTER))

clean:
	rm -rf $(addprefix $(OUT)/,elab sim regress verilator mutants formal coverage synth model pnr gls)

# Gate-level simulation of the synthesized full build, outside CI. GLS_NETLIST and GLS_BUILD can
# name another netlist and the build list that it was synthesized from.
GLS_NETLIST ?= $(OUT)/synth/$(TOP).v
GLS_BUILD ?= full

.PHONY: gls

gls: $(GLS_NETLIST)
	@if [ -z "$(GLS_CELL_MODELS)" ]; then echo "gls: no cell models under FLOW_HOME, so the netlist can't be simulated"; exit 1; fi
	@mkdir -p $(OUT)/gls
	$(GLS) --work $(OUT)/gls/reset --top tb_gls_reset -F dv/gls/gls.f $(GLS_NETLIST) 2>&1 | tee $(OUT)/gls/reset.log
	@grep -qx "TEST gls_reset PASSED" $(OUT)/gls/reset.log || { echo "gls: reset check did not pass"; exit 1; }
	$(GLS) --work $(OUT)/gls/smoke --top tb_top -F dv/gls/gls.f -f rtl/build/$(GLS_BUILD).f $(GLS_NETLIST) \
		+TEST=smoke +SEED=1 2>&1 | tee $(OUT)/gls/smoke.log
	@grep -qx "TEST smoke PASSED" $(OUT)/gls/smoke.log || { echo "gls: smoke did not pass"; exit 1; }
	@if grep -E "^(ERROR|FATAL)" $(OUT)/gls/reset.log $(OUT)/gls/smoke.log; then echo "gls: errors in the logs"; exit 1; fi

$(OUT)/synth/$(TOP).v: $(wildcard rtl/*.sv) $(RTL_LIST) rtl/build/$(SYNTH_BUILD).f syn/gsi_ifu.sdc tools/synth.tcl
	$(MAKE) synth
