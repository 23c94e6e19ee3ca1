# Equivalence and gate-level simulation command lines

EQCHECK ?= eqcheck
VERSION_TOOLS += $(EQCHECK)

# Seconds one proof may take before it counts as undecided
EQUIV_BUDGET ?= 1800

# Synthesis of a unit with its inner stages
# Argument: stages folder. The caller sets the variables of the synth target. The stages only
# guide the equivalence checker, which believes nothing in them, and the netlist is unchanged.
equiv_synth_cmd = $(subst tools/synth.tcl,tools/equiv_synth.tcl -stages $(1),$(synth_cmd))

# Reference of the RTL: one flat module of word-level cells, with the macros as boxes
# Arguments: top, parameters as NAME=VALUE, output file, findings file, modules laid out apart
# (boxes too).
equiv_ref_cmd = TMPDIR=/tmp $(GATESYN) ref --top $(1) $(addprefix -G ,$(2)) \
  $(foreach lib,$(ASAP7_LIBS) $(MACRO_LIBS),--lib $(lib)) \
  $(addprefix --blackbox ,$(MACROS) $(5)) \
  --threads $(TOOL_THREADS) -o $(3) --findings $(4) $(INCLUDE_FLAGS) -f $(RTL_LIST)

# Findings of the reference that change what a proof means
equiv_findings_re := ^(x|z|undriven|init|latch|full_case|parallel_case|stop) 

# Job of one proof
# Arguments: proof folder, top. The checker runs in the proof folder and reads its inputs from
# in/ below it, because it refuses inputs in its working folder and paths through links. The
# netlist replaces the RTL: every power-up state of the netlist must act as some power-up state
# of the RTL, with registers free to be merged, copied or moved. The macros are compared at their
# pins, and the single clock is clk_i. With EQUIV_RESET=1 both designs are first held in reset
# by rst_ni low for two clocks, so that only states reached from reset are compared. An x of the
# reference must be matched whatever value it takes, except with EQUIV_X_ANY=1, where it may take
# whichever value the netlist gives (golden_x: dont_care). The reference writes a read past the end
# of an array as x, and synthesis builds some value there.
equiv_job_cmd = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(2)'" \
  "verilog_design2_top: '$(2)'" \
  "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(ASAP7_LIBS) $(MACRO_LIBS),'$(lib)'))]" \
  "mode: replace" \
  "golden_x: $(if $(filter 1,$(EQUIV_X_ANY)),dont_care,free)" \
  "coarse_cells: true" \
  "clock: ['clk_i']" \
  $(if $(filter 1,$(EQUIV_RESET)),"reset: {rst_ni: 0}" "reset_cycles: 2") \
  "hints: ['in/stages']" \
  "budget_wall_s: $(EQUIV_BUDGET)" \
  "threads: $(TOOL_THREADS)" \
  "report_json: report.json" \
  "log_file: eqcheck.log" > $(1)/job.yaml

# One proof, run in its folder with a wall-clock limit past the checker's own budget
# Exit 0 is a proof. 1 is a difference, 2 no answer, and anything else a refused input or a crash.
equiv_run_cmd = cd $(1) && timeout --kill-after=30 $$(( $(EQUIV_BUDGET) + 300 )) \
  $(EQCHECK) --config job.yaml
equiv_verdict_re := Verdict:

# Gate-level simulation
# The functional cell models of the platform, without their timing checks, and the macro models.
# Every cell starts from X.
ASAP7_CELL_MODELS = $(addprefix $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_,AO_RVT_TT_201020.v \
  INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
GATE_THREADS ?= 4

# Arguments: testbench top, netlist, testbench file list, plusargs.
gate_sim_cmd = env TMPDIR=/tmp $(POPPY) sim --threads $(GATE_THREADS) --seed $(SEED) -nospecify \
  --top $(1) $(ASAP7_CELL_MODELS) $(MODELS) $(2) -f $(3) $(4)
gate_fail_re := $(sim_fail_re_poppy)
