SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
PYTHON ?= python3
BUILD := build
SEED ?= 1
INIT ?= unknown
ifeq ($(filter unknown random,$(INIT)),)
$(error INIT is unknown or random)
endif
TESTS ?=
TEST_TIMEOUT ?= 1800
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2

# SOURCES
# RTL_DIR takes the builds to a copy of rtl/ whose file lists name its own files.
RTL_DIR ?= rtl
RTL_F ?= $(RTL_DIR)/rcc.f
LAYOUT_F ?= $(RTL_DIR)/rcc_layout.f
MACROS_F := dv/macros.f
WAIVERS := rtl/lint_waivers.vlt
MACRO_FILES = $(shell cat $(MACROS_F))
MACRO_NAMES = $(basename $(notdir $(filter %/fakeram%,$(MACRO_FILES))))

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang elab test test-run mutants model synth clean
all: lint elab test

# LINT
VERILATOR_LINT := verilator --lint-only -Wall --Mdir $(BUILD)/lint $(WAIVERS)
SLANG_LINT := slang -Werror --error-limit=0 -q

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR_LINT) --top-module rcc_top -f $(RTL_F) -f $(MACROS_F)
	$(VERILATOR_LINT) --top-module rcc_top_layout -f $(LAYOUT_F) -f $(MACROS_F)

lint-slang:
	$(SLANG_LINT) --top rcc_top -f $(RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top rcc_top_layout -f $(LAYOUT_F) -f $(MACROS_F)

# ELABORATION
# Synthesis reads each build and refuses latches, combinational loops and
# undriven or multiply driven nets. Macros stay black boxes.
elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_CMD,rcc_top,$(RTL_F)) 2>&1 | tee $(BUILD)/elab/rcc_top.log
	$(call ELAB_CMD,rcc_top_layout,$(LAYOUT_F)) 2>&1 | tee $(BUILD)/elab/rcc_top_layout.log

# SIMULATION
# Top-level test modules run on the full build unless they set RCC_BUILD to
# layout or narrow. A unit test module in dv/unit/NAME runs on tb_NAME where
# its folder holds tb_NAME.sv, else on rcc_NAME, unless it names another top
# module in TOPLEVEL. The SystemVerilog files of its folder join the build.
TOP_TEST_FILES := $(sort $(wildcard dv/tests/test_*.py))
UNIT_TEST_FILES := $(sort $(wildcard dv/unit/*/test_*.py))
TEST_FILES := $(TOP_TEST_FILES) $(UNIT_TEST_FILES)
ifneq ($(TESTS),)
TEST_FILES := $(filter $(foreach test,$(TESTS),%/$(test).py),$(TEST_FILES))
endif

TEST_OUT := $(BUILD)/test
test_var = $(shell sed -n -E "s/^(COCOTB_)?$(2) *[:?]?= *[\"']?([A-Za-z0-9_]+).*/\2/p" $(1) | head -n 1)
unit_name = $(notdir $(patsubst %/,%,$(dir $(1))))
unit_top = $(or $(call test_var,$(1),TOPLEVEL),$(if $(wildcard $(dir $(1))tb_$(call unit_name,$(1)).sv),tb_,rcc_)$(call unit_name,$(1)))
test_build = $(or $(call test_var,$(1),RCC_BUILD),full)
test_top = $(if $(filter dv/unit/%,$(1)),$(call unit_top,$(1)),$(TOP_$(call test_build,$(1))))
test_sources = $(SOURCES_$(call test_build,$(1))) $(if $(filter dv/unit/%,$(1)),$(wildcard $(dir $(1))*.sv))
test_config = $(if $(filter dv/unit/%,$(1)),unit_$(call test_top,$(1)),$(call test_build,$(1)))
run_dir = $(TEST_OUT)/$(patsubst dv/%.py,%,$(1))

TOP_full := rcc_top
TOP_layout := rcc_top_layout
TOP_narrow := rcc_top_narrow
SOURCES_full := -f $(RTL_F) -f $(MACROS_F)
SOURCES_layout := -f $(LAYOUT_F) -f $(MACROS_F)
SOURCES_narrow := -f $(RTL_F) -f $(MACROS_F) dv/rcc_top_narrow.sv

COCOTB_ENV = PYGPI_PYTHON_BIN="$$(cocotb-config --python-bin)" \
	GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	COCOTB_RANDOM_SEED=$(SEED)

define test_rule
.PHONY: $(call run_dir,$(1))
$(call run_dir,$(1)):
	@rm -rf $$@ && mkdir -p $$@ $(BUILD)/sim/$(call test_config,$(1))
	@echo "simulate $(1) on $(call test_top,$(1))"
	@if [ -z "$(call test_top,$(1))" ]; then echo "$(1) names no TOPLEVEL" > $$@/sim.log; echo 1 > $$@/sim.rc; exit 0; fi
	@status=0; \
	$$(COCOTB_ENV) \
	COCOTB_TEST_MODULES=$(basename $(notdir $(1))) \
	COCOTB_TOPLEVEL=$(call test_top,$(1)) \
	COCOTB_RESULTS_FILE=$(abspath $(call run_dir,$(1)))/results.xml \
	PYTHONPATH=$(abspath dv):$(abspath $(dir $(1))) \
	RCC_BUILD=$(call test_build,$(1)) \
	timeout $(TEST_TIMEOUT) \
	$$(call SIM_CMD,$(call test_top,$(1)),$(call test_sources,$(1)),$(BUILD)/sim/$(call test_config,$(1))) \
	> $$@/sim.log 2>&1 || status=$$$$?; \
	echo $$$$status > $$@/sim.rc
endef
$(foreach file,$(TEST_FILES),$(eval $(call test_rule,$(file))))

test-run: $(foreach file,$(TEST_FILES),$(call run_dir,$(file)))

test: test-run
	$(PYTHON) dv/check_results.py --known dv/known_issues.txt \
		$(foreach file,$(TEST_FILES),$(call run_dir,$(file)))

# MUTANTS
# The rows of dv/mutants/mutants.csv are deliberate test bugs, each run on its
# own copy of rtl/. MUTANT_TESTS names the test modules, as paths under dv/,
# whose rows take part (empty for every row), and any row of theirs that is
# not killed, proved equivalent or waived fails.
MUTANT_TESTS ?= unit/ctx_store/test_ctx_store unit/rate_unit/test_rate_unit unit/path_sel/test_path_sel \
	unit/grant/test_grant_unit unit/tx_pacer/test_tx_pacer tests/test_pull tests/test_smoke \
	tests/test_registers
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 900

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
		--tests "$(MUTANT_TESTS)" --out $(BUILD)/mutants

# MODEL CHECKING
MODELS := $(basename $(notdir $(wildcard dv/murphi/*.m)))

model:
	@test -n "$(MODELS)" || { echo "no model in dv/murphi"; exit 1; }
	@mkdir -p $(BUILD)/model
	for model in $(MODELS); do \
		rumur --threads $(MODEL_THREADS) --pack-state off --deadlock-detection off \
			--output $(BUILD)/model/$$model.c dv/murphi/$$model.m; \
		cc -O2 -mcx16 -o $(BUILD)/model/$$model $(BUILD)/model/$$model.c -lpthread; \
		timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$model | tee $(BUILD)/model/$$model.log; \
		grep -q "No error found" $(BUILD)/model/$$model.log; \
	done

# SYNTHESIS
# The full build at the slow corner by default. SYNTH_TOP=rcc_top_layout with
# SYNTH_F=$(LAYOUT_F) gives the layout build.
SYNTH_TOP ?= rcc_top
SYNTH_F ?= $(RTL_F)
SYNTH_SDC ?= syn/rcc.sdc

synth:
	$(call SYNTH_CMD,$(SYNTH_TOP),$(SYNTH_F),$(SYNTH_SDC),$(BUILD)/synth/$(SYNTH_TOP))

clean:
	rm -rf $(BUILD)
