# Tool command lines

SIM ?= poppy
SIMULATORS := poppy verilator

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
GATESYN ?= gatesyn
POPPY ?= poppy

# Threads a single tool run may use
TOOL_THREADS ?= 2

# Design inputs, as the Makefile sets them
INCLUDE_FLAGS = $(addprefix -I,$(INCLUDES))
DESIGN_SOURCES = $(INCLUDE_FLAGS) -f $(RTL_LIST) $(MODELS)
# The design of a testbench, from the block that the Makefile finds for it. Argument: testbench.
bench_sources = $(INCLUDE_FLAGS) -f $(call bench_rtl_list,$(1)) $(call bench_models,$(1))

# Lint
lint_verilator_cmd = $(VERILATOR) --lint-only -Wall $(INCLUDE_FLAGS) --top-module $(TOP) \
  $(WAIVERS) -f $(RTL_LIST) $(MODELS)
lint_slang_cmd = $(SLANG) -Werror --top $(TOP) $(DESIGN_SOURCES)
format_check_cmd = $(VERIBLE_FORMAT) --verify --inplace=false
format_fix_cmd = $(VERIBLE_FORMAT) --inplace

# Elaboration by the synthesis tool
# The macro models are read as trusted sources, so that the black boxes are declared but not judged.
elab_cmd = TMPDIR=/tmp $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
  $(addprefix --blackbox ,$(MACROS)) $(addprefix --ours ,$(MODELS)) \
  --threads $(TOOL_THREADS) -D SYNTHESIS $(INCLUDE_FLAGS) -f $(RTL_LIST)

# Simulation
# Build arguments: testbench top, build folder, testbench file list.
# Run arguments: testbench top, build folder, testbench file list, plusargs, coverage file.
# Each simulator also names the messages that fail a test.

# The team simulator compiles as it runs, so its build step only elaborates.
# The design modules start from a random state and the testbench from X.
sim_build_poppy = $(POPPY) sim --lint-only --top $(1) $(call bench_sources,$(1)) -f $(3)
sim_run_poppy = $(POPPY) sim --threads 1 --seed $(SEED) --two-state=random:$(SEED) \
  $(addprefix --two-state-module ,$(call bench_modules,$(1))) --top $(1) \
  $(call bench_sources,$(1)) -f $(3) $(4)
sim_fail_re_poppy := ^(ERROR|FATAL):

VERILATOR_BUILD_JOBS ?= $(TOOL_THREADS)
# Group the C++ of a coverage build into more pieces than build jobs. Verilator groups it into as
# many pieces as jobs by default, and one large piece then kept one core busy long after the other
# had finished (tb_lane built in 119 s instead of 169 s with eight pieces on two cores).
VERILATOR_COVERAGE_GROUPS ?= $$(( $(VERILATOR_BUILD_JOBS) * 4 ))
VERILATOR_COVERAGE_FLAGS = --coverage-line --coverage-user --output-groups \
  $(VERILATOR_COVERAGE_GROUPS) $(COVERAGE_EXCLUSIONS)
# Compile the generated C++ at -O1, not the default -Os. The top-level testbench's model is about
# 170 MB of C++ with coverage, which takes over 20 CPU minutes at -Os.
VERILATOR_CXX_OPT ?= -O1
# A coverage build takes the level of COVERAGE_CXX_OPT_<testbench> where the Makefile sets one
verilator_cxx_opt = $(or $(if $(COVERAGE),$(COVERAGE_CXX_OPT_$(1))),$(VERILATOR_CXX_OPT))
sim_build_verilator = $(VERILATOR) --binary --timing --assert --x-initial unique \
  --x-assign unique -Wno-fatal -Wno-lint -Wno-style --build-jobs $(VERILATOR_BUILD_JOBS) \
  -MAKEFLAGS 'OPT_FAST=$(call verilator_cxx_opt,$(1))' \
  $(if $(COVERAGE),$(VERILATOR_COVERAGE_FLAGS) $(COVERAGE_CONFIG_$(1))) --Mdir $(2) -o simv \
  --top-module $(1) $(call bench_sources,$(1)) -f $(3)
sim_run_verilator = $(2)/simv +verilator+rand+reset+2 +verilator+seed+$(SEED) \
  $(if $(COVERAGE),+verilator+coverage+file+$(5)) $(4)
sim_fail_re_verilator := %(Error|Fatal)

# Coverage merge and annotation
# Arguments: annotation folder, merged data file, info file, data files.
# The info file for lcov is written from a copy of the merged data that keeps the line and branch
# points only, without the instance and the parameter set in their names, so that every point of
# a module is counted once over all its instances and testbenches. With a point for each instance,
# every arm of a module built more than once is a branch of its own in the info file, and the
# partial product adder of the RLS multipliers, whose top carries only some instances reach,
# stood at 76% of its branches.
coverage_report_cmd = $(VERILATOR_COVERAGE) --annotate $(1) --annotate-all --annotate-min 1 \
  --write $(2) $(4) && awk '/^C / { if ($$0 ~ /\001t\002(user|covergroup)\001/) next; \
  gsub(/\001(h|page)\002[^\001\047]*/, "") } { print }' $(2) > $(3:.info=.dat) \
  && $(VERILATOR_COVERAGE) --write-info $(3) $(3:.info=.dat)

# Per-file and total line and branch figures of the design files
# Arguments: info file, design info file, list file, totals file, design files.
# The extract names every design file, and one without points (a package, the top level) leaves
# its name unused, which lcov takes as an error. That error is ignored, because the summary checks
# each design file against the list itself and fails on one that should have points.
LCOV ?= lcov
LCOV_FLAGS = --rc branch_coverage=1
coverage_lcov_cmd = $(LCOV) $(LCOV_FLAGS) --ignore-errors unused --extract $(1) $(5) \
  --output-file $(2) > $(2).log 2>&1 \
  && $(LCOV) $(LCOV_FLAGS) --list-full-path --list $(2) > $(3) 2>&1 \
  && $(LCOV) $(LCOV_FLAGS) --summary $(2) > $(4) 2>&1

# Check of the figures and of every cover point
# Arguments: merged data file, exclusion file, design files, lowest percentage per file, list of
# points left unhit, testbench files that declare covergroups, list file, totals file, design
# files that may have no points.
# The cover properties and covergroup bins are read from the merged data, where a cover property
# is a point of type "user" named by its module and label, and a bin a point of type "covergroup"
# named by group, coverpoint or cross and bin. Ignore and illegal bins carry a bin type and are
# not counted.
coverage_summary_cmd = awk -v limit=$(4) -v sources='$(3)' -v pointless='$(9)' \
  -v exclusion_file=$(2) -v unhit_file=$(5) -v benches='$(6)' -v list_file=$(7) \
  -v total_file=$(8) -f tools/coverage_summary.awk $(2) $(5) $(7) $(8) $(1)

# Check that every excluded range of design lines still starts, and ends, on the line its
# fragment names. Argument: exclusion file.
coverage_exclusions_cmd = awk -v mode=exclusions -v exclusion_file=$(1) \
  -f tools/coverage_summary.awk $(1)

# Versions, as the tools print them
VERSION_TOOLS = $(POPPY) $(GATESYN) $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(LCOV)
version_cmd = status=0; for tool in $(VERSION_TOOLS); do \
  if command -v $$tool > /dev/null; then printf '%s: ' $$tool; $$tool --version 2>&1 | head -n 1; \
  else echo "$$tool: not found"; status=1; fi; done; exit $$status

include tools/equiv.mk

# Synthesis
# The ASAP7 RVT cells at the slow corner, then the register-file macro, whose library is
# read last because the first library sets the time unit (ps).
# The flow's folder defaults to where this machine keeps it, because CI may start with a bare
# environment and the mutant proofs read the cell libraries.
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
MACRO_LIBS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
MACRO_LEFS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Cells that the platform bars from use
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS ?= $(TOOL_THREADS)
SYNTH_PATHS ?= 5
SYNTH_EFFORT ?= medium
# Speed came out 90 ps better than balanced on the whole design at the same area
SYNTH_GOAL ?= speed

# How the whole design is built
# Every module of SYNTH_KEEP keeps the ports of its source and is built in its place with the
# timing of the whole design. The timing report takes the clock as ideal, estimates every wire
# from the area of the whole design and buffers nothing, while the synthesizer builds for its own
# layout estimate, which leaves fan-out trees to layout. So the whole design is built for 80% of
# the period by that estimate, with fan-out and slew limits that make it build its own trees.
# A unit synthesized alone (no SYNTH_KEEP) is built whole as before.
SYNTH_HIERARCHY ?= in_place
SYNTH_FIGURES ?= $(if $(SYNTH_KEEP),aim 0.8)
SYNTH_MAX_FANOUT ?= $(if $(SYNTH_KEEP),16)
SYNTH_MAX_TRANSITION ?= $(if $(SYNTH_KEEP),150)
synth_build_flags = $(addprefix -keep ,$(SYNTH_KEEP)) -hierarchy $(SYNTH_HIERARCHY) \
  $(if $(SYNTH_FIGURES),-figures '$(SYNTH_FIGURES)') \
  $(if $(SYNTH_MAX_FANOUT),-max_fanout $(SYNTH_MAX_FANOUT)) \
  $(if $(SYNTH_MAX_TRANSITION),-max_transition $(SYNTH_MAX_TRANSITION))

# The Makefile sets SYNTH_DIR, SYNTH_SDC, SYNTH_RESET, SYNTH_UNITS (name=module), SYNTH_KEEP
# (modules that keep their ports) and SYNTH_PARAMS (top parameters as NAME=VALUE).
synth_cmd = TMPDIR=/tmp $(GATESYN) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl \
  -top $(TOP) -list $(RTL_LIST) $(addprefix -include ,$(INCLUDES)) $(synth_build_flags) \
  $(foreach lib,$(ASAP7_LIBS) $(MACRO_LIBS),-lib $(lib)) \
  $(foreach lef,$(ASAP7_LEFS) $(MACRO_LEFS),-lef $(lef)) -rc $(ASAP7_DIR)/setRC.tcl \
  -dont_use '$(ASAP7_DONT_USE)' -sdc $(SYNTH_SDC) -out $(SYNTH_DIR) -threads $(SYNTH_THREADS) \
  -reset $(SYNTH_RESET) -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) -paths $(SYNTH_PATHS) \
  $(addprefix -unit ,$(SYNTH_UNITS)) $(addprefix -param ,$(SYNTH_PARAMS)) \
  $(addprefix -blackbox ,$(SYNTH_BLACKBOXES))

# Summary lines of a synthesis log
synth_notes_re := \[(FLOW-040|FLOW-042|PROOF-001)\]
# A constraint line that synthesis could not run, which it only warns about
synth_sdc_warning_re := ^Warning: \[SDC-[0-9]+\]

include tools/layout.mk
