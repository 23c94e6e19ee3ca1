# Layout command lines

LAYPNR ?= laypnr
PNR_CORES ?= 3

# The stock flow, run by the layout tool from a finished netlist
# Arguments: unit, netlist, output folder, the flow's netlist and constraint copies, flow target.
# The Makefile adds settings of the layout in PNR_FLOW_VARS. The flow would otherwise redo
# synthesis, so its synthesis results are marked as made (-o).
pnr_flow_cmd = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) LAYOUT_SETTINGS=$(abspath syn) \
  DESIGN_NAME=$(1) NETLIST=$(abspath $(2)) LAYOUT_SDC=$(abspath syn/constraints.sdc) \
  WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_VARS) -o $(abspath $(4)) -o $(abspath $(5)) $(6)

VERSION_TOOLS += $(LAYPNR)
