# Commands and options of the simulator (Poppy), synthesis (gatesyn), the router (laypnr) and
# the equivalence checker (eqcheck). The Makefile includes this file and names none of them.

TOOL_PROGRAMS = poppy gatesyn laypnr eqcheck

# Simulator templates, filled in by dv/run_tests.py. The compile check builds without running,
# and every test of a suite then shares one compiled image through the cache folder.
SIM_CHECK = poppy sim --lint-only -f {files} --top {top}
SIM_RUN = poppy sim --threads 1 --cache {cache} -f {files} --top {top} --seed {seed}
SIM_PARAM = -G {name}={value}
SIM_RANDOM_STATE = --two-state=random:{seed} --two-state-module {module}

# Synthesis lint for make elab: $(call elab_command,top,file list,overrides name=value)
# The register-file macros are read from their models as trusted black boxes, because the
# wrappers instantiate them under SYNTHESIS.
ELAB_RULES = --rules chip --no-latches
elab_command = gatesyn lint --top $(1) $(ELAB_RULES) \
  $(addprefix --ours ,$(SYN_MACRO_MODELS)) $(addprefix --blackbox ,$(SYN_MACRO_NAMES)) \
  $(addprefix -G ,$(3)) -f $(2)

# Synthesis for make synth: $(call synth_command,top,output folder,file list,overrides)
synth_command = SYN_CELL_LIBS='$(SYN_CELL_LIBS)' SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  SYN_DONT_USE='$(SYN_DONT_USE)' SYN_SDC='$(SYN_SDC)' SYN_THREADS=$(JOBS) \
  gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Equivalence for make equiv:
#   $(call equiv_synth_command,top,folder,file list,overrides,boxes)
#   $(call equiv_command,top,folder,file list,netlist,overrides,boxes)
# The unit is synthesized again with its stages, which guide the checker also for a routed
# netlist of the same unit. Boxes are units proved on their own.
EQUIV_WALL ?= 1800
equiv_synth_command = SYN_STAGES=$(2)/in/stages SYN_BOXES='$(5)' \
  $(call synth_command,$(1),$(2)/in,$(3),$(4))
equiv_command = SYN_CELL_LIBS='$(SYN_CELL_LIBS)' SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  SYN_MACRO_NAMES='$(SYN_MACRO_NAMES)' PHYSICAL_CELLS='$(ASAP7_PHYSICAL_CELLS)' \
  EQUIV_BOXES='$(6)' EQUIV_WALL=$(EQUIV_WALL) EQUIV_THREADS=$(JOBS) \
  tools/equiv.sh $(1) $(2) $(3) $(4) $(5)

# Gate-level runs of the netlist, with the cell models' timing left out
SIM_GATE_OPTIONS = -nospecify

# Layout for make pnr: $(call pnr_command,config,top,work folder,netlist,cores)
# The stock flow runs under laypnr from synthesis's netlist. The -o options keep make from
# redoing the flow's own synthesis, whose outputs make pnr copies in before the run. After
# detailed routing, route_repair.tcl repairs hold and setup on extracted parasitics.
PNR_EXE = $(shell command -v laypnr)
pnr_results = $(abspath $(3))/results/asap7/$(2)/base
pnr_command = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) DESIGN_NAME=$(2) WORK_HOME=$(abspath $(3)) \
  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(4)) \
  POST_DETAIL_ROUTE_TCL=$(abspath tools/route_repair.tcl) \
  NUM_CORES=$(5) -o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v \
  -o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc
