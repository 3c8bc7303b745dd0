# Medan-FTL build

TOP := mdn_ftl
BUILDS := default proof wide
RTL_LIST := rtl/mdn_ftl.f
MACRO_LIST := rtl/macro_models.f
MACRO_MODELS := $(shell grep -v '^//' $(MACRO_LIST))
MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
LINT_WAIVERS := rtl/lint/verilator.vlt
MANIFEST := dv/tests/manifest.txt
KNOWN_ISSUES := doc/known_issues.rst
BUILD_DIR := build
PYTHON ?= python3
TESTS ?=

include tools/tools.mk

.PHONY: all lint elab test mutants model formal clean check-tools
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Lint every build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "verilator lint, $* build"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/cfg/$*.f -f $(RTL_LIST) -f $(MACRO_LIST) \
	  --top-module $(TOP)
	@echo "slang lint, $* build"
	slang -q -Werror -f rtl/cfg/$*.f -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP)

# Read the whole design as synthesis does, macros as black boxes
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call synth_lint,$*)

# Run the test manifest in the simulator
test:
	$(PYTHON) scripts/run_tests.py --manifest $(MANIFEST) --known $(KNOWN_ISSUES) \
	  --build-dir $(BUILD_DIR)/test --command '$(SIM_TEST_CMD)' \
	  --random-state '$(SIM_RANDOM_STATE)' $(if $(TESTS),--filter '$(TESTS)')

# Mutants of the units whose own tests pass (deliberate test bugs on a copy)
mutants:
	$(PYTHON) scripts/mutants.py run --command '$(SIM_TEST_CMD)' --elab-command '$(SIM_ELAB_CMD)'

# Protocol models, outside CI
model:
	@test -f model/run.sh || { echo "model/run.sh is missing"; exit 1; }
	bash model/run.sh

# Proofs at the proof size
FORMAL_PROOFS ?=

formal:
	@command -v sby > /dev/null || { echo "sby is not on PATH"; exit 1; }
	bash formal/run.sh $(FORMAL_PROOFS)

check-tools:
	@for tool in verilator slang eqy yosys sby bitwuzla $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	  echo "found $$(command -v $$tool)"; \
	done

clean:
	rm -rf $(BUILD_DIR)
