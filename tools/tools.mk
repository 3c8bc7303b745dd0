# Synthesis and simulation tool commands

# Simulator: one test run, filled in by scripts/run_tests.py
SIM_TEST_CMD := poppy sim --threads 1 --build-threads 1 --cache {cache} --stop-after-errors 100 -f rtl/cfg/{build}.f -f {files} --top {top} --seed {seed}

# Simulator: two-state random start of one module
SIM_RANDOM_STATE := --two-state=random:{seed} --two-state-module {module}

# Synthesis lint of one build: latches, loops and undriven or multiply driven nets are refused,
# and a warning fails the step too
define synth_lint
	@mkdir -p $(BUILD_DIR)/elab
	@echo "synthesis lint, $(1) build"
	@gatesyn --no-guess --run-record $(BUILD_DIR)/elab/$(1).json lint --top $(TOP) \
	  --rules chip --no-latches \
	  $(foreach macro,$(MACROS),--blackbox $(macro)) \
	  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
	  -f rtl/cfg/$(1).f -f $(RTL_LIST) > $(BUILD_DIR)/elab/$(1).log 2>&1; \
	  status=$$?; cat $(BUILD_DIR)/elab/$(1).log; \
	  if [ $$status -ne 0 ]; then echo "synthesis lint of $(1) ended with $$status"; exit 1; fi; \
	  if grep -i -E '^(warning|error)' $(BUILD_DIR)/elab/$(1).log > /dev/null; then \
	    echo "synthesis lint of $(1) has findings"; exit 1; fi
endef

# Presence of the tools on PATH
TOOL_COMMANDS := poppy gatesyn

# Simulator: compile and elaborate one test without running it
SIM_ELAB_CMD := poppy elab -f rtl/cfg/{build}.f -f {files} --top {top}

# Synthesis and timing of one build (SYNTH_BUILD, the default build unless named) at the slow
# corner, into $(1). $(2) names another top than TOP (a unit), $(3) the modules kept apart and
# $(4) other file lists than those of the build.
define synth_run
	@mkdir -p $(1)
	@echo "synthesis of $(or $(2),$(TOP)), $(SYNTH_BUILD) build, log in $(1)/synth.log"
	@gatesyn --run-record $(1)/run.json tools/synth.tcl $(or $(2),$(TOP)) $(1) $(SYNTH_SDC) \
	  "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" "$(SYNTH_LEFS)" \
	  "$(or $(4),rtl/cfg/$(SYNTH_BUILD).f $(RTL_LIST))" "$(SYNTH_DONT_USE)" \
	  "$(or $(3),$(SYNTH_UNITS))" \
	  > $(1)/synth.log 2>&1; \
	  status=$$?; grep -E '^(synthesis:|Note: \[FLOW-04[0-6]\]|ERROR|Warning)' $(1)/synth.log; \
	  if [ $$status -ne 0 ]; then echo "synthesis ended with $$status"; exit 1; fi
endef
