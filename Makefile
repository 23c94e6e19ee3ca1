# bihamr-DDNP build and checks

.DEFAULT_GOAL := help
SHELL := /bin/bash

# Design
# The repository holds two blocks, the detector and the equalizer, each with its own top and
# file list. TOP picks the block that lint, elab and synth work on, and a module of the
# equalizer (bhr_jeq_*) selects the equalizer's list. Left at its default, lint and elab cover
# both blocks.
DDNP_TOP := bhr_ddnp
DDNP_RTL_LIST := rtl/bhr_ddnp.f
DDNP_MACROS := fakeregfile_64x64
DDNP_MODELS := $(sort $(wildcard dv/models/*.sv))
JEQ_TOP := bhr_jeq
JEQ_RTL_LIST := rtl/bhr_jeq.f
TOP := $(DDNP_TOP)
INCLUDES := rtl/lib
jeq_module = $(filter bhr_jeq bhr_jeq_%,$(1))
ifeq ($(call jeq_module,$(TOP)),)
RTL_LIST := $(DDNP_RTL_LIST)
MACROS := $(DDNP_MACROS)
MODELS := $(DDNP_MODELS)
else
RTL_LIST := $(JEQ_RTL_LIST)
MACROS :=
MODELS :=
endif
BLOCK_TOPS := $(if $(filter command line,$(origin TOP)),$(TOP),$(DDNP_TOP) $(JEQ_TOP))
WAIVERS := rtl/lint_waivers.vlt
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.vlt
SV_FILES = $(sort $(shell find rtl dv -name '*.sv'))

# Modules of the design, which start from a random state in simulation
list_modules = $(filter-out %_pkg,$(basename $(notdir $(filter %.sv,$(shell \
  sed -e 's://.*::' $(1) 2>/dev/null)))))
RTL_MODULES = $(call list_modules,$(RTL_LIST))

# Testbenches
# A testbench is built from its file list dv/*/NAME.f or dv/jeq/*/NAME.f. One under dv/jeq/
# tests the equalizer and is built with its list, every other one with the detector's.
bench_list = $(firstword $(wildcard dv/*/$(1).f dv/jeq/*/$(1).f))
jeq_bench = $(filter dv/jeq/%,$(call bench_list,$(1)))
bench_rtl_list = $(if $(call jeq_bench,$(1)),$(JEQ_RTL_LIST),$(DDNP_RTL_LIST))
bench_models = $(if $(call jeq_bench,$(1)),,$(DDNP_MODELS))
bench_modules = $(call list_modules,$(call bench_rtl_list,$(1)))

# Run settings
BUILD := build

SEED ?= 1
TEST_TIMEOUT ?= 600
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))
PYTHON ?= python3
STUDY_ARGS ?=
ACCURACY_ARGS ?=

# Units whose mutants run, every unit of the table when empty, and the block whose rows run, both
# blocks when empty
MUTANT_UNITS ?=
MUTANT_BLOCK ?=
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 600
MUTANT_PROOF_TIMEOUT ?= 1800

include tools/tools.mk
include dv/tests.mk
include dv/unit.mk
# The equalizer's lists add entries of the same form to JEQ_TESTS and JEQ_UNIT_TESTS
JEQ_TESTS :=
JEQ_UNIT_TESTS :=
include dv/jeq/tests.mk
include dv/jeq/unit.mk
include dv/jeq/acc/acc.mk
include dv/jeq/py/study.mk

ifeq ($(filter $(SIM),$(SIMULATORS)),)
$(error SIM=$(SIM) is not one of: $(SIMULATORS))
endif

comma := ,
empty :=
space := $(empty) $(empty)

# Fields of a test entry name:tbtop:plusargs
ALL_TESTS := $(strip $(TESTS) $(UNIT_TESTS) $(JEQ_TESTS) $(JEQ_UNIT_TESTS))
test_fields = $(subst :, ,$(1))
test_name = $(word 1,$(call test_fields,$(1)))
test_top = $(word 2,$(call test_fields,$(1)))
test_args = $(subst $(comma), ,$(subst $(space),:,$(wordlist 3,$(words \
  $(call test_fields,$(1))),$(call test_fields,$(1)))))
TEST_NAMES := $(foreach test,$(ALL_TESTS),$(call test_name,$(test)))
TEST_TOPS := $(sort $(foreach test,$(ALL_TESTS),$(call test_top,$(test))))

ifneq ($(words $(TEST_NAMES)),$(words $(sort $(TEST_NAMES))))
$(error a test name is listed twice in the test lists of dv/)
endif

SIM_DIR := $(BUILD)/sim/$(SIM)$(if $(COVERAGE),-coverage)
TEST_DIR := $(BUILD)/test/$(SIM)$(if $(COVERAGE),-coverage)
COVERAGE_DIR := $(BUILD)/coverage

.PHONY: help lint lint-verilator lint-slang lint-format lint-header format elab test regress \
  lint-verilator-block lint-slang-block elab-block \
  coverage formal formal-full formal-proofs formal-proofs-full formal-sim mutants probe study \
  accuracy accuracy-long adaptation synth pnr versions clean FORCE \
  equiv equiv-stages mutant-equiv gatesim gatereset gate-netlist

help:
	@echo "Targets:"
	@echo "  lint        Verilator -Wall, slang, the Verible format check and the register headers"
	@echo "  elab        synthesis elaboration: no latch, loop, undriven or multiply driven net"
	@echo "              (lint and elab cover $(BLOCK_TOPS), or the block of TOP)"
	@echo "  test        every test of dv/tests.mk, dv/unit.mk and dv/jeq/*.mk (SIM=$(SIM), JOBS=$(JOBS))"
	@echo "  test-NAME   one test"
	@echo "  regress     the all-features regression on SEEDS seeds from REGRESS_FIRST_SEED"
	@echo "  jeq-regress the equalizer's JEQ_REGRESS_TESTS (random, or all) on SEEDS seeds from"
	@echo "              JEQ_REGRESS_FIRST_SEED, running and frozen"
	@echo "  coverage    the detector's tests under Verilator: lines, branches and cover points"
	@echo "  formal      the proofs of formal/*.sby but those named *_full, then their harnesses"
	@echo "  formal-full every proof of formal/*.sby, then the harnesses (not in CI)"
	@echo "  mutants     every row of the mutant table, or those of MUTANT_BLOCK or MUTANT_UNITS"
	@echo "  probe       mutation probe of the control units (PROBE_ARGS, not in CI)"
	@echo "  study       the detector study"
	@echo "  accuracy    accuracy and erasure figures of the RTL (ACCURACY_ARGS)"
	@echo "  accuracy-long  the accuracy figures on 40 sectors of other seeds (not in CI)"
	@echo "  adaptation  adaptation figures of the RTL (ADAPTATION_ARGS)"
	@echo "  format      reformat rtl/ and dv/ in place"
	@echo "  versions    print the tool versions"
	@echo "  synth       synthesis of $(TOP) at the slow corner into $(BUILD)/synth (TOP=bhr_jeq or a"
	@echo "              bhr_jeq_* unit for the equalizer)"
	@echo "  pnr         layout of UNIT (PARAMS) or of every unit of PNR_LIST, at both corners"
	@echo "  equiv       equivalence of the routed UNIT (PARAMS) or of every unit of EQUIV_LIST"
	@echo "  gatesim     one top-level test on the synthesized netlist"
	@echo "  gatereset   reset of the synthesized netlist from an unknown start"
	@echo "Simulators (SIM): $(SIMULATORS)"

# Lint
lint: lint-verilator lint-slang lint-format lint-header

# Each block is linted by a make of its own, which selects its list from TOP
run_blocks = status=0; for top in $(BLOCK_TOPS); do \
  $(MAKE) --no-print-directory $(1) TOP=$$top || status=1; \
  done; exit $$status

lint-verilator:
	@$(call run_blocks,lint-verilator-block)

lint-verilator-block: $(RTL_LIST)
	@echo "Verilator lint of $(TOP)"
	$(lint_verilator_cmd)

lint-slang:
	@$(call run_blocks,lint-slang-block)

lint-slang-block: $(RTL_LIST)
	@echo "slang lint of $(TOP)"
	$(lint_slang_cmd)

lint-format:
	@echo "Format check of $(words $(SV_FILES)) files"
	@status=0; for file in $(SV_FILES); do \
	  $(format_check_cmd) $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; exit $$status

lint-header:
	@echo "Register headers against the specifications"
	$(PYTHON) sw/gen_regs.py --check
	$(PYTHON) sw/gen_jeq_regs.py --check

format:
	$(format_fix_cmd) $(SV_FILES)

# Elaboration
elab:
	@$(call run_blocks,elab-block)

elab-block: $(RTL_LIST)
	@mkdir -p $(BUILD)/elab
	@echo "Elaborating $(TOP) for synthesis"
	@set -o pipefail; $(elab_cmd) 2>&1 | tee $(BUILD)/elab/$(TOP).log

# Testbench builds
# A build always records its outcome, so that the tests of the other testbenches still run.
$(SIM_DIR)/%/build.status: $(DDNP_RTL_LIST) $(JEQ_RTL_LIST) FORCE
	@mkdir -p $(@D)
	@echo "Building $* ($(SIM))"
	@lists=($(wildcard dv/*/$*.f dv/jeq/*/$*.f)); \
	if [ $${#lists[@]} -ne 1 ]; then \
	  echo "no single file list dv/*/$*.f or dv/jeq/*/$*.f" > $@; \
	  echo "FAIL  build of $*: no single file list dv/*/$*.f or dv/jeq/*/$*.f"; \
	elif $(call sim_build_$(SIM),$*,$(@D),$(call bench_list,$*)) \
	    > $(@D)/build.log 2>&1; then \
	  echo ok > $@; \
	else \
	  echo "see $(@D)/build.log" > $@; \
	  echo "FAIL  build of $*, see $(@D)/build.log"; \
	  tail -n 20 $(@D)/build.log; \
	fi

# Test runs
define test_rule
$(TEST_DIR)/$(1).result: $(SIM_DIR)/$(2)/build.status FORCE
	@mkdir -p $(TEST_DIR)
	@tools/run_test.sh $(1) $(SIM_DIR)/$(2)/build.status $(TEST_DIR)/$(1).log $$@ \
	  $(TEST_TIMEOUT) '$(sim_fail_re_$(SIM))' -- \
	  $(call sim_run_$(SIM),$(2),$(SIM_DIR)/$(2),$(call bench_list,$(2)),$(3),$(abspath \
	  $(TEST_DIR)/$(1).dat))
endef
$(foreach test,$(ALL_TESTS),$(eval $(call test_rule,$(call test_name,$(test)),$(call \
  test_top,$(test)),$(call test_args,$(test)))))

# Summary of the listed results
# Arguments: test names, known issues. A known issue is reported on its own line and is counted
# in neither total, so its failure does not fail the run.
summarize = pass=0; fail=0; \
  for name in $(1); do \
    result=$$(head -n 1 $(TEST_DIR)/$$name.result 2>/dev/null || echo "no result"); \
    case " $(2) " in \
      *" $$name "*) \
        case "$$result" in \
          passed*) echo "known issue: $$name passed, take it off the list" ;; \
          *) echo "known issue: $$name failed" ;; \
        esac; \
        continue ;; \
    esac; \
    case "$$result" in \
      passed*) pass=$$((pass + 1)) ;; \
      *) fail=$$((fail + 1)); echo "failed: $$name ($$result)" ;; \
    esac; \
  done; \
  echo "$$pass passed, $$fail failed"; \
  [ $$fail -eq 0 ] && [ $$pass -gt 0 ]

test: $(RTL_LIST)
ifeq ($(TEST_NAMES),)
	@echo "No test is listed in the test lists of dv/"
	@echo "0 passed, 0 failed"
	@exit 1
else
	@echo "Running $(words $(TEST_NAMES)) tests of $(words $(TEST_TOPS)) testbenches" \
	  "($(SIM), $(JOBS) jobs, seed $(SEED))"
	@rm -f $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_NAMES)))
	@$(MAKE) --no-print-directory -j$(JOBS) \
	  $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_NAMES)))
	@$(call summarize,$(TEST_NAMES),$(KNOWN_ISSUE_TESTS))
endif

test-%: $(RTL_LIST)
	@if [ -z "$(filter $*,$(TEST_NAMES))" ]; then echo "No test named $*"; exit 1; fi
	@rm -f $(TEST_DIR)/$*.result
	@$(MAKE) --no-print-directory $(TEST_DIR)/$*.result
	@$(call summarize,$*)

# Regression seeds outside CI
# Each run is the regress test on its own seed, which also sets the random start state.
SEEDS ?= 10
REGRESS_FIRST_SEED ?= 1001
REGRESS_SEED_LIST = $(shell seq $(REGRESS_FIRST_SEED) $$(( $(REGRESS_FIRST_SEED) + $(SEEDS) - 1 )))
REGRESS_NAMES = $(addprefix regress_seed,$(REGRESS_SEED_LIST))
ifneq ($(filter regress,$(MAKECMDGOALS))$(REGRESS_RUN),)
$(foreach seed,$(REGRESS_SEED_LIST),$(eval $(let SEED,$(seed),$(call \
  test_rule,regress_seed$(seed),tb_top,+TEST=regress +SEED=$(seed)))))
endif

regress: $(RTL_LIST)
	@echo "Running the regression on $(SEEDS) seeds from $(REGRESS_FIRST_SEED) ($(SIM), $(JOBS) jobs)"
	@rm -f $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(REGRESS_NAMES)))
	@$(MAKE) --no-print-directory -j$(JOBS) REGRESS_RUN=1 \
	  $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(REGRESS_NAMES)))
	@$(call summarize,$(REGRESS_NAMES))

# Equalizer regression seeds outside CI
# Every test of JEQ_REGRESS_TESTS (or all, the classes of dv/jeq/tests.mk) runs on each seed, once
# with the LMS running and once frozen. The seed also sets the random start state of the design.
# lms_steps checks the LMS updates alone, so it has no frozen run, as in the list.
JEQ_REGRESS_TESTS ?= random
JEQ_REGRESS_FIRST_SEED ?= 2001
JEQ_REGRESS_ARGS ?= +SECTORS=60
jeq_test_classes = $(sort $(patsubst +TEST=%,%,$(filter +TEST=%,$(foreach \
  test,$(JEQ_TESTS),$(call test_args,$(test))))))
JEQ_REGRESS_CLASSES = $(if $(filter all,$(JEQ_REGRESS_TESTS)),$(jeq_test_classes),$(JEQ_REGRESS_TESTS))
JEQ_REGRESS_SEED_LIST = $(shell seq $(JEQ_REGRESS_FIRST_SEED) \
  $$(( $(JEQ_REGRESS_FIRST_SEED) + $(SEEDS) - 1 )))
jeq_regress_name = jeq_regress_$(1)_$(2)$(if $(3),_frozen)
JEQ_REGRESS_UNFROZEN := lms_steps
jeq_regress_frozen = $(filter-out $(JEQ_REGRESS_UNFROZEN),$(1))
JEQ_REGRESS_NAMES = $(foreach seed,$(JEQ_REGRESS_SEED_LIST),$(foreach \
  class,$(JEQ_REGRESS_CLASSES),$(call jeq_regress_name,$(class),$(seed)) $(if $(call \
  jeq_regress_frozen,$(class)),$(call jeq_regress_name,$(class),$(seed),frozen))))
ifneq ($(filter jeq-regress,$(MAKECMDGOALS))$(JEQ_REGRESS_RUN),)
ifneq ($(filter-out $(jeq_test_classes),$(JEQ_REGRESS_CLASSES)),)
$(error JEQ_REGRESS_TESTS names no test class of dv/jeq/tests.mk: $(filter-out \
  $(jeq_test_classes),$(JEQ_REGRESS_CLASSES)))
endif
$(foreach seed,$(JEQ_REGRESS_SEED_LIST),$(foreach class,$(JEQ_REGRESS_CLASSES),$(eval $(let \
  SEED,$(seed),$(call test_rule,$(call jeq_regress_name,$(class),$(seed)),tb_jeq,+TEST=$(class) \
  +SEED=$(seed) $(JEQ_REGRESS_ARGS)))) $(if $(call jeq_regress_frozen,$(class)),$(eval $(let \
  SEED,$(seed),$(call test_rule,$(call jeq_regress_name,$(class),$(seed),frozen),tb_jeq,+TEST=$(class) \
  +SEED=$(seed) $(JEQ_REGRESS_ARGS) +FREEZE))))))
endif

.PHONY: jeq-regress
jeq-regress: $(RTL_LIST)
	@echo "Running the equalizer regression: $(JEQ_REGRESS_CLASSES) on $(SEEDS) seeds from" \
	  "$(JEQ_REGRESS_FIRST_SEED), running and frozen ($(SIM), $(JOBS) jobs)"
	@rm -f $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(JEQ_REGRESS_NAMES)))
	@$(MAKE) --no-print-directory -j$(JOBS) JEQ_REGRESS_RUN=1 \
	  $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(JEQ_REGRESS_NAMES)))
	@$(call summarize,$(JEQ_REGRESS_NAMES),$(KNOWN_ISSUE_TESTS))

# Coverage
# Every test of the detector runs, and the figures are written even when one fails, but the target
# then fails. Stale exclusions stop the target before the tests, because they would hide other
# lines. The equalizer's tests and files are not part of these figures.
COVERAGE_LIMIT ?= 90
COVERAGE_UNHIT := dv/coverage_unhit.txt
# Build at most three coverage testbenches at once. The simulator needs up to 4.6 GB for tb_top
# alone and the compiler up to 3 GB for each of its pieces, and six builds at once ran out of
# 23 GB of memory.
COVERAGE_JOBS ?= $(shell echo $$(( $(JOBS) > 3 ? 3 : $(JOBS) )))
# A test's wall-clock limit under coverage
# The instrumented builds run the regression seeds about three times as long as the simulator
# of make test, and on two cores regress_c ran past the usual 600 s. The testbench's cycle
# watchdog still ends a test that hangs.
COVERAGE_TEST_TIMEOUT ?= 1800
COVERAGE_TESTS := $(foreach test,$(TESTS) $(UNIT_TESTS),$(call test_name,$(test)))
RTL_SOURCES = $(filter %.sv,$(shell sed -e 's://.*::' $(DDNP_RTL_LIST) 2>/dev/null))
COVERAGE_BENCHES = $(shell grep -rlw --include='*.sv' --include='*.svh' --exclude-dir=jeq \
  covergroup dv)
# The BMU's lines and branches are measured in tb_bmu alone. Its instances in tb_top and tb_lane
# are built without coverage points, because their counters made these two builds take most of
# the time of make coverage.
COVERAGE_CONFIG_tb_top := dv/coverage_bmu_off.vlt
COVERAGE_CONFIG_tb_lane := dv/coverage_bmu_off.vlt
# The coverage builds of the RLS and register block testbenches compile at -O0. Their tests run
# for under half a minute in all, while their builds at -O1 took two to four minutes each.
COVERAGE_CXX_OPT_tb_csr := -O0
COVERAGE_CXX_OPT_tb_rls := -O0
COVERAGE_CXX_OPT_tb_rls_math := -O0
# Design files that carry no points: the packages, the RAM wrapper, whose every instance is a
# macro model, and the tops of the design, the ingress and the lane, which only connect their units
# beside checkers that are excluded
COVERAGE_NO_POINTS = $(filter %_pkg.sv,$(RTL_SOURCES)) rtl/lib/bhr_ram_1r1w.sv rtl/bhr_ddnp.sv \
  rtl/bhr_ingress.sv rtl/bhr_lane.sv

.PHONY: coverage-tests
coverage-tests:
	@echo "Running $(words $(COVERAGE_TESTS)) tests of the detector" \
	  "($(SIM), $(JOBS) jobs, seed $(SEED))"
	@rm -f $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(COVERAGE_TESTS)))
	@$(MAKE) --no-print-directory -j$(JOBS) \
	  $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(COVERAGE_TESTS)))
	@$(call summarize,$(COVERAGE_TESTS),$(KNOWN_ISSUE_TESTS))

coverage:
	@rm -rf $(COVERAGE_DIR) $(BUILD)/test/verilator-coverage
	@mkdir -p $(COVERAGE_DIR)
	@$(call coverage_exclusions_cmd,$(COVERAGE_EXCLUSIONS))
	@$(MAKE) --no-print-directory coverage-tests SIM=verilator COVERAGE=1 JOBS=$(COVERAGE_JOBS) \
	  TEST_TIMEOUT=$(COVERAGE_TEST_TIMEOUT); \
	status=$$?; \
	data=($(BUILD)/test/verilator-coverage/*.dat); \
	if [ ! -f "$${data[0]}" ]; then echo "No coverage data was written"; exit 1; fi; \
	echo "Merging $${#data[@]} coverage files"; \
	$(call coverage_report_cmd,$(COVERAGE_DIR)/annotated,$(COVERAGE_DIR)/merged.dat,$(strip \
	  $(COVERAGE_DIR)/coverage.info),$${data[@]}) > $(COVERAGE_DIR)/annotate.log 2>&1 || { \
	  cat $(COVERAGE_DIR)/annotate.log; echo "verilator_coverage failed"; exit 1; }; \
	$(call coverage_lcov_cmd,$(COVERAGE_DIR)/coverage.info,$(COVERAGE_DIR)/design.info,$(strip \
	  $(COVERAGE_DIR)/lcov_list.txt),$(COVERAGE_DIR)/lcov_summary.txt,$(RTL_SOURCES)) || { \
	  cat $(COVERAGE_DIR)/design.info.log $(COVERAGE_DIR)/lcov_*.txt; echo "lcov failed"; exit 1; }; \
	set -o pipefail; $(call coverage_summary_cmd,$(COVERAGE_DIR)/merged.dat,$(strip \
	  $(COVERAGE_EXCLUSIONS)),$(RTL_SOURCES),$(COVERAGE_LIMIT),$(COVERAGE_UNHIT),$(strip \
	  $(COVERAGE_BENCHES)),$(COVERAGE_DIR)/lcov_list.txt,$(COVERAGE_DIR)/lcov_summary.txt,$(strip \
	  $(COVERAGE_NO_POINTS))) | tee $(COVERAGE_DIR)/summary.txt || status=1; \
	echo "Summary in $(COVERAGE_DIR)/summary.txt, annotated sources in $(COVERAGE_DIR)/annotated"; \
	exit $$status

# Mutants
mutants:
	$(PYTHON) dv/mutants/run.py --units '$(MUTANT_UNITS)' --block '$(MUTANT_BLOCK)' \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --proof-timeout $(MUTANT_PROOF_TIMEOUT) \
	  --sim $(SIM)

# Mutation probe of the control units, outside CI
PROBE_JOBS ?= 3
PROBE_ARGS ?=
.PHONY: probe
probe:
	$(PYTHON) dv/mutants/probe.py --jobs $(PROBE_JOBS) --sim $(SIM) $(PROBE_ARGS)

# Numerical model
STUDY_JOBS ?= 3
study:
	$(PYTHON) dv/py/study.py --out $(BUILD)/study --jobs $(STUDY_JOBS) $(STUDY_ARGS)

# Accuracy and erasure figures of the RTL
ACC_DIR := $(BUILD)/accuracy
ACC_SIM_DIR := $(BUILD)/acc_sim
accuracy: $(RTL_LIST)
	@mkdir -p $(ACC_SIM_DIR)
	@echo "make accuracy: building tb_accuracy ($(SIM))"
	@$(call sim_build_$(SIM),tb_accuracy,$(ACC_SIM_DIR),dv/acc/tb_accuracy.f) \
	  > $(ACC_SIM_DIR)/build.log 2>&1 || { tail -n 20 $(ACC_SIM_DIR)/build.log; \
	  echo "make accuracy: FAILED, tb_accuracy did not build"; exit 1; }
	@$(PYTHON) dv/acc/run_accuracy.py --out $(ACC_DIR) --log $(ACC_SIM_DIR)/sim.log \
	  --timeout $(TEST_TIMEOUT) --fail-pattern '$(sim_fail_re_$(SIM))' $(ACCURACY_ARGS) -- \
	  $(call sim_run_$(SIM),tb_accuracy,$(ACC_SIM_DIR),dv/acc/tb_accuracy.f,@PLUSARGS@)

# Accuracy on 40 sectors of their own seeds (3100 to 3139) and 16 white-noise sectors a set, outside CI
# The simulation of 44 sectors takes several times the test limit, so it gets its own.
ACCURACY_LONG_ARGS ?= --sectors 40 --seed 3100 --white-sectors 16 --white-seed 3400
ACCURACY_LONG_TIMEOUT ?= 5400
accuracy-long: $(RTL_LIST)
	@$(MAKE) --no-print-directory accuracy ACC_DIR=$(BUILD)/accuracy-long \
	  ACC_SIM_DIR=$(BUILD)/acc_long_sim TEST_TIMEOUT=$(ACCURACY_LONG_TIMEOUT) \
	  ACCURACY_ARGS="--name accuracy-long $(ACCURACY_LONG_ARGS) $(ACCURACY_ARGS)"

# Adaptation figures of the RTL
ADAPT_DIR := $(BUILD)/adaptation
ADAPT_SIM_DIR := $(BUILD)/adapt_sim
ADAPTATION_ARGS ?=
adaptation: $(RTL_LIST)
	@mkdir -p $(ADAPT_SIM_DIR)
	@echo "make adaptation: building tb_adapt ($(SIM))"
	@$(call sim_build_$(SIM),tb_adapt,$(ADAPT_SIM_DIR),dv/adapt/tb_adapt.f) \
	  > $(ADAPT_SIM_DIR)/build.log 2>&1 || { tail -n 20 $(ADAPT_SIM_DIR)/build.log; \
	  echo "make adaptation: FAILED, tb_adapt did not build"; exit 1; }
	@$(PYTHON) dv/adapt/run_adaptation.py --out $(ADAPT_DIR) --log $(ADAPT_SIM_DIR)/sim.log \
	  --timeout $(TEST_TIMEOUT) --fail-pattern '$(sim_fail_re_$(SIM))' $(ADAPTATION_ARGS) -- \
	  $(call sim_run_$(SIM),tb_adapt,$(ADAPT_SIM_DIR),dv/adapt/tb_adapt.f,@PLUSARGS@)

# Formal proofs
# Every task of every .sby file in formal/ must pass within the time limit of its file. The proof
# harnesses then run in the simulator with random stimulus, where the same properties are
# concurrent assertions.
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_SBY = $(sort $(wildcard formal/*.sby))
FORMAL_SIM_DIR := $(FORMAL_DIR)/sim/$(SIM)
FORMAL_TESTS := formal_lane_acs:tb_lane_acs_check:+cycles=200000 \
  formal_merge:tb_merge_check:+cycles=200000 \
  formal_rls_issue:tb_rls_issue_check:+cycles=200000 \
  formal_coef:tb_coef_check:+cycles=200000 \
  formal_rls_cand:tb_rls_cand_check:+cycles=200000 \
  formal_jeq_window:tb_jeq_window_check:+cycles=200000 \
  formal_jeq_frame:tb_jeq_frame_check:+cycles=200000
FORMAL_TEST_NAMES := $(foreach test,$(FORMAL_TESTS),$(call test_name,$(test)))

formal: formal-proofs formal-sim
formal-full: formal-proofs-full formal-sim

# Tasks named *_full are left out of CI
formal-proofs formal-proofs-full:
	@if [ -z "$(FORMAL_SBY)" ]; then echo "No .sby file in formal/"; exit 1; fi
	@SBY=$(SBY) formal/run_proofs.sh $(FORMAL_DIR)/proofs $(FORMAL_JOBS) \
	  $(if $(filter formal-proofs-full,$@),full,ci) $(FORMAL_SBY)

define formal_sim_rule
$(FORMAL_SIM_DIR)/$(1).result: $(RTL_LIST) FORCE
	@mkdir -p $(FORMAL_SIM_DIR)/$(2)
	@echo "Building $(2) ($(SIM))"
	@if $(call sim_build_$(SIM),$(2),$(FORMAL_SIM_DIR)/$(2),formal/$(2).f) \
	    > $(FORMAL_SIM_DIR)/$(2)/build.log 2>&1; then \
	  echo ok > $(FORMAL_SIM_DIR)/$(2)/build.status; \
	else \
	  echo "see $(FORMAL_SIM_DIR)/$(2)/build.log" > $(FORMAL_SIM_DIR)/$(2)/build.status; \
	fi
	@tools/run_test.sh $(1) $(FORMAL_SIM_DIR)/$(2)/build.status $(FORMAL_SIM_DIR)/$(1).log $$@ \
	  $(TEST_TIMEOUT) '$(sim_fail_re_$(SIM))' -- \
	  $(call sim_run_$(SIM),$(2),$(FORMAL_SIM_DIR)/$(2),formal/$(2).f,$(3),$(abspath \
	  $(FORMAL_SIM_DIR)/$(1).dat))
endef
$(foreach test,$(FORMAL_TESTS),$(eval $(call formal_sim_rule,$(call test_name,$(test)),$(call \
  test_top,$(test)),$(call test_args,$(test)))))

formal-sim:
	@rm -f $(addprefix $(FORMAL_SIM_DIR)/,$(addsuffix .result,$(FORMAL_TEST_NAMES)))
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) \
	  $(addprefix $(FORMAL_SIM_DIR)/,$(addsuffix .result,$(FORMAL_TEST_NAMES)))
	@pass=0; fail=0; \
	for name in $(FORMAL_TEST_NAMES); do \
	  result=$$(head -n 1 $(FORMAL_SIM_DIR)/$$name.result 2>/dev/null || echo "no result"); \
	  case "$$result" in \
	    passed*) pass=$$((pass + 1)) ;; \
	    *) fail=$$((fail + 1)); echo "failed: $$name ($$result)" ;; \
	  esac; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# Equivalence of the routed units
# Each unit of the layout list is proved against its RTL from the routed netlist of make pnr. A
# list entry is a module with its parameters after a colon, separated by commas.
EQUIV_LIST ?= $(if $(PNR_LIST),$(PNR_LIST),bhr_csr bhr_lane_acs bhr_lane_acs:CHAINED=1 \
  bhr_lane_acs:BACKWARD=1 bhr_lane_acs:BACKWARD=1,CHAINED=1 bhr_lane_llr bhr_lane_ctrl \
  bhr_ingress bhr_bmu:PATTERNS=16 bhr_merge bhr_coef bhr_rls_gain bhr_rls_pupdate bhr_rls)
EQUIV_ROOT := $(BUILD)/equiv
EQUIV_LAYOUT_ROOT ?= $(BUILD)/pnr
UNIT ?=
PARAMS ?=
EQUIV_TAG = $(UNIT)$(if $(strip $(PARAMS)),-$(subst $(space),-,$(subst =,,$(strip $(PARAMS)))))
EQUIV_LAYOUT = $(EQUIV_LAYOUT_ROOT)/$(EQUIV_TAG)
EQUIV_ROUTED = $(EQUIV_LAYOUT)/results/asap7/$(UNIT)/base/6_final.v
# EQUIV_FROM=synth proves the netlist of synthesis instead, for units that are not laid out.
# EQUIV_RESET=1 compares the two designs only from reset.
EQUIV_FROM ?= layout
EQUIV_RESET ?=
# Units whose RTL reads past the end of an array, which leaves the value open. Their proofs let
# such an x take the value that the netlist gives (EQUIV_X_ANY).
EQUIV_X_UNITS ?= bhr_merge
EQUIV_X_ANY ?= $(if $(filter $(UNIT),$(EQUIV_X_UNITS)),1)
EQUIV_NOTES = $(if $(filter 1,$(EQUIV_RESET)),$(comma) from reset)$(if $(filter \
  1,$(EQUIV_X_ANY)),$(comma) x of the RTL as any value)
EQUIV_DIR = $(EQUIV_ROOT)/$(EQUIV_TAG)$(if $(filter synth,$(EQUIV_FROM)),-synth)
# Modules that the layout places as parts stay boxes, and are proved as units of their own
EQUIV_PARTS = $(PNR_PARTS_$(UNIT))
EQUIV_NETLIST = $(if $(filter synth,$(EQUIV_FROM)),$(EQUIV_DIR)/synth/$(UNIT).v,$(EQUIV_ROUTED))

equiv:
ifeq ($(UNIT),)
	@failed=(); \
	for entry in $(EQUIV_LIST); do \
	  unit=$${entry%%:*}; params=; \
	  if [ "$$unit" != "$$entry" ]; then params=$${entry#*:}; params=$${params//,/ }; fi; \
	  $(MAKE) --no-print-directory equiv UNIT=$$unit PARAMS="$$params" || failed+=("$$entry"); \
	done; \
	for entry in $(EQUIV_LIST); do \
	  tag=$${entry//=/}; tag=$${tag/:/-}; tag=$${tag//,/-}; \
	  result=$(EQUIV_ROOT)/$$tag$(if $(filter synth,$(EQUIV_FROM)),-synth).result; \
	  printf '%-36s %s\n' "$$entry" "$$(cat $$result 2>/dev/null || echo 'no result')"; \
	done; \
	echo "Proofs: $(words $(EQUIV_LIST)) run, $${#failed[@]} failed $${failed[*]}"; \
	[ $${#failed[@]} -eq 0 ]
else
	@mkdir -p $(EQUIV_ROOT)
	@rm -f $(EQUIV_DIR).result
	@if [ "$(EQUIV_FROM)" != synth ] && [ ! -f $(EQUIV_ROUTED) ]; then \
	  echo "make equiv: no routed netlist $(EQUIV_ROUTED), run make pnr UNIT=$(UNIT)" \
	    "PARAMS='$(PARAMS)' first"; \
	  echo "failed: no routed netlist" > $(EQUIV_DIR).result; exit 1; fi
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in
	@echo "Equivalence of $(UNIT) $(PARAMS) in $(EQUIV_DIR)"
	@echo "Synthesizing $(UNIT) again with its inner stages"
	@$(MAKE) --no-print-directory equiv-stages TOP=$(UNIT) SYNTH_PARAMS='$(PARAMS)' SYNTH_UNITS= \
	  SYNTH_BLACKBOXES='$(EQUIV_PARTS)' SYNTH_DIR=$(EQUIV_DIR)/synth \
	  STAGES_DIR=$(EQUIV_DIR)/in/stages > $(EQUIV_DIR)/synth.log 2>&1 || { \
	  tail -n 20 $(EQUIV_DIR)/synth.log; echo "make equiv: synthesis of $(UNIT) failed"; \
	  echo "failed: synthesis" > $(EQUIV_DIR).result; exit 1; }
	@if [ "$(EQUIV_FROM)" = synth ]; then \
	  echo "The netlist of synthesis is proved, not a routed one"; \
	elif cmp -s $(EQUIV_DIR)/synth/$(UNIT).v $(EQUIV_LAYOUT)/synth/$(UNIT).v; then \
	  echo "The netlist is the one that was laid out"; \
	else \
	  echo "Note: the netlist differs from $(EQUIV_LAYOUT)/synth/$(UNIT).v, so the stages guide" \
	    "the proof less"; \
	fi
	@echo "Writing the reference of $(UNIT)"
	@$(call equiv_ref_cmd,$(UNIT),$(PARAMS),$(EQUIV_DIR)/in/ref.v,$(strip \
	  $(EQUIV_DIR)/findings.txt),$(EQUIV_PARTS)) > $(EQUIV_DIR)/ref.log 2>&1 || { \
	  tail -n 20 $(EQUIV_DIR)/ref.log; \
	  echo "make equiv: the reference of $(UNIT) was refused"; \
	  echo "failed: reference" > $(EQUIV_DIR).result; exit 1; }
	@grep -E '$(equiv_findings_re)' $(EQUIV_DIR)/findings.txt | sed 's/^/Finding: /' || true
	@cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v
	@$(call equiv_job_cmd,$(EQUIV_DIR),$(UNIT))
	@echo "Proving $(EQUIV_NETLIST) against the RTL"
	@start=$$(date +%s); \
	( $(call equiv_run_cmd,$(EQUIV_DIR)) ) > $(EQUIV_DIR)/run.log 2>&1; status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	grep -E '$(equiv_verdict_re)' $(EQUIV_DIR)/run.log | tail -n 1; \
	if [ $$status -eq 0 ]; then verdict=passed; \
	elif [ $$status -eq 1 ]; then verdict="failed: not equivalent"; \
	elif [ $$status -eq 2 ]; then verdict="failed: no answer"; \
	elif [ $$status -eq 124 ] || [ $$status -eq 137 ]; then verdict="failed: time-out"; \
	else verdict="failed: exit status $$status"; fi; \
	echo "$$verdict $$elapsed s$(EQUIV_NOTES)" > $(EQUIV_DIR).result; \
	echo "$(UNIT) $(PARAMS): $$verdict after $$elapsed s, log in $(EQUIV_DIR)/run.log"; \
	[ $$status -eq 0 ]
endif

# Equivalence of a mutant, run in its folder by dv/mutants/run.py
# The mutated RTL of this folder is synthesized once, and the netlist is proved from reset against
# that RTL (synthesis is right) and against the unchanged RTL of EQUIV_REF_ROOT (the fault is not
# seen at the ports of UNIT). Call it with TOP=UNIT, so that the file list is the unit's block.
EQUIV_REF_ROOT ?=
MUTANT_EQUIV_DIR = $(EQUIV_ROOT)/mutant-$(UNIT)
mutant-equiv: EQUIV_RESET := 1
mutant-equiv:
	@if [ -z "$(UNIT)" ] || [ "$(UNIT)" != "$(TOP)" ] || [ ! -d "$(EQUIV_REF_ROOT)/rtl" ]; then \
	  echo "make mutant-equiv: give UNIT, TOP equal to it and EQUIV_REF_ROOT with an rtl/ folder"; \
	  exit 1; fi
	@rm -rf $(MUTANT_EQUIV_DIR) $(MUTANT_EQUIV_DIR).result
	@mkdir -p $(MUTANT_EQUIV_DIR)/mutated/in $(MUTANT_EQUIV_DIR)/unchanged/in
	@echo "Synthesizing the mutated $(UNIT) with its inner stages"
	@$(MAKE) --no-print-directory equiv-stages TOP=$(UNIT) SYNTH_UNITS= SYNTH_BLACKBOXES= \
	  SYNTH_DIR=$(MUTANT_EQUIV_DIR)/synth STAGES_DIR=$(MUTANT_EQUIV_DIR)/stages \
	  > $(MUTANT_EQUIV_DIR)/synth.log 2>&1 || { tail -n 20 $(MUTANT_EQUIV_DIR)/synth.log; \
	  echo "failed: synthesis" > $(MUTANT_EQUIV_DIR).result; exit 1; }
	@echo "Writing the references of the mutated and the unchanged RTL"
	@$(call equiv_ref_cmd,$(UNIT),,$(MUTANT_EQUIV_DIR)/mutated/in/ref.v,$(strip \
	  $(MUTANT_EQUIV_DIR)/mutated/findings.txt),) > $(MUTANT_EQUIV_DIR)/mutated/ref.log 2>&1 && \
	cd $(EQUIV_REF_ROOT) && $(call equiv_ref_cmd,$(UNIT),,$(abspath \
	  $(MUTANT_EQUIV_DIR))/unchanged/in/ref.v,$(abspath $(MUTANT_EQUIV_DIR))/unchanged/findings.txt,) \
	  > $(abspath $(MUTANT_EQUIV_DIR))/unchanged/ref.log 2>&1 || { \
	  echo "failed: reference" > $(abspath $(MUTANT_EQUIV_DIR)).result; exit 1; }
	@status=0; times=; \
	for side in mutated unchanged; do \
	  dir=$(MUTANT_EQUIV_DIR)/$$side; \
	  grep -E '$(equiv_findings_re)' $$dir/findings.txt | sed "s/^/Finding of the $$side RTL: /"; \
	  cp $(MUTANT_EQUIV_DIR)/synth/$(UNIT).v $$dir/in/net.v; \
	  cp -r $(MUTANT_EQUIV_DIR)/stages $$dir/in/stages; \
	  $(call equiv_job_cmd,$$dir,$(UNIT)); \
	  echo "Proving the netlist against the $$side RTL"; \
	  start=$$(date +%s); \
	  ( $(call equiv_run_cmd,$$dir) ) > $$dir/run.log 2>&1; code=$$?; \
	  elapsed=$$(( $$(date +%s) - start )); \
	  grep -E '$(equiv_verdict_re)' $$dir/run.log | tail -n 1; \
	  echo "$$side: exit status $$code after $$elapsed s"; \
	  times="$$times $$side $$elapsed s"; \
	  if [ $$code -ne 0 ]; then status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "passed:$$times, from reset" > $(MUTANT_EQUIV_DIR).result; \
	else echo "failed:$$times" > $(MUTANT_EQUIV_DIR).result; fi; \
	cat $(MUTANT_EQUIV_DIR).result; \
	[ $$status -eq 0 ]

# Synthesis of one unit with its inner stages, called by equiv
equiv-stages: SYNTH_SDC = $(if $(call jeq_module,$(TOP)),$(JEQ_SYNTH_SDC),syn/constraints.sdc)
equiv-stages: SYNTH_RESET := rst_ni
equiv-stages:
	@mkdir -p $(SYNTH_DIR) $(STAGES_DIR)
	$(call equiv_synth_cmd,$(STAGES_DIR))

# Gate-level simulation of the synthesized design
# The netlist of make synth runs on the cell models from an unknown start. The testbench has no
# internal candidate records, so it builds without their checker.
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_DIR := $(BUILD)/gate
# The test runs with the plusargs of its entry in dv/tests.mk
GATE_TEST ?= adapt_training_basic
GATE_ENTRY = $(firstword $(filter $(GATE_TEST):tb_top:%,$(TESTS)))
GATE_TIMEOUT ?= 3600

gate-netlist:
	@if [ ! -f $(GATE_NETLIST) ]; then \
	  echo "No netlist $(GATE_NETLIST), run make synth first"; exit 1; fi
	@newer=$$(find rtl -name '*.sv' -newer $(GATE_NETLIST) | head -n 1); \
	if [ -n "$$newer" ]; then \
	  echo "$$newer is newer than $(GATE_NETLIST), run make synth again"; exit 1; fi
	@mkdir -p $(GATE_DIR)
	@echo ok > $(GATE_DIR)/build.status

gatesim: gate-netlist
	@if [ -z "$(GATE_ENTRY)" ]; then echo "No test of tb_top named $(GATE_TEST)"; exit 1; fi
	@echo "Gate-level test $(GATE_TEST) on $(GATE_NETLIST)"
	@tools/run_test.sh gatesim $(GATE_DIR)/build.status $(GATE_DIR)/gatesim.log \
	  $(GATE_DIR)/gatesim.result $(GATE_TIMEOUT) '$(gate_fail_re)' -- \
	  $(call gate_sim_cmd,tb_top,$(GATE_NETLIST),dv/gate/tb_gate.f,$(call \
	  test_args,$(GATE_ENTRY)))
	@grep -E '^(summary|\[[0-9]+\])' $(GATE_DIR)/gatesim.log || true
	@[ "$$(head -n 1 $(GATE_DIR)/gatesim.result)" = passed ]

gatereset: gate-netlist
	@echo "Reset from an unknown start on $(GATE_NETLIST)"
	@tools/run_test.sh gatereset $(GATE_DIR)/build.status $(GATE_DIR)/gatereset.log \
	  $(GATE_DIR)/gatereset.result $(GATE_TIMEOUT) '$(gate_fail_re)' -- \
	  $(call gate_sim_cmd,tb_gate_reset,$(GATE_NETLIST),dv/gate/tb_gate_reset.f)
	@grep -v -E '^(TEST|$$)' $(GATE_DIR)/gatereset.log | tail -n 25 || true
	@[ "$$(head -n 1 $(GATE_DIR)/gatereset.result)" = passed ]

# Synthesis
SYNTH_DIR := $(BUILD)/synth
SYNTH_BLACKBOXES ?=
DDNP_SYNTH_UNITS := ingress=bhr_ingress lane=bhr_lane bmu=bhr_bmu pattern=bhr_bmu_pattern \
  lane_acs=bhr_lane_acs lane_llr=bhr_lane_llr lane_ctrl=bhr_lane_ctrl merge=bhr_merge rls=bhr_rls \
  rls_math=bhr_rls_math coef=bhr_coef coef_conv=bhr_coef_conv csr=bhr_csr
# The equalizer's units; one of them given as TOP is built whole
JEQ_SYNTH_UNITS := intake=bhr_jeq_intake timing=bhr_jeq_timing interp=bhr_jeq_interp \
  fir=bhr_jeq_fir vit=bhr_jeq_vit lms=bhr_jeq_lms frame=bhr_jeq_frame cfg=bhr_jeq_cfg \
  csr=bhr_jeq_csr
JEQ_SYNTH_SDC := syn/jeq_constraints.sdc
synth: SYNTH_SDC := $(if $(call jeq_module,$(TOP)),$(JEQ_SYNTH_SDC),syn/constraints.sdc)
synth: SYNTH_RESET := rst_ni
synth: SYNTH_UNITS := $(if $(call jeq_module,$(TOP)),$(if $(filter $(JEQ_TOP),$(TOP)),$(strip \
  $(JEQ_SYNTH_UNITS))),$(DDNP_SYNTH_UNITS))
# Every unit keeps the ports of its source, so that its netlist can be checked and simulated
# alone. A unit synthesized alone (SYNTH_UNITS empty) is built whole.
synth: SYNTH_KEEP = $(foreach unit,$(SYNTH_UNITS),$(lastword $(subst =, ,$(unit))))
synth: $(RTL_LIST)
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/*.v $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/run.json
	@echo "Synthesizing $(TOP) at the slow corner into $(SYNTH_DIR) ($(SYNTH_THREADS) threads)"
	@start=$$(date +%s); set -o pipefail; \
	$(synth_cmd) 2>&1 | tee $(SYNTH_DIR)/synth.log; status=$$?; \
	echo "wall time $$(( $$(date +%s) - start )) s" | tee -a $(SYNTH_DIR)/summary.rpt; \
	if [ $$status -ne 0 ]; then echo "Synthesis failed, see $(SYNTH_DIR)/synth.log"; exit 1; fi; \
	if grep -E '$(synth_sdc_warning_re)' $(SYNTH_DIR)/synth.log; then \
	  echo "Synthesis did not apply every line of $(SYNTH_SDC)"; exit 1; fi; \
	grep -E '$(synth_notes_re)' $(SYNTH_DIR)/synth.log; \
	cat $(SYNTH_DIR)/units.rpt

# Layout
# Each unit is synthesized alone and laid out from that netlist at both corners. A list entry is
# a module with its parameters after a colon, separated by commas.
# Parts come before the layouts that place them.
PNR_LIST ?= bhr_csr bhr_lane_acs bhr_lane_acs:CHAINED=1 bhr_lane_acs:BACKWARD=1 \
  bhr_lane_acs:BACKWARD=1,CHAINED=1 bhr_lane_llr bhr_lane_ctrl bhr_ingress bhr_bmu:PATTERNS=16 \
  bhr_merge bhr_coef bhr_rls_gain bhr_rls_pupdate bhr_rls
PNR_ROOT := $(BUILD)/pnr
# The specification's size past which a unit may be laid out reduced or in parts
PNR_CELL_LIMIT := 40000
UNIT ?=
PARAMS ?=
PNR_TAG = $(UNIT)$(if $(strip $(PARAMS)),-$(subst $(space),-,$(subst =,,$(strip $(PARAMS)))))
PNR_DIR = $(PNR_ROOT)/$(PNR_TAG)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(UNIT)/base

# Units laid out in parts
# The RLS arithmetic is past the cell limit, so its gain and P update are laid out alone, with
# their default parameters, which are those of their instances. The rest of the pipeline is
# synthesized with the two as black boxes and places their abstracts as macros. The abstract of a
# part is written from its final layout as it stands, because the flow's own target for it would
# merge the GDS again. The flow reads no parameters, so they are dropped from the instances of
# the parts, whose values are the defaults.
PNR_PARTS_bhr_rls := bhr_rls_gain bhr_rls_pupdate

# Units whose inputs drive macro pins directly, with the hold buffers allowed after the clock
# tree, in percent of the cells. The alpha write data of the lane control reaches its macros
# from the input pins.
PNR_HOLD_BUFFERS_bhr_lane_ctrl := 60
PNR_PART_UNITS := $(sort $(foreach unit,$(PNR_LIST),$(PNR_PARTS_$(unit))))
PNR_PARTS = $(PNR_PARTS_$(UNIT))
part_results = $(PNR_ROOT)/$(1)/results/asap7/$(1)/base
PNR_FLOW_VARS = $(if $(filter $(UNIT),$(PNR_PART_UNITS)),LAYOUT_ROLE=part) \
  $(if $(PNR_HOLD_BUFFERS_$(UNIT)),HOLD_BUFFER_PERCENT=$(PNR_HOLD_BUFFERS_$(UNIT))) \
  $(if $(PNR_PARTS),PART_LEFS='$(foreach part,$(PNR_PARTS),$(abspath \
  $(call part_results,$(part)))/$(part).lef)' PART_WC_LIBS='$(foreach part,$(PNR_PARTS),$(abspath \
  $(call part_results,$(part)))/$(part)_WC.lib)' PART_BC_LIBS='$(foreach part,$(PNR_PARTS),$(abspath \
  $(call part_results,$(part)))/$(part)_BC.lib)' PART_GDS='$(foreach part,$(PNR_PARTS),$(abspath \
  $(call part_results,$(part)))/6_final.gds)')

pnr:
ifeq ($(UNIT),)
	@failed=(); \
	for entry in $(PNR_LIST); do \
	  unit=$${entry%%:*}; params=; \
	  if [ "$$unit" != "$$entry" ]; then params=$${entry#*:}; params=$${params//,/ }; fi; \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit PARAMS="$$params" || failed+=("$$entry"); \
	done; \
	echo "Layouts: $(words $(PNR_LIST)) run, $${#failed[@]} failed $${failed[*]}"; \
	[ $${#failed[@]} -eq 0 ]
else
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "make pnr: FLOW_HOME does not name the layout flow"; exit 1; fi
	@for part in $(PNR_PARTS); do \
	  grep -q 'passed$$' $(PNR_ROOT)/$$part/layout.txt 2>/dev/null || { \
	    echo "make pnr: part $$part of $(UNIT) has no passing layout, run make pnr UNIT=$$part"; \
	    exit 1; }; \
	done
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR) $(PNR_RESULTS)
	@echo "Layout of $(UNIT) $(PARAMS) in $(PNR_DIR)"
	@$(MAKE) --no-print-directory synth TOP=$(UNIT) SYNTH_PARAMS='$(PARAMS)' SYNTH_UNITS= \
	  SYNTH_BLACKBOXES='$(PNR_PARTS)' SYNTH_DIR=$(PNR_DIR)/synth > $(PNR_DIR)/synth.log 2>&1 || { \
	  tail -n 20 $(PNR_DIR)/synth.log; echo "make pnr: synthesis of $(UNIT) failed"; exit 1; }
	@cells=$$(awk '$$1 == "cells" {print $$2}' $(PNR_DIR)/synth/summary.rpt); \
	if ! [[ "$$cells" =~ ^[0-9]+$$ ]]; then \
	  echo "make pnr: no cell count in $(PNR_DIR)/synth/summary.rpt"; exit 1; fi; \
	echo "$(UNIT) synthesized to $$cells cells"; \
	if [ $$cells -gt $(PNR_CELL_LIMIT) ]; then \
	  echo "Note: $(UNIT) is past $(PNR_CELL_LIMIT) cells, the size past which a unit may be" \
	    "laid out reduced or in parts, and is laid out whole"; fi
	@cp $(PNR_DIR)/synth/$(UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	@if [ -n "$(PNR_PARTS)" ]; then \
	  sed -E -i 's/^( *)($(subst $(space),|,$(strip $(PNR_PARTS)))) #\(.*\) ([^ ]+ \()$$/\1\2 \3/' \
	  $(PNR_RESULTS)/1_2_yosys.v; fi
	@cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "Placing and routing $(UNIT), log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	$(call pnr_flow_cmd,$(UNIT),$(PNR_DIR)/synth/$(UNIT).v,$(PNR_DIR),$(strip \
	  $(PNR_RESULTS)/1_2_yosys.v),$(PNR_RESULTS)/1_2_yosys.sdc,finish) > $(PNR_DIR)/flow.log 2>&1; \
	status=$$?; echo "Flow ended with status $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ] && [ -n "$(filter $(UNIT),$(PNR_PART_UNITS))" ]; then \
	  echo "Writing the abstract of $(UNIT)"; \
	  $(call pnr_flow_cmd,$(UNIT),$(PNR_DIR)/synth/$(UNIT).v,$(PNR_DIR),$(strip \
	    $(PNR_RESULTS)/1_2_yosys.v),$(PNR_RESULTS)/1_2_yosys.sdc,do-generate_abstract) \
	    >> $(PNR_DIR)/flow.log 2>&1 || status=$$?; \
	fi; \
	[ $$status -eq 0 ] || tail -n 30 $(PNR_DIR)/flow.log; \
	$(PYTHON) syn/check_layout.py --unit $(UNIT) --params '$(PARAMS)' --reports $(PNR_REPORTS) \
	  --results $(PNR_RESULTS) --corners 'WC BC' --out $(PNR_DIR)/layout.txt && [ $$status -eq 0 ]
endif

versions:
	@$(version_cmd)

clean:
	rm -rf $(BUILD)

FORCE:
