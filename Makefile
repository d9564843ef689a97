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
# A simulator run's wall-clock limit. The two long throughput runs take
# about 30 minutes each while the other runs share the cores.
TEST_TIMEOUT ?= 3600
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

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-run test-order coverage coverage-run mutants model formal synth \
	pnr eqcheck eqcheck-netlist gatesim clean
all: lint elab test

# LINT
VERILATOR_LINT := verilator --lint-only -Wall --Mdir $(BUILD)/lint $(WAIVERS)
SLANG_LINT := slang -Werror --error-limit=0 -q

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR_LINT) --top-module rcc_top -f $(RTL_F) -f $(MACROS_F)
	$(VERILATOR_LINT) --top-module rcc_top_layout -f $(LAYOUT_F) -f $(MACROS_F)

lint-slang:
	$(SLANG_LINT) --top rcc_top -f $(RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top rcc_top_layout -f $(LAYOUT_F) -f $(MACROS_F)

# Every RTL file must be exactly as Verible formats it.
RTL_SV := $(sort $(wildcard rtl/*.sv))

lint-format:
	@status=0; \
	for file in $(RTL_SV); do \
		verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "$$file differs from verible-verilog-format"; status=1; }; \
	done; \
	exit $$status

# ELABORATION
# Synthesis reads each build and refuses latches, combinational loops and
# undriven or multiply driven nets. Macros stay black boxes.
elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_CMD,rcc_top,$(RTL_F)) 2>&1 | tee $(BUILD)/elab/rcc_top.log
	$(call ELAB_CMD,rcc_top_layout,$(LAYOUT_F)) 2>&1 | tee $(BUILD)/elab/rcc_top_layout.log

# SIMULATION
# Top-level test modules run on the full build unless they set RCC_BUILD to
# layout or narrow, or list several builds in RCC_BUILDS (for example
# RCC_BUILDS = "layout full narrow"). Such a module runs once on every build
# listed, each its own simulator run. The first build listed is its main
# build, whose run folder is the module's own, and the run of another build
# takes the folder name with @ and the build appended (tests/test_x@full).
# make coverage runs the main build alone. Every run writes its build to
# build.txt in its folder, and the checkers name it beside a failure. Cases
# keep their module.case names on every build, so an entry of
# dv/known_issues.txt covers every build of its module. A unit test module in
# dv/unit/NAME runs on tb_NAME where its folder holds tb_NAME.sv, else on
# rcc_NAME, unless it names another top module in TOPLEVEL. The SystemVerilog
# files of its folder join the build. Test modules beside the proofs in
# dv/formal/NAME run the same way, and name their proof harness in TOPLEVEL.
TOP_TEST_FILES := $(sort $(wildcard dv/tests/test_*.py))
UNIT_TEST_FILES := $(sort $(wildcard dv/unit/*/test_*.py dv/formal/*/test_*.py))
TEST_FILES := $(TOP_TEST_FILES) $(UNIT_TEST_FILES)
ifneq ($(TESTS),)
TEST_FILES := $(filter $(foreach test,$(TESTS),%/$(test).py),$(TEST_FILES))
endif

TEST_OUT := $(BUILD)/test
BUILD_NAMES := full layout narrow
test_var = $(shell sed -n -E "s/^(COCOTB_)?$(2) *[:?]?= *[\"']?([A-Za-z0-9_]+).*/\2/p" $(1) | head -n 1)
test_list = $(shell sed -n -E "s/^$(2) *[:?]?= *[\"']([A-Za-z0-9_ ]+)[\"'].*/\1/p" $(1) | head -n 1)
unit_name = $(notdir $(patsubst %/,%,$(dir $(1))))
unit_top = $(or $(call test_var,$(1),TOPLEVEL),$(if $(wildcard $(dir $(1))tb_$(call unit_name,$(1)).sv),tb_,rcc_)$(call unit_name,$(1)))
# The builds of a test file are read once and kept in BUILDS_<file>.
read_builds = $(or $(call test_list,$(1),RCC_BUILDS),$(call test_var,$(1),RCC_BUILD),full)
test_builds = $(or $(BUILDS_$(1)),$(eval BUILDS_$(1) := $(call read_builds,$(1)))$(BUILDS_$(1)))
main_build = $(firstword $(call test_builds,$(1)))
# $(1) test file, $(2) build (the main build when empty)
run_build = $(or $(2),$(call main_build,$(1)))
test_top = $(if $(filter dv/unit/% dv/formal/%,$(1)),$(call unit_top,$(1)),$(TOP_$(call run_build,$(1),$(2))))
test_sources = $(SOURCES_$(call run_build,$(1),$(2))) $(if $(filter dv/unit/% dv/formal/%,$(1)),$(wildcard $(dir $(1))*.sv))
test_config = $(if $(filter dv/unit/% dv/formal/%,$(1)),unit_$(call test_top,$(1)),$(call run_build,$(1),$(2)))
test_path = $(patsubst dv/%.py,%,$(1))
run_name = $(call test_path,$(1))$(if $(filter-out $(call main_build,$(1)),$(call run_build,$(1),$(2))),@$(2))
run_dir = $(TEST_OUT)/$(call run_name,$(1),$(2))

$(foreach file,$(TEST_FILES),$(foreach build,$(call test_builds,$(file)),\
	$(if $(filter $(build),$(BUILD_NAMES)),,$(error $(file) names the build $(build), not one of $(BUILD_NAMES)))))
$(foreach file,$(TEST_FILES),$(if $(filter-out 1,$(foreach build,$(call test_builds,$(file)),\
	$(words $(filter $(build),$(call test_builds,$(file)))))),$(error $(file) lists a build twice)))

# PARTS
# A long module runs in parts, each a simulator run of its own beside the
# others. TEST_PARTS_module lists the parts, each a set of case names joined
# by +, and the module's own run takes every case that no part names. A part's
# results go to the module's run folder with a dot and the part appended, and
# its cases keep their module.case names.
TEST_PARTS_test_throughput := test_pacing+test_mark_latency test_throughput_one_class
TEST_PARTS_test_tx_pacer := test_stamp_alias test_one_link_bank test_all_flows_level1+test_one_time_bank
TEST_PARTS_test_tx_pacer_long := test_overflow test_level1_span test_restart_level1+test_setup_burst
TEST_PARTS_test_pacing_bank := test_crowded_slot_one_bank_flood
TEST_PARTS_test_alias := test_spacing_clamp test_wake_after_alias
TEST_PARTS_test_pacer_rules := test_far_times test_lag_boundary
TEST_PARTS_test_rate_churn := test_steady_rates+test_lone_fast_flows
TEST_PARTS_test_probe := test_post_behind_receive_burst
TEST_PARTS_test_rate_raise := test_high_rate_raises
TEST_PARTS_test_restart_flood := test_long_flood
TEST_PARTS_test_cascade_raise := test_modify_at_cascade test_ack_at_overflow_walk
TEST_PARTS_test_lone_rate := test_line_rate test_rate_sweep test_short_packets test_shared_line_rate
TEST_PARTS_test_receive_load := test_probe_ack_burst_latency
TEST_PARTS_test_restart_mix := test_raise_mix_at_cascades
TEST_PARTS_test_register_load := test_mtu_under_grants test_quantum_under_load test_hysteresis_under_load \
	test_sender_class_under_load test_bdp_write_against_posts test_grant_registers_under_load \
	test_max_lag_under_load
TEST_PARTS_test_time_base := test_large_steps
TEST_PARTS_test_timeout := test_rto_backoff+test_disarm_race test_incast_timeouts+test_rts_resend \
	test_incast_timeouts_loaded test_rto_wakes_with_data_in_flight+test_refresh_storm_one_bank

empty :=
space := $(empty) $(empty)
module_name = $(basename $(notdir $(1)))
module_parts = $(TEST_PARTS_$(call module_name,$(1)))
case_pattern = ($(subst $(space),|,$(strip $(subst +, ,$(1)))))
part_filter = \.$(call case_pattern,$(1))$$$$
rest_filter = $(if $(1),^(?!.*\.$(call case_pattern,$(1))$$$$))
# $(1) test file, $(2) output folder, $(3) builds (the main build when empty)
module_runs = $(foreach build,$(or $(3),$(call main_build,$(1))),$(2)/$(call run_name,$(1),$(build)) \
	$(foreach part,$(call module_parts,$(1)),$(2)/$(call run_name,$(1),$(build)).$(part)))

# Long runs start first, so that a parallel make ends sooner. TEST_LONG names
# the runs (module, or module.part, each with @build on a build other than
# the main one) that took 100 s or more in the simulator or under coverage,
# longest first, and long_first keeps that order. Other runs follow in the
# order of their files.
TEST_LONG := tests/test_throughput tests/test_throughput.test_throughput_one_class \
	tests/test_pacer_rules.test_far_times tests/test_time_base tests/test_time_base.test_large_steps \
	tests/test_alias tests/test_alias.test_wake_after_alias \
	tests/test_timeout_narrow tests/test_loopback unit/tx_pacer/test_tx_pacer_long.test_overflow \
	tests/test_pacing_slot unit/tx_pacer/test_tx_pacer_long tests/test_pacing_bank.test_crowded_slot_one_bank_flood \
	tests/test_pacing_bank tests/test_timeout.test_incast_timeouts_loaded tests/test_sender \
	unit/tx_pacer/test_tx_pacer_long.test_restart_level1+test_setup_burst tests/test_pacer_rules \
	tests/test_alias.test_spacing_clamp unit/tx_pacer/test_tx_pacer_long.test_level1_span tests/test_timeout \
	tests/test_pull unit/timer/test_timer tests/test_send_rules@full tests/test_send_rules@narrow tests/test_send_rules \
	tests/test_arbiter_corners@full tests/test_rate_churn@full tests/test_rate_churn@narrow tests/test_rate_churn \
	tests/test_rate_churn@full.test_steady_rates+test_lone_fast_flows tests/test_rate_churn@narrow.test_steady_rates+test_lone_fast_flows \
	tests/test_lone_rate@full.test_shared_line_rate tests/test_lone_rate@full.test_rate_sweep \
	tests/test_lone_rate@full.test_short_packets tests/test_lone_rate@full.test_line_rate \
	tests/test_lone_rate@narrow.test_shared_line_rate tests/test_lone_rate.test_shared_line_rate \
	tests/test_lone_rate@narrow.test_rate_sweep tests/test_lone_rate.test_rate_sweep \
	tests/test_lone_rate@narrow.test_short_packets tests/test_lone_rate.test_short_packets \
	tests/test_lone_rate@narrow.test_line_rate tests/test_lone_rate.test_line_rate \
	tests/test_restart_mix@full tests/test_restart_mix tests/test_restart_mix@narrow
# $(1) runs, $(2) output folder
long_first = $(foreach run,$(TEST_LONG),$(filter $(2)/$(run),$(1))) $(filter-out $(addprefix $(2)/,$(TEST_LONG)),$(1))
TEST_RUNS := $(call long_first,$(foreach file,$(TEST_FILES),\
	$(call module_runs,$(file),$(TEST_OUT),$(call test_builds,$(file)))),$(TEST_OUT))

TOP_full := rcc_top
TOP_layout := rcc_top_layout
TOP_narrow := rcc_top_narrow
SOURCES_full := -f $(RTL_F) -f $(MACROS_F)
SOURCES_layout := -f $(LAYOUT_F) -f $(MACROS_F)
SOURCES_narrow := -f $(RTL_F) -f $(MACROS_F) dv/rcc_top_narrow.sv

COCOTB_ENV = PYGPI_PYTHON_BIN="$$(cocotb-config --python-bin)" \
	GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	COCOTB_RANDOM_SEED=$(SEED) RCC_INIT=$(INIT)

# $(1) test file, $(2) run folder, $(3) build
SIM_RUN_test = $(call SIM_CMD,$(call test_top,$(1),$(3)),$(call test_sources,$(1),$(3)),$(BUILD)/sim/$(call test_config,$(1),$(3)))

# $(1) test file, $(2) run folder, $(3) case filter (empty for every case),
# $(4) SIM_RUN_ variant, $(5) prerequisite, $(6) build
define sim_rule
.PHONY: $(2)
$(2): $(5)
	@rm -rf $$@ && mkdir -p $$@ $(BUILD)/sim/$(call test_config,$(1),$(6))
	@echo $(6) > $$@/build.txt
	@echo "simulate $(2) on $(call test_top,$(1),$(6))"
	@if [ -z "$(call test_top,$(1),$(6))" ]; then echo "$(1) names no TOPLEVEL" > $$@/sim.log; echo 1 > $$@/sim.rc; exit 0; fi
	@status=0; \
	$$(COCOTB_ENV) \
	COCOTB_TEST_MODULES=$(call module_name,$(1)) \
	COCOTB_TEST_FILTER='$(3)' \
	COCOTB_TOPLEVEL=$(call test_top,$(1),$(6)) \
	COCOTB_RESULTS_FILE=$(abspath $(2))/results.xml \
	PYTHONPATH=$(abspath dv):$(abspath $(dir $(1))) \
	RCC_BUILD=$(6) \
	timeout $(TEST_TIMEOUT) \
	$$(call SIM_RUN_$(4),$(1),$(2),$(6)) \
	> $$@/sim.log 2>&1 || status=$$$$?; \
	echo $$$$status > $$@/sim.rc
endef
# $(1) test file, $(2) output folder, $(3) SIM_RUN_ variant, $(4) prerequisite,
# $(5) builds (the main build when empty)
module_rules = $(foreach build,$(or $(5),$(call main_build,$(1))),\
	$(eval $(call sim_rule,$(1),$(2)/$(call run_name,$(1),$(build)),$(call rest_filter,$(call module_parts,$(1))),$(3),$(4),$(build)))\
	$(foreach part,$(call module_parts,$(1)),\
		$(eval $(call sim_rule,$(1),$(2)/$(call run_name,$(1),$(build)).$(part),$(call part_filter,$(part)),$(3),$(4),$(build)))))
$(foreach file,$(TEST_FILES),$(call module_rules,$(file),$(TEST_OUT),test,,$(call test_builds,$(file))))

test-run: $(TEST_RUNS)

# The runs of TESTS in the order in which make starts them
test-order:
	@echo $(TEST_RUNS)

test: test-run
	$(PYTHON) dv/check_results.py --known dv/known_issues.txt $(TEST_RUNS)

# COVERAGE
# The test modules run again under Verilator with line and branch coverage,
# each on its main build, with one model per test configuration. dv/coverage_report.py merges the data
# and fails a file under rtl/ below COVERAGE_MIN percent of its lines or
# branches, the total below it, a module that did not run, and a cover point
# of COVERAGE_PLAN that its test did not hit. Exclusions go in
# COVERAGE_WAIVERS, each with its reason.
COV_OUT := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_WAIVERS := dv/coverage_waivers.vlt
COVERAGE_PLAN := dv/test_plan.rst
# The testbench sees the top level (--public-depth 1) and the signals below
# it that COVERAGE_PUBLIC lists, which a test that reads another must add.
# With every signal public (--public-flat-rw) Verilator could not optimize the
# model, and the runs that we compared took 1.2 to 2.9 times longer, with the
# same points hit.
COVERAGE_PUBLIC := dv/coverage_public.vlt
VERILATOR_COV = verilator -cc --exe --vpi --public-depth 1 --public-params --prefix Vtop -o Vtop \
	--coverage-line --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	-LDFLAGS "-Wl,-rpath,$$(cocotb-config --lib-dir) -L$$(cocotb-config --lib-dir) -lcocotbvpi_verilator" \
	$(COVERAGE_WAIVERS) $(COVERAGE_PUBLIC)
cov_build = $(COV_OUT)/build/$(call test_config,$(1))

# $(1) test file, $(2) run folder (on the main build)
SIM_RUN_coverage = $(call cov_build,$(1))/Vtop +verilator+coverage+file+$(abspath $(2))/coverage.dat

# $(1) a test file of the configuration
define cov_build_rule
.PHONY: $(call cov_build,$(1))
$(call cov_build,$(1)):
	@mkdir -p $$@
	@echo "build $(call test_top,$(1)) for coverage in $$@"
	$$(VERILATOR_COV) --Mdir $$@ --top-module $(call test_top,$(1)) $(call test_sources,$(1)) \
		$$$$(cocotb-config --share)/lib/verilator/verilator.cpp > $$@/verilate.log 2>&1 || \
		{ tail -n 20 $$@/verilate.log; exit 1; }
	$$(MAKE) -C $$@ -f Vtop.mk > $$@/compile.log 2>&1 || { tail -n 20 $$@/compile.log; exit 1; }
endef
COV_CONFIGS :=
$(foreach file,$(TEST_FILES),$(if $(filter $(call test_config,$(file)),$(COV_CONFIGS)),,\
	$(eval COV_CONFIGS += $(call test_config,$(file)))$(eval $(call cov_build_rule,$(file)))))
$(foreach file,$(TEST_FILES),$(call module_rules,$(file),$(COV_OUT)/test,coverage,$(call cov_build,$(file))))
COV_RUNS := $(call long_first,$(foreach file,$(TEST_FILES),$(call module_runs,$(file),$(COV_OUT)/test)),$(COV_OUT)/test)

coverage-run: $(COV_RUNS)

coverage: coverage-run
	$(PYTHON) dv/coverage_report.py --min $(COVERAGE_MIN) --known dv/known_issues.txt \
		--waivers $(COVERAGE_WAIVERS) --plan $(COVERAGE_PLAN) --out $(COV_OUT) $(COV_RUNS)

# MUTANTS
# The rows of dv/mutants/mutants.csv are deliberate test bugs, each run on its
# own copy of rtl/. MUTANT_TESTS names the test modules, as paths under dv/,
# whose rows take part (empty for every row), and any row of theirs that is
# not killed, proved equivalent or waived fails.
MUTANT_TESTS ?= unit/ctx_store/test_ctx_store unit/rate_unit/test_rate_unit unit/path_sel/test_path_sel \
	unit/grant/test_grant_unit unit/tx_pacer/test_tx_pacer tests/test_pull tests/test_smoke \
	tests/test_registers unit/timer/test_timer unit/ingress/test_ingress tests/test_timeout
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 900

# Under a parallel make the runner takes its slots from make, which the + of
# the recipe hands on, and MUTANT_JOBS only caps its simulator runs.
MUTANTS_CMD = $(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	--tests "$(MUTANT_TESTS)" --out $(BUILD)/mutants

mutants:
	+$(MUTANTS_CMD)

# CI
# CI runs the tests, the proofs, the coverage runs and the mutant rows in one
# parallel make, so that the cores which one step leaves idle take the runs of
# another. The long runs of the test and coverage steps start first, in the
# order of TEST_LONG and each coverage run after its build. Each step keeps
# its own check, and make -k lets the others finish when one fails.
CI_LONG := $(foreach run,$(TEST_LONG),$(filter $(COV_OUT)/test/$(run),$(COV_RUNS)) $(filter $(TEST_OUT)/$(run),$(TEST_RUNS)))

# The mutant rows start only once the coverage models of the top-level
# builds are built. Their runs take make's job slots as they free, and if
# they started first, the long coverage runs, whose builds finish later,
# would wait for slots until most rows were done.
CI_COV_BUILDS := $(sort $(foreach file,$(TOP_TEST_FILES),$(call cov_build,$(file))))

.PHONY: ci ci-long ci-mutants
ci-long: $(CI_LONG)

ci-mutants: | $(CI_COV_BUILDS)
	+$(MUTANTS_CMD)

ci: ci-long formal ci-mutants test coverage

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

# FORMAL PROOFS
# Every .sby under dv/formal runs all of its tasks. A task whose status is not
# PASS fails the target, so a failed, undecided, timed-out or broken proof
# never passes. The proofs are not part of CI yet.
FORMAL_SBY := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900
FORMAL_OUT := $(abspath $(BUILD)/formal)

formal:
	@test -n "$(FORMAL_SBY)" || { echo "no proof in dv/formal"; exit 1; }
	@mkdir -p $(FORMAL_OUT)
	@status=0; \
	for sby in $(FORMAL_SBY); do \
		name=$$(basename $$sby .sby); \
		folder=$$(dirname $$sby); \
		tasks=$$(cd $$folder && sby --dumptasks $$name.sby); \
		for task in $$tasks; do rm -f $(FORMAL_OUT)/$${name}_$$task/status; done; \
		(cd $$folder && timeout $(FORMAL_TIMEOUT) sby -f -j $(FORMAL_JOBS) \
			--prefix $(FORMAL_OUT)/$$name $$name.sby) > $(FORMAL_OUT)/$$name.log 2>&1 || true; \
		for task in $$tasks; do \
			run=$(FORMAL_OUT)/$${name}_$$task; \
			result=$$(cut -d ' ' -f 1 $$run/status 2>/dev/null || true); \
			seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $$run/logfile.txt 2>/dev/null | tail -n 1); \
			printf '%-32s %-8s %s s\n' "$$name $$task" "$${result:-NONE}" "$${seconds:-?}"; \
			[ "$$result" = PASS ] || status=1; \
		done; \
	done; \
	exit $$status

# SYNTHESIS
# The full build at the slow corner by default. SYNTH_TOP=rcc_top_layout with
# SYNTH_F=$(LAYOUT_F) gives the layout build.
SYNTH_TOP ?= rcc_top
SYNTH_F ?= $(RTL_F)
SYNTH_SDC ?= syn/rcc.sdc

synth:
	$(call SYNTH_CMD,$(SYNTH_TOP),$(SYNTH_F),$(SYNTH_SDC),$(BUILD)/synth/$(SYNTH_TOP))

# EQUIVALENCE
# Each unit of the layout build is synthesized alone at the layout
# configuration, and its netlist is proved equal to its RTL with the memory
# macros compared at their pins. Every unit runs, one after another, and the
# target fails unless each was proved. A time-out, an open proof or a missing
# result is a failure. eqcheck-netlist proves a netlist made elsewhere, such
# as a routed one, against its unit (EQ_UNIT, EQ_NETLIST, and optionally
# EQ_STAGES, the synthesis stages of that netlist, and EQ_NETLIST_TOP).
# The logic of the top between the units is proved as well, with every unit
# a black box in the reference and in the netlist alike. syn/unit_boxes.py
# writes the units' stand-ins and a file list that holds them. EQ_WIRING=
# leaves this run out.
EQ_UNITS ?= rcc_csr rcc_ingress rcc_ctx_store rcc_tx_pacer rcc_tx_arbiter rcc_grant_sched \
	rcc_grant_pacer rcc_path_sel rcc_timer
EQ_PARAMETER := Cfg=rcc_pkg::RccCfgLayout
EQ_OUT := $(BUILD)/eqcheck
EQ_RUNS := $(addprefix $(EQ_OUT)/,$(EQ_UNITS))
EQ_UNIT ?=
EQ_NETLIST ?=
EQ_STAGES ?=
EQ_NETLIST_TOP ?=
EQ_DIR ?= $(EQ_OUT)/netlist/$(EQ_UNIT)
EQ_WIRING ?= rcc_top_layout
EQ_WIRING_RUNS := $(addprefix $(EQ_OUT)/,$(EQ_WIRING))
EQ_BOX := rcc_unit_box
EQ_BOXED_UNITS := rcc_csr rcc_ingress rcc_ctx_store rcc_tx_pacer rcc_tx_arbiter rcc_grant_sched \
	rcc_grant_pacer rcc_path_sel rcc_timer

.PHONY: $(EQ_RUNS)
$(EQ_RUNS): $(EQ_OUT)/%:
	@rm -rf $@ && mkdir -p $@
	@echo "synthesize $* at the layout configuration"
	@start=$$(date +%s); \
	$(call NETLIST_CMD,$*,$(LAYOUT_F),$(SYNTH_SDC),$@/net,$(EQ_PARAMETER),$@/net/stages) || \
		{ echo "synthesis of $* failed ($@/net/synth.log)"; rm -f $@/net/$*.v; }; \
	echo $$(($$(date +%s) - start)) > $@/synth_seconds.txt
	@echo "prove $*"
	@$(call EQCHECK_CMD,$*,$@/net/$*.v,$@,--stages $@/net/stages) || true

.PHONY: $(EQ_WIRING_RUNS)
$(EQ_WIRING_RUNS): $(EQ_OUT)/%:
	@rm -rf $@ && mkdir -p $@
	@echo "synthesize $* with the units as black boxes"
	@start=$$(date +%s); \
	{ $(PYTHON) syn/unit_boxes.py --files $(LAYOUT_F) --out $@/boxes $(EQ_BOXED_UNITS) && \
		$(call NETLIST_CMD,$*,$@/boxes/boxes.f,$(SYNTH_SDC),$@/net,,$@/net/stages,$(EQ_BOX)); } || \
		{ echo "synthesis of $* failed ($@/net/synth.log)"; rm -f $@/net/$*.v; }; \
	echo $$(($$(date +%s) - start)) > $@/synth_seconds.txt
	@echo "prove $*"
	@$(call EQCHECK_BOXES_CMD,$*,$@/net/$*.v,$@,$@/boxes/boxes.f,$(EQ_BOX),--stages $@/net/stages) || true

eqcheck: $(EQ_RUNS) $(EQ_WIRING_RUNS)
	@status=0; \
	for run in $(EQ_RUNS) $(EQ_WIRING_RUNS); do \
		unit=$$(basename $$run); \
		result=$$(cat $$run/result.txt 2>/dev/null || echo "$$unit FAIL no result"); \
		echo "$$result synthesis=$$(cat $$run/synth_seconds.txt 2>/dev/null || echo ?)s"; \
		case "$$result" in "$$unit PASS "*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

eqcheck-netlist:
	@test -n "$(EQ_UNIT)" && test -n "$(EQ_NETLIST)" || { echo "eqcheck-netlist needs EQ_UNIT and EQ_NETLIST"; exit 1; }
	$(call EQCHECK_CMD,$(EQ_UNIT),$(EQ_NETLIST),$(EQ_DIR),$(if $(EQ_STAGES),--stages $(EQ_STAGES)) \
		$(if $(EQ_NETLIST_TOP),--netlist-top $(EQ_NETLIST_TOP)) $(EQCHECK_PHYSICAL_ARGS))

# GATE-LEVEL SIMULATION
# The layout build is synthesized to one netlist, which runs the test module
# of dv/gates on the ASAP7 cell models of the platform (used where they lie)
# and the macro models, with no delays or timing checks. Every register
# starts unknown. The test checks that each control output is known in every
# cycle after reset, and runs top-level tests against the model.
# GATE_NETLIST takes a netlist made elsewhere instead, and GATE_SOURCES=rtl
# runs the same test module on the RTL of the layout build. GATE_CASES runs
# some of the cases, in one simulator run from unknown state. Cases after the
# first start from the state that the one before left behind.
GATE_TEST := dv/gates/test_gates.py
GATE_CASES ?= test_reset_values test_grant_cut
GATE_OUT := $(BUILD)/gatesim
GATE_TOP := rcc_top_layout
GATE_NETLIST ?= $(GATE_OUT)/net/$(GATE_TOP).v
GATE_SOURCES ?= netlist
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_FILES_netlist := $(GATE_NETLIST) $(GATE_CELL_MODELS) -f $(MACROS_F)
GATE_FILES_rtl := $(SOURCES_layout)
GATE_RUN := $(GATE_OUT)/test/$(GATE_SOURCES)

.PHONY: gatesim-netlist
gatesim-netlist:
ifeq ($(GATE_SOURCES),netlist)
ifeq ($(GATE_NETLIST),$(GATE_OUT)/net/$(GATE_TOP).v)
	@rm -rf $(GATE_OUT)/net
	@echo "synthesize $(GATE_TOP)"
	$(call NETLIST_CMD,$(GATE_TOP),$(LAYOUT_F),$(SYNTH_SDC),$(GATE_OUT)/net,,)
endif
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST)"; exit 1; }
	@test -d $(GATE_CELL_DIR) || { echo "no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do test -f $$model || { echo "no cell model $$model"; exit 1; }; done
endif

# A run of the netlist takes far longer than one of the RTL, so it has its
# own time limit.
GATE_TIMEOUT ?= 10800
.PHONY: $(GATE_RUN)
$(GATE_RUN): gatesim-netlist
	@rm -rf $@ && mkdir -p $@ $(GATE_OUT)/cache
	@echo "simulate $@ on $(GATE_TOP) ($(GATE_SOURCES))"
	@status=0; start=$$(date +%s); \
	$(COCOTB_ENV) \
	COCOTB_TEST_MODULES=$(call module_name,$(GATE_TEST)) \
	COCOTB_TEST_FILTER='^$(call module_name,$(GATE_TEST))\.($(subst $(space),|,$(strip $(GATE_CASES))))$$' \
	COCOTB_TOPLEVEL=$(GATE_TOP) \
	COCOTB_RESULTS_FILE=$(abspath $@)/results.xml \
	PYTHONPATH=$(abspath dv):$(abspath $(dir $(GATE_TEST))) \
	RCC_BUILD=layout \
	timeout $(GATE_TIMEOUT) \
	$(call GATE_SIM_CMD,$(GATE_TOP),$(GATE_FILES_$(GATE_SOURCES)),$(GATE_OUT)/cache) \
	> $@/sim.log 2>&1 || status=$$?; \
	echo $$status > $@/sim.rc; \
	echo "$$(($$(date +%s) - start)) s" > $@/seconds.txt

# Every case asked for must have run to its end and passed. A case that is
# missing from the results or was skipped fails the target.
gatesim: $(GATE_RUN)
	$(PYTHON) dv/check_results.py $(GATE_RUN)
	@! grep -n '<skipped' $(GATE_RUN)/results.xml || { echo "FAIL a gate-level case was skipped"; exit 1; }
	@for case in $(GATE_CASES); do \
		grep -q "name=\"$$case\"" $(GATE_RUN)/results.xml || \
			{ echo "FAIL test_gates.$$case did not run"; exit 1; }; \
	done

# PLACE AND ROUTE
# Outside CI. Each unit of the layout build is synthesized with the layout
# configuration, taken through the stock flow ($(FLOW_HOME), platform asap7)
# under syn/layout.mk and syn/rcc.sdc, checked, and its routed netlist proved
# equal to its RTL by eqcheck-netlist with the stages of its own synthesis.
# Units run one at a time and in order of size, a failed unit
# does not stop the next, and syn/layout_report.py fails the target unless
# every unit routes, meets both corners and is proved.
PNR_UNITS ?= rcc_ingress rcc_grant_pacer rcc_path_sel rcc_tx_arbiter rcc_csr rcc_grant_sched rcc_ctx_store \
	rcc_timer rcc_tx_pacer
PNR_CFG := rcc_pkg::RccCfgLayout
PNR_OUT := $(abspath $(BUILD)/pnr)
PNR_FLOW_VARS = DESIGN_CONFIG=$(abspath syn/layout.mk) WORK_HOME=$(PNR_OUT) PNR_HOME=$(CURDIR)

pnr_results = $(PNR_OUT)/results/asap7/$(1)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(PYTHON) syn/layout_report.py --out $(PNR_OUT) $(PNR_UNITS) || status=1; \
	exit $$status

define pnr_rule
pnr-$(1):
	@rm -rf $(PNR_OUT)/$(1) $(PNR_OUT)/*/asap7/$(1)
	@mkdir -p $(PNR_OUT)/$(1) $(call pnr_results,$(1))
	@date +%s > $(PNR_OUT)/$(1)/start
	@echo "synthesize $(1)"
	@$$(call PNR_SYNTH_CMD,$(1),$(LAYOUT_F),syn/rcc.sdc,$(call pnr_results,$(1))/1_2_yosys.v,$(PNR_OUT)/$(1)/stages) || \
		{ tail -n 20 $(call pnr_results,$(1))/synth.log; exit 1; }
	@cp syn/rcc.sdc $(call pnr_results,$(1))/1_2_yosys.sdc
	@echo "place and route $(1), log in $(PNR_OUT)/$(1)/flow.log"
	@$$(call PNR_FLOW_CMD,finish,$(call pnr_results,$(1)),$(PNR_FLOW_VARS) PNR_UNIT=$(1) \
		PNR_NETLIST=$(call pnr_results,$(1))/1_2_yosys.v) > $(PNR_OUT)/$(1)/flow.log 2>&1 || \
		{ tail -n 20 $(PNR_OUT)/$(1)/flow.log; exit 1; }
	@date +%s > $(PNR_OUT)/$(1)/routed
	@echo "prove the routed netlist of $(1) equal to its RTL"
	@$(MAKE) --no-print-directory eqcheck-netlist EQ_UNIT=$(1) EQ_NETLIST=$(call pnr_results,$(1))/6_final.v \
		EQ_STAGES=$(PNR_OUT)/$(1)/stages EQ_DIR=$(PNR_OUT)/$(1)/equivalence
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rule,$(unit))))

clean:
	rm -rf $(BUILD)
