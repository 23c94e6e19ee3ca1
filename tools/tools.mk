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
sim_build_poppy = $(POPPY) sim --lint-only --top $(1) $(DESIGN_SOURCES) -f $(3)
sim_run_poppy = $(POPPY) sim --threads 1 --seed $(SEED) --two-state=random:$(SEED) \
  $(addprefix --two-state-module ,$(RTL_MODULES)) --top $(1) $(DESIGN_SOURCES) -f $(3) $(4)
sim_fail_re_poppy := ^(ERROR|FATAL):

VERILATOR_BUILD_JOBS ?= $(TOOL_THREADS)
VERILATOR_COVERAGE_FLAGS = --coverage-line --coverage-user $(COVERAGE_EXCLUSIONS)
sim_build_verilator = $(VERILATOR) --binary --timing --assert --x-initial unique \
  --x-assign unique -Wno-fatal -Wno-lint -Wno-style --build-jobs $(VERILATOR_BUILD_JOBS) \
  $(if $(COVERAGE),$(VERILATOR_COVERAGE_FLAGS)) --Mdir $(2) -o simv --top-module $(1) \
  $(DESIGN_SOURCES) -f $(3)
sim_run_verilator = $(2)/simv +verilator+rand+reset+2 +verilator+seed+$(SEED) \
  $(if $(COVERAGE),+verilator+coverage+file+$(5)) $(4)
sim_fail_re_verilator := %(Error|Fatal)

# Coverage summary
# Arguments: annotation folder, merged data file, info file, data files.
coverage_report_cmd = $(VERILATOR_COVERAGE) --annotate $(1) --annotate-all --annotate-min 1 \
  --write $(2) --write-info $(3) $(4)

# Versions, as the tools print them
VERSION_TOOLS = $(POPPY) $(GATESYN) $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT)
version_cmd = status=0; for tool in $(VERSION_TOOLS); do \
  if command -v $$tool > /dev/null; then printf '%s: ' $$tool; $$tool --version 2>&1 | head -n 1; \
  else echo "$$tool: not found"; status=1; fi; done; exit $$status
