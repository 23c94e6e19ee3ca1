# bihamr-DDNP build and checks

.DEFAULT_GOAL := help
SHELL := /bin/bash

# Design
TOP := bhr_ddnp
RTL_LIST := rtl/bhr_ddnp.f
INCLUDES := rtl/lib
MACROS := fakeregfile_64x64
MODELS := $(sort $(wildcard dv/models/*.sv))
WAIVERS := rtl/lint_waivers.vlt
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.vlt
SV_FILES = $(sort $(shell find rtl dv -name '*.sv'))

# Modules of the design, which start from a random state in simulation
RTL_MODULES = $(filter-out %_pkg,$(basename $(notdir $(filter %.sv,$(shell \
  sed -e 's://.*::' $(RTL_LIST) 2>/dev/null)))))

# Run settings
BUILD := build
SEED ?= 1
TEST_TIMEOUT ?= 600
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))
PYTHON ?= python3
STUDY_ARGS ?=
ACCURACY_ARGS ?=

# Units whose mutants run in CI
MUTANT_UNITS ?= bhr_ingress_intake bhr_ingress_sched bhr_ingress_reader bhr_ingress_stream \
  bhr_bmu_pattern bhr_lane bhr_lane_llr bhr_merge bhr_merge_fifo bhr_coef bhr_coef_access \
  bhr_coef_conv bhr_coef_init bhr_coef_status bhr_csr bhr_csr_quality bhr_rls bhr_rls_cand \
  bhr_rls_issue bhr_rls_math bhr_rls_gain bhr_rls_recip
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 600

include tools/tools.mk
include dv/tests.mk
include dv/unit.mk

ifeq ($(filter $(SIM),$(SIMULATORS)),)
$(error SIM=$(SIM) is not one of: $(SIMULATORS))
endif

comma := ,
empty :=
space := $(empty) $(empty)

# Fields of a test entry name:tbtop:plusargs
ALL_TESTS := $(strip $(TESTS) $(UNIT_TESTS))
test_fields = $(subst :, ,$(1))
test_name = $(word 1,$(call test_fields,$(1)))
test_top = $(word 2,$(call test_fields,$(1)))
test_args = $(subst $(comma), ,$(subst $(space),:,$(wordlist 3,$(words \
  $(call test_fields,$(1))),$(call test_fields,$(1)))))
TEST_NAMES := $(foreach test,$(ALL_TESTS),$(call test_name,$(test)))
TEST_TOPS := $(sort $(foreach test,$(ALL_TESTS),$(call test_top,$(test))))

ifneq ($(words $(TEST_NAMES)),$(words $(sort $(TEST_NAMES))))
$(error a test name is listed twice in dv/tests.mk or dv/unit.mk)
endif

SIM_DIR := $(BUILD)/sim/$(SIM)$(if $(COVERAGE),-coverage)
TEST_DIR := $(BUILD)/test/$(SIM)$(if $(COVERAGE),-coverage)
COVERAGE_DIR := $(BUILD)/coverage

.PHONY: help lint lint-verilator lint-slang lint-format lint-header format elab test coverage formal \
  formal-full formal-proofs formal-proofs-full formal-sim \
  mutants study accuracy accuracy-long adaptation synth pnr versions clean FORCE

help:
	@echo "Targets:"
	@echo "  lint        Verilator -Wall, slang, the Verible format check and the register header"
	@echo "  elab        synthesis elaboration: no latch, loop, undriven or multiply driven net"
	@echo "  test        every test of dv/tests.mk and dv/unit.mk (SIM=$(SIM), JOBS=$(JOBS))"
	@echo "  test-NAME   one test"
	@echo "  coverage    the tests under Verilator, with line and branch figures per design file"
	@echo "  formal      the proofs of formal/*.sby but those named *_full, then their harnesses"
	@echo "  formal-full every proof of formal/*.sby, then the harnesses (not in CI)"
	@echo "  mutants     the mutant table rows of MUTANT_UNITS"
	@echo "  study       the detector study"
	@echo "  accuracy    accuracy and erasure figures of the RTL (ACCURACY_ARGS)"
	@echo "  accuracy-long  the accuracy figures on 40 sectors of other seeds (not in CI)"
	@echo "  adaptation  adaptation figures of the RTL (ADAPTATION_ARGS)"
	@echo "  format      reformat rtl/ and dv/ in place"
	@echo "  versions    print the tool versions"
	@echo "  synth       synthesis of $(TOP) at the slow corner into $(BUILD)/synth"
	@echo "  pnr         not yet set up"
	@echo "Simulators (SIM): $(SIMULATORS)"

# Lint
lint: lint-verilator lint-slang lint-format lint-header

lint-verilator: $(RTL_LIST)
	@echo "Verilator lint of $(TOP)"
	$(lint_verilator_cmd)

lint-slang: $(RTL_LIST)
	@echo "slang lint of $(TOP)"
	$(lint_slang_cmd)

lint-format:
	@echo "Format check of $(words $(SV_FILES)) files"
	@status=0; for file in $(SV_FILES); do \
	  $(format_check_cmd) $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; exit $$status

lint-header:
	@echo "Register header against the specification"
	$(PYTHON) sw/gen_regs.py --check

format:
	$(format_fix_cmd) $(SV_FILES)

# Elaboration
elab: $(RTL_LIST)
	@mkdir -p $(BUILD)/elab
	@echo "Elaborating $(TOP) for synthesis"
	@set -o pipefail; $(elab_cmd) 2>&1 | tee $(BUILD)/elab/elab.log

# Testbench builds
# A build always records its outcome, so that the tests of the other testbenches still run.
$(SIM_DIR)/%/build.status: $(RTL_LIST) FORCE
	@mkdir -p $(@D)
	@echo "Building $* ($(SIM))"
	@lists=($(wildcard dv/*/$*.f)); \
	if [ $${#lists[@]} -ne 1 ]; then \
	  echo "no single file list dv/*/$*.f" > $@; \
	  echo "FAIL  build of $*: no single file list dv/*/$*.f"; \
	elif $(call sim_build_$(SIM),$*,$(@D),$(firstword $(wildcard dv/*/$*.f))) \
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
	  $(call sim_run_$(SIM),$(2),$(SIM_DIR)/$(2),$(wildcard dv/*/$(2).f),$(3),$(abspath \
	  $(TEST_DIR)/$(1).dat))
endef
$(foreach test,$(ALL_TESTS),$(eval $(call test_rule,$(call test_name,$(test)),$(call \
  test_top,$(test)),$(call test_args,$(test)))))

# Summary of the listed results
summarize = pass=0; fail=0; \
  for name in $(1); do \
    result=$$(head -n 1 $(TEST_DIR)/$$name.result 2>/dev/null || echo "no result"); \
    case "$$result" in \
      passed*) pass=$$((pass + 1)) ;; \
      *) fail=$$((fail + 1)); echo "failed: $$name ($$result)" ;; \
    esac; \
  done; \
  echo "$$pass passed, $$fail failed"; \
  [ $$fail -eq 0 ] && [ $$pass -gt 0 ]

test: $(RTL_LIST)
ifeq ($(TEST_NAMES),)
	@echo "No test is listed in dv/tests.mk or dv/unit.mk"
	@echo "0 passed, 0 failed"
	@exit 1
else
	@echo "Running $(words $(TEST_NAMES)) tests of $(words $(TEST_TOPS)) testbenches" \
	  "($(SIM), $(JOBS) jobs, seed $(SEED))"
	@rm -f $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_NAMES)))
	@$(MAKE) --no-print-directory -j$(JOBS) \
	  $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_NAMES)))
	@$(call summarize,$(TEST_NAMES))
endif

test-%: $(RTL_LIST)
	@if [ -z "$(filter $*,$(TEST_NAMES))" ]; then echo "No test named $*"; exit 1; fi
	@rm -f $(TEST_DIR)/$*.result
	@$(MAKE) --no-print-directory $(TEST_DIR)/$*.result
	@$(call summarize,$*)

# Coverage
# Every test runs, and the figures are written even when one fails, but the target then fails.
COVERAGE_LIMIT ?= 90
RTL_SOURCES = $(filter %.sv,$(shell sed -e 's://.*::' $(RTL_LIST) 2>/dev/null))
coverage:
	@rm -rf $(COVERAGE_DIR) $(BUILD)/test/verilator-coverage
	@mkdir -p $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory test SIM=verilator COVERAGE=1; status=$$?; \
	data=($(BUILD)/test/verilator-coverage/*.dat); \
	if [ ! -f "$${data[0]}" ]; then echo "No coverage data was written"; exit 1; fi; \
	echo "Merging $${#data[@]} coverage files"; \
	$(call coverage_report_cmd,$(COVERAGE_DIR)/annotated,$(COVERAGE_DIR)/merged.dat,$(strip \
	  $(COVERAGE_DIR)/coverage.info),$${data[@]}) > $(COVERAGE_DIR)/annotate.log 2>&1 || { \
	  cat $(COVERAGE_DIR)/annotate.log; echo "verilator_coverage failed"; exit 1; }; \
	set -o pipefail; $(call coverage_summary_cmd,$(COVERAGE_DIR)/merged.dat,$(strip \
	  $(COVERAGE_EXCLUSIONS)),$(RTL_SOURCES),$(COVERAGE_LIMIT)) | tee $(COVERAGE_DIR)/summary.txt \
	  || status=1; \
	echo "Summary in $(COVERAGE_DIR)/summary.txt, annotated sources in $(COVERAGE_DIR)/annotated"; \
	exit $$status

# Mutants
mutants:
	$(PYTHON) dv/mutants/run.py --units '$(MUTANT_UNITS)' --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --sim $(SIM)

# Numerical model
study:
	$(PYTHON) dv/py/study.py $(STUDY_ARGS)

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

# Accuracy on 40 sectors of their own seeds (3100 to 3139), outside CI
# The simulation of 44 sectors takes several times the test limit, so it gets its own.
ACCURACY_LONG_ARGS ?= --sectors 40 --seed 3100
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
  formal_coef:tb_coef_check:+cycles=200000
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

# Synthesis
SYNTH_DIR := $(BUILD)/synth
synth: SYNTH_SDC := syn/constraints.sdc
synth: SYNTH_RESET := rst_ni
synth: SYNTH_UNITS := ingress=bhr_ingress lane=bhr_lane bmu=bhr_bmu lane_acs=bhr_lane_acs \
  lane_llr=bhr_lane_llr merge=bhr_merge rls=bhr_rls rls_math=bhr_rls_math coef=bhr_coef \
  coef_conv=bhr_coef_conv csr=bhr_csr
synth: $(RTL_LIST)
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/*.v $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/run.json
	@echo "Synthesizing $(TOP) at the slow corner into $(SYNTH_DIR) ($(SYNTH_THREADS) threads)"
	@start=$$(date +%s); set -o pipefail; \
	$(synth_cmd) 2>&1 | tee $(SYNTH_DIR)/synth.log; status=$$?; \
	echo "wall time $$(( $$(date +%s) - start )) s" | tee -a $(SYNTH_DIR)/summary.rpt; \
	if [ $$status -ne 0 ]; then echo "Synthesis failed, see $(SYNTH_DIR)/synth.log"; exit 1; fi; \
	grep -E '$(synth_notes_re)' $(SYNTH_DIR)/synth.log; \
	cat $(SYNTH_DIR)/units.rpt

# Layout
pnr:
	@echo "make pnr: the layout flow is not set up yet"
	@exit 1

versions:
	@$(version_cmd)

clean:
	rm -rf $(BUILD)

FORCE:
