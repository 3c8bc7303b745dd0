# Layout, equivalence and gate-level simulation tool commands

LAYOUT_CORES ?= 4
LAYOUT_DIR ?= $(abspath $(BUILD_DIR)/pnr)
LAYOUT_RESULTS := $(LAYOUT_DIR)/results/asap7/$(TOP)/base
LAYOUT_REPORTS := $(LAYOUT_DIR)/reports/asap7/$(TOP)/base
LAYOUT_LOGS := $(LAYOUT_DIR)/logs/asap7/$(TOP)/base
LAYOUT_NETLIST := $(abspath $(SYNTH_DIR)/$(TOP).v)

# Stock flow with the router as its OpenROAD executable
LAYOUT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(LAYOUT_DIR) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST) \
  NUM_CORES=$(LAYOUT_CORES)

EQCHECK_DIR := $(BUILD_DIR)/eqcheck
EQCHECK_BUDGET_S ?= 3600

GATES_DIR := $(BUILD_DIR)/gates
GATES_TESTS ?= smoke rand_rw
GATES_SEED ?= 1
GATES_CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: pnr pnr-figures eqcheck gates $(addprefix gates-,$(GATES_TESTS))

# Place and route the synthesis netlist, then print the figures of each corner.
# The flow copies the netlist in its first stage, which no later make call needs, so that stage
# is marked old for every call after the first.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(LAYOUT_NETLIST) || { echo "$(LAYOUT_NETLIST) is missing, run make synth"; exit 1; }
	@mkdir -p $(LAYOUT_DIR)
	@echo "layout of $(TOP) with laypnr, $(LAYOUT_CORES) cores, log in $(LAYOUT_DIR)/flow.log"
	@rm -rf $(LAYOUT_DIR)/results $(LAYOUT_DIR)/reports $(LAYOUT_DIR)/logs $(LAYOUT_DIR)/objects
	@$(LAYOUT_FLOW) > $(LAYOUT_DIR)/flow.log 2>&1; status=$$?; \
	  grep -E '^(\[ERROR|Error|make.*Error)' $(LAYOUT_DIR)/flow.log | head -20; \
	  if [ $$status -ne 0 ]; then echo "layout flow ended with $$status"; exit 1; fi
	@$(MAKE) --no-print-directory pnr-figures

# Figures of a finished layout
pnr-figures:
	$(PYTHON) scripts/layout_figures.py --reports $(LAYOUT_REPORTS) --logs $(LAYOUT_LOGS) \
	  --sdc syn/mdn_ftl_layout.sdc --corners WC BC

# Equivalence of the synthesis netlist and the RTL, macros as black boxes. The checker refuses
# inputs in its working folder and paths through links, so the inputs go one folder below. Where
# the reference holds unknown values (an out-of-range index, say), any value of the netlist is
# taken there, because synthesis is free to pick one.
EQCHECK_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
EQCHECK_EMPTY :=
EQCHECK_SPACE := $(EQCHECK_EMPTY) $(EQCHECK_EMPTY)
EQCHECK_COMMA := ,
EQCHECK_LIB_LIST := $(subst $(EQCHECK_SPACE),$(EQCHECK_COMMA)$(EQCHECK_SPACE),$(strip \
  $(foreach lib,$(EQCHECK_LIBS),'$(abspath $(lib))')))

eqcheck:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "$(SYNTH_DIR)/$(TOP).v is missing, run make synth"; exit 1; }
	@test -d $(SYNTH_DIR)/stages || { echo "$(SYNTH_DIR)/stages is missing, run make synth"; exit 1; }
	@rm -rf $(EQCHECK_DIR) && mkdir -p $(EQCHECK_DIR)/in
	@cp $(SYNTH_DIR)/$(TOP).v $(EQCHECK_DIR)/in/net.v
	@cp -r $(SYNTH_DIR)/stages $(EQCHECK_DIR)/in/stages
	@echo "equivalence: writing the reference of $(TOP), $(SYNTH_BUILD) build"
	@gatesyn ref --top $(TOP) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(foreach macro,$(MACROS),--blackbox $(macro)) --findings $(EQCHECK_DIR)/in/findings.txt \
	  -o $(EQCHECK_DIR)/in/ref.v -f rtl/cfg/$(SYNTH_BUILD).f -f $(RTL_LIST) \
	  > $(EQCHECK_DIR)/ref.log 2>&1 || { cat $(EQCHECK_DIR)/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(TOP)'"; \
	   echo "verilog_design2_top: '$(TOP)'"; \
	   echo "liberty_files: [$(EQCHECK_LIB_LIST)]"; \
	   echo "mode: replace"; \
	   if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(EQCHECK_DIR)/in/findings.txt; \
	   then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQCHECK_BUDGET_S)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; } > $(EQCHECK_DIR)/job.yaml
	@echo "equivalence: checking, log in $(EQCHECK_DIR)/eqcheck.log"
	@cd $(EQCHECK_DIR) && start=$$(date +%s); eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	  tail -5 run.log; echo "equivalence: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ]; then echo "equivalence not proved"; exit 1; fi

# Top-level tests on the synthesis netlist with the macro and cell models, from unknown values.
# The random run is cut to a few commands, because the netlist simulates far slower than the RTL.
GATES_ARGS_rand_rw := +rand_commands=16 +rand_lbas=48

gates: $(addprefix gates-,$(GATES_TESTS))

$(addprefix gates-,$(GATES_TESTS)): gates-%:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "$(SYNTH_DIR)/$(TOP).v is missing, run make synth"; exit 1; }
	@mkdir -p $(GATES_DIR)
	@echo "gate-level test $*, log in $(GATES_DIR)/$*.log"
	@poppy sim --threads 1 -nospecify -f rtl/macro_models.f -f dv/tests/top/gates.f \
	  $(SYNTH_DIR)/$(TOP).v $(GATES_CELL_MODELS) --top tb --seed $(GATES_SEED) +test=$* \
	  $(GATES_ARGS_$*) > $(GATES_DIR)/$*.log 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q 'TEST PASSED' $(GATES_DIR)/$*.log \
	    && grep -q 'control outputs known after reset' $(GATES_DIR)/$*.log; then \
	    echo "gate-level test $* passed"; \
	  else \
	    tail -20 $(GATES_DIR)/$*.log; echo "gate-level test $* failed"; exit 1; \
	  fi
