# Medan-FTL build

TOP := mdn_ftl
BUILDS := default proof wide narrow deep
RTL_LIST := rtl/mdn_ftl.f
MACRO_LIST := rtl/macro_models.f
MACRO_MODELS := $(shell grep -v '^//' $(MACRO_LIST))
MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_64x25 \
  fakeram7_256x34 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
LINT_WAIVERS := rtl/lint/verilator.vlt
MANIFEST := dv/tests/manifest.txt
LONG_MANIFEST := dv/tests/manifest_long.txt
KNOWN_ISSUES := doc/known_issues.rst
BUILD_DIR := build
PYTHON ?= python3
TESTS ?=
JOBS ?=
SEEDS ?=

# Synthesis at the ASAP7 slow corner, with the platform of the flow (FLOW_HOME)
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(foreach macro,$(MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_LEFS := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC := syn/mdn_ftl.sdc
SYNTH_UNITS := mdn_regs mdn_front mdn_map_arb mdn_mapc mdn_alloc mdn_parity mdn_sched mdn_meta \
  mdn_gc mdn_recon mdn_rebuild mdn_rd_route
SYNTH_BUILD ?= default
SYNTH_DIR ?= $(BUILD_DIR)/synth

# Units laid out one by one, each synthesized as its own top, largest first
LAYOUT_UNITS ?= mdn_gc mdn_sched mdn_front mdn_alloc mdn_parity mdn_mapc mdn_meta mdn_recon \
  mdn_regs mdn_rebuild mdn_map_arb
UNIT_DIR := $(abspath $(BUILD_DIR)/units)

include tools/tools.mk
include tools/layout.mk

# Compile Verilator's runtime library once for all models. It is the same in every model and
# took 11 of the 45 processor-seconds of a unit bench's model, so ccache keeps it, in the
# build folder.
VERILATOR_OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR := $(abspath $(BUILD_DIR))/ccache

# Verilator model of one testbench, built once and shared by the tests of its file list.
# Two-state values start random, so a random start needs only the reset option at run time.
# VERILATOR_JOBS threads verilate and compile each model, and the argument of verilator_build
# is the compiler's optimization of the model's fast code.
VERILATOR_JOBS ?= 2
verilator_build = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(VERILATOR_JOBS) -f rtl/cfg/{build}.f -f {files} \
  --top-module {top} -Mdir {dir} -o sim \
  -MAKEFLAGS "OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(VERILATOR_OBJCACHE)"
VERILATOR_BUILD := $(call verilator_build,-O1)
VERILATOR_RUN := {dir}/sim +verilator+seed+{seed}
VERILATOR_RANDOM_STATE := +verilator+rand+reset+2

# Coverage runs count lines, branches and cover points. A run goes on after an $error, so that a
# failing run still writes its coverage file, and the log still fails it. The runs of make
# coverage are chosen from the pool (make coverage-pool, then make coverage-select), and the
# top-level tests in Verilator are always among them.
COVERAGE_MANIFEST := dv/tests/manifest_coverage.txt
COVERAGE_POOL := dv/tests/manifest_coverage_pool.txt
COVERAGE_KEEP := ^vl_
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_POOL_DIR := $(BUILD_DIR)/coverage_pool
COVERAGE_CONFIG := dv/coverage/verilator.vlt
COVERAGE_REASONS := dv/coverage/reasons.txt
# Coverage models compile their fast code at -Og. Against -O1 that halved the compile of the
# top-level and scheduler models, and top-level runs took 12 to 16 % longer, with the same
# coverage files. At -O0 the scheduler's runs took seven times as long.
VERILATOR_COVERAGE_BUILD := $(call verilator_build,-Og) --coverage-line \
  --coverage-user $(COVERAGE_CONFIG)
VERILATOR_COVERAGE_RUN := $(VERILATOR_RUN) +verilator+error+limit+1000 \
  +verilator+coverage+file+{run}/coverage.dat

.PHONY: all lint elab test test-long coverage coverage-pool coverage-select coverage-reasons mutants
.PHONY: equiv-controls model synth formal clean check-tools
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
	  --random-state '$(SIM_RANDOM_STATE)' --verilator-build '$(VERILATOR_BUILD)' \
	  --verilator-run '$(VERILATOR_RUN)' --verilator-random-state '$(VERILATOR_RANDOM_STATE)' \
	  $(if $(TESTS),--filter '$(TESTS)') $(if $(JOBS),--jobs $(JOBS)) \
	  $(if $(SEEDS),--seeds '$(SEEDS)')

# Run the long tests, which stay out of CI
test-long:
	$(MAKE) test MANIFEST=$(LONG_MANIFEST)

# Line, branch and functional coverage in Verilator, written to doc/coverage.rst. The table is
# written even when a run fails, and the target fails then too.
define coverage_run
	@status=0; \
	$(PYTHON) scripts/run_tests.py --manifest $(1) --known $(KNOWN_ISSUES) \
	  --build-dir $(2) --command '$(SIM_TEST_CMD)' \
	  --random-state '$(SIM_RANDOM_STATE)' --verilator-build '$(VERILATOR_COVERAGE_BUILD)' \
	  --verilator-run '$(VERILATOR_COVERAGE_RUN)' \
	  --verilator-random-state '$(VERILATOR_RANDOM_STATE)' \
	  $(if $(JOBS),--jobs $(JOBS)) || status=1; \
	$(PYTHON) scripts/coverage.py --manifest $(1) --runs $(2) \
	  --reasons $(COVERAGE_REASONS) --merged $(2)/merged.dat \
	  --annotate $(2)/annotated --out $(3) $(4) || status=1; \
	exit $$status
endef

coverage:
	$(call coverage_run,$(COVERAGE_MANIFEST),$(COVERAGE_DIR),doc/coverage.rst, \
	  --pool $(COVERAGE_POOL))

# Every candidate run, with its table in the build folder
coverage-pool:
	$(call coverage_run,$(COVERAGE_POOL),$(COVERAGE_POOL_DIR),$(COVERAGE_POOL_DIR)/coverage.rst)

# Move the reasons whose text is now on one other line of its file, after an RTL change
coverage-reasons:
	$(PYTHON) scripts/coverage.py --reasons $(COVERAGE_REASONS) --move-reasons

# Choose the runs of make coverage from those of make coverage-pool
coverage-select:
	$(PYTHON) scripts/coverage_select.py --pool $(COVERAGE_POOL) --runs $(COVERAGE_POOL_DIR) \
	  --keep '$(COVERAGE_KEEP)' --out $(COVERAGE_MANIFEST)

# Mutants of the units whose own tests pass (deliberate test bugs on a copy)
mutants:
	$(PYTHON) scripts/mutants.py run --command '$(SIM_TEST_CMD)' --elab-command '$(SIM_ELAB_CMD)' \
	  $(if $(JOBS),--jobs $(JOBS))

# Negative controls of the mutant equivalence proofs, outside CI
equiv-controls:
	$(PYTHON) scripts/equiv_controls.py --build-dir $(BUILD_DIR)/equiv-controls \
	  $(if $(JOBS),--jobs $(JOBS))

# Protocol models, outside CI
model:
	@test -f model/run.sh || { echo "model/run.sh is missing"; exit 1; }
	bash model/run.sh

# Synthesize and time the default build at the slow corner, outside CI
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for file in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_LEFS); do \
	  test -f $$file || { echo "$$file is missing, set FLOW_HOME"; exit 1; }; \
	done
	$(call synth_run,$(SYNTH_DIR))
	$(PYTHON) scripts/netlist_summary.py --netlist $(SYNTH_DIR)/$(TOP).v --top $(TOP) \
	  --macros $(MACROS) --liberty $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) \
	  --out $(SYNTH_DIR)/summary.txt

# Synthesize one unit as its own top
$(addprefix synth-,$(LAYOUT_UNITS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call synth_run,$(UNIT_DIR)/$*/synth,$*,$*)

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
