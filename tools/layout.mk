# Layout, equivalence and gate-level simulation tool commands

LAYOUT_CORES ?= 4
LAYOUT_JOBS ?= 3
LAYOUT_SDC := syn/mdn_ftl_layout.sdc
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)

GATES_DIR := $(BUILD_DIR)/gates
GATES_TESTS ?= smoke rand_rw
GATES_SEED ?= 1
GATES_CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: pnr pnr-whole eqcheck eqcheck-whole gates $(addprefix gates-,$(GATES_TESTS))
.PHONY: $(addprefix pnr-,$(LAYOUT_UNITS)) $(addprefix eqcheck-,$(LAYOUT_UNITS))
.PHONY: $(addprefix synth-,$(LAYOUT_UNITS)) $(addprefix figures-,$(LAYOUT_UNITS)) figures-whole

# Stock flow with laypnr as its OpenROAD executable, for design $(1) from netlist $(2) in folder $(3).
# The flow runs serially (-j1): under the job server of make pnr it started steps before the
# files of earlier steps were written and stopped at the floorplan.
layout_flow = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(1) WORK_HOME=$(3) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(2) NUM_CORES=$(LAYOUT_CORES)

# Figures of the finished layout of design $(1) in folder $(2), also written to $(2)/figures.txt,
# against constraints $(3) if given, with options $(4)
define layout_figures
	@$(PYTHON) scripts/layout_figures.py --design $(1) --reports $(2)/reports/asap7/$(1)/base \
	  --logs $(2)/logs/asap7/$(1)/base --results $(2)/results/asap7/$(1)/base \
	  --sdc $(or $(3),$(LAYOUT_SDC)) --corners WC BC $(4) \
	  > $(2)/figures.txt; status=$$?; cat $(2)/figures.txt; exit $$status
endef

# Place and route design $(1) from netlist $(2) in folder $(3), from an empty folder, then print
# the figures of each corner against constraints $(4) if given, with figure options $(5)
define layout_run
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(2) || { echo "$(2) is missing"; exit 1; }
	@mkdir -p $(3)
	@rm -rf $(3)/results $(3)/reports $(3)/logs $(3)/objects $(3)/figures.txt
	@echo "layout of $(1) with laypnr, $(LAYOUT_CORES) cores, log in $(3)/flow.log"
	@start=$$(date +%s); $(call layout_flow,$(1),$(2),$(3)) > $(3)/flow.log 2>&1; status=$$?; \
	  echo "layout of $(1): flow ended with $$status after $$(( $$(date +%s) - start )) s"; \
	  grep -E '^(\[ERROR|Error|make.*Error)' $(3)/flow.log | head -20; \
	  if [ $$status -ne 0 ]; then exit 1; fi
	$(call layout_figures,$(1),$(3),$(4),$(5))
endef

# Every unit, LAYOUT_JOBS at once, then the verdict of each
pnr:
	@$(MAKE) --no-print-directory -k -j$(LAYOUT_JOBS) $(addprefix pnr-,$(LAYOUT_UNITS)); \
	  status=$$?; \
	  for unit in $(LAYOUT_UNITS); do \
	    verdict=$$(tail -1 $(PNR_DIR)/$$unit/figures.txt 2>/dev/null); \
	    echo "$$unit: $${verdict:-no figures}"; \
	  done; exit $$status

$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%: synth-%
	$(call layout_run,$*,$(UNIT_DIR)/$*/synth/$*.v,$(PNR_DIR)/$*)

# The whole block from the netlist of make synth
pnr-whole:
	$(call layout_run,$(TOP),$(abspath $(SYNTH_DIR)/$(TOP).v),$(PNR_DIR)/$(TOP))

# Top-level reset tree: the synchronizer and a branch to each unit's rst_ni pin, synthesized and
# laid out on a die the size of the block
RESET_TREE_TOP := mdn_reset_tree
RESET_TREE_SDC := syn/reset_tree/mdn_reset_tree.sdc
RESET_TREE_DIR := $(abspath $(BUILD_DIR)/reset_tree)

.PHONY: pnr-reset-tree figures-reset-tree
pnr-reset-tree:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call synth_run,$(RESET_TREE_DIR)/synth,$(RESET_TREE_TOP),$(RESET_TREE_TOP),rtl/cfg/default.f \
	  syn/reset_tree/reset_tree.f)
	$(call layout_run,$(RESET_TREE_TOP),$(RESET_TREE_DIR)/synth/$(RESET_TREE_TOP).v,$(PNR_DIR)/$(RESET_TREE_TOP),$(RESET_TREE_SDC),--reset-untimed)

figures-reset-tree:
	$(call layout_figures,$(RESET_TREE_TOP),$(PNR_DIR)/$(RESET_TREE_TOP),$(RESET_TREE_SDC),--reset-untimed)

# Figures of a finished layout again, without running it
$(addprefix figures-,$(LAYOUT_UNITS)): figures-%:
	$(call layout_figures,$*,$(PNR_DIR)/$*)

figures-whole:
	$(call layout_figures,$(TOP),$(PNR_DIR)/$(TOP))

# Equivalence of a netlist and its RTL, macros as black boxes. The checker refuses
# inputs in its working folder and paths through links, so the inputs go one folder below. Where
# the reference holds unknown values (an out-of-range index, say), any value of the netlist is
# taken there, because synthesis is free to pick one.
EQCHECK_DIR := $(abspath $(BUILD_DIR)/eqcheck)
EQCHECK_BUDGET_S ?= 3600
EQCHECK_THREADS ?= 3
EQCHECK_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
EQCHECK_EMPTY :=
EQCHECK_SPACE := $(EQCHECK_EMPTY) $(EQCHECK_EMPTY)
EQCHECK_COMMA := ,
EQCHECK_LIB_LIST := $(subst $(EQCHECK_SPACE),$(EQCHECK_COMMA)$(EQCHECK_SPACE),$(strip \
  $(foreach lib,$(EQCHECK_LIBS),'$(abspath $(lib))')))

# Check netlist $(2) of top $(1) against its RTL in folder $(4), with the synthesis stages $(3) as
# hints
define eqcheck_run
	@test -f $(2) || { echo "$(2) is missing"; exit 1; }
	@test -d $(3) || { echo "$(3) is missing, run synthesis first"; exit 1; }
	@rm -rf $(4) && mkdir -p $(4)/in
	@cp $(2) $(4)/in/net.v
	@cp -r $(3) $(4)/in/stages
	@echo "equivalence of $(1): writing the reference, $(SYNTH_BUILD) build"
	@gatesyn ref --top $(1) $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(foreach macro,$(MACROS),--blackbox $(macro)) --findings $(4)/in/findings.txt \
	  -o $(4)/in/ref.v -f rtl/cfg/$(SYNTH_BUILD).f -f $(RTL_LIST) \
	  > $(4)/ref.log 2>&1 || { cat $(4)/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(1)'"; \
	   echo "verilog_design2_top: '$(1)'"; \
	   echo "liberty_files: [$(EQCHECK_LIB_LIST)]"; \
	   echo "mode: replace"; \
	   if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(4)/in/findings.txt; \
	   then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(EQCHECK_THREADS)"; \
	   echo "budget_wall_s: $(EQCHECK_BUDGET_S)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; } > $(4)/job.yaml
	@echo "equivalence of $(1): checking, log in $(4)/eqcheck.log"
	@cd $(4) && start=$$(date +%s); eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	  tail -5 run.log; echo "equivalence of $(1): exit $$status after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ]; then echo "equivalence of $(1) not proved"; exit 1; fi; \
	  echo "equivalence of $(1) proved"
endef

# Every routed unit against its RTL, one after the other
eqcheck:
	@$(MAKE) --no-print-directory -k $(addprefix eqcheck-,$(LAYOUT_UNITS))

$(addprefix eqcheck-,$(LAYOUT_UNITS)): eqcheck-%:
	$(call eqcheck_run,$*,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(UNIT_DIR)/$*/synth/stages,$(EQCHECK_DIR)/$*)

# The netlist of make synth against the RTL of the whole block
eqcheck-whole:
	$(call eqcheck_run,$(TOP),$(SYNTH_DIR)/$(TOP).v,$(SYNTH_DIR)/stages,$(EQCHECK_DIR)/$(TOP))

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
