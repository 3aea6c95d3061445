# Nikko-NTB checks and flows. CI runs lint, test, elab, mutants-ci, coverage and formal.

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

include syn/asap7.mk
include tools/tools.mk

BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
MODEL_TIMEOUT ?= 300
TESTS ?=
MUTANT_TABLE ?= dv/mutants/table.tsv
MUTANTS ?=

# shipped builds
TOP = nk_ntb_top
BUILDS = default notrk noseg x16 x16_notrk
default_LIST = rtl/nk_ntb.f
default_PARAMS =
default_CHECKERS = rtl/nk_ntb_chk.f rtl/nk_ntb_chk_trk.f formal/sim/formal_chk.f \
  formal/sim/formal_chk_trk.f
notrk_LIST = rtl/nk_ntb_notrk.f
notrk_PARAMS = TRACKER_EN=0
notrk_CHECKERS = rtl/nk_ntb_chk.f formal/sim/formal_chk.f
noseg_LIST = rtl/nk_ntb.f
noseg_PARAMS = SEGMENT_EN=0
noseg_CHECKERS = $(default_CHECKERS)
# x16 builds
x16_LIST = rtl/nk_ntb.f
x16_PARAMS = X16_EN=1
# The translation proof's twin follows one lane, so the x16 builds bind the twins of the
# tracker and of the two-lane proofs (non-posted tracker and egress queues).
x16_CHECKERS = rtl/nk_ntb_chk.f rtl/nk_ntb_chk_trk.f formal/sim/formal_chk_trk.f \
  formal/sim/formal_chk_x16.f
x16_notrk_LIST = rtl/nk_ntb_notrk.f
x16_notrk_PARAMS = X16_EN=1 TRACKER_EN=0
x16_notrk_CHECKERS = rtl/nk_ntb_chk.f formal/sim/formal_chk_x16.f
TEST_BUILDS = $(BUILDS)

RUN_TESTS = python3 dv/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  --check '$(SIM_CHECK)' --run '$(SIM_RUN)' --param '$(SIM_PARAM)' \
  --random-state '$(SIM_RANDOM_STATE)' \
  $(foreach build,$(TEST_BUILDS),--build $(build) '$($(build)_LIST) $($(build)_CHECKERS)' '$($(build)_PARAMS)')

include formal/formal.mk
include cov/coverage.mk

.PHONY: help check-tools lint test elab model synth test-bugs equiv equiv-units gls pnr mutants mutants-ci clean

help:
	@echo "make lint | test | elab | coverage | formal | model | synth | equiv | equiv-units | gls | pnr | mutants | mutants-ci | clean"
	@echo "make test TESTS='top/smoke binmap/smoke' runs only those tests"

check-tools:
	@missing=0; \
	for program in verilator verilator_coverage slang verible-verilog-format yosys sby bitwuzla yices-smt2 $(TOOL_PROGRAMS); do \
	  command -v $$program > /dev/null || { echo "missing on PATH: $$program"; missing=1; }; \
	done; \
	exit $$missing

# Verilator and slang on every shipped build. slang also reads the bound checkers, which are
# the only readers of some design signals.
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall lint/verilator.vlt -f $($*_LIST) --top-module $(TOP) \
	  $(addprefix -G,$($*_PARAMS))
	slang -q -f lint/slang.args -f $($*_LIST) $(addprefix -f ,$($*_CHECKERS)) --top $(TOP) \
	  $(addprefix -G ,$($*_PARAMS))
	@echo "lint $*: clean"

test:
	rm -rf $(BUILD)/test
	$(RUN_TESTS) --out $(BUILD)/test $(if $(TESTS),--only $(TESTS))

# synthesis lint of every shipped build
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	$(call elab_command,$(TOP),$($*_LIST),$($*_PARAMS)) 2>&1 | tee $(BUILD)/elab/$*.log
	@echo "elab $*: clean"

# protocol models, each under its own time limit
model:
	command -v rumur > /dev/null || apt-get install -y rumur
	mkdir -p $(BUILD)/model
	@models="$(wildcard model/*.m)"; \
	if [ -z "$$models" ]; then echo "no model/*.m to check"; exit 1; fi; \
	failed=0; \
	for model in $$models; do \
	  name=$$(basename $$model .m); out=$(BUILD)/model/$$name; \
	  if ! rumur --output $$out.c $$model > $$out.rumur.log 2>&1 || \
	     ! cc -O2 -mcx16 -o $$out $$out.c -lpthread > $$out.cc.log 2>&1; then \
	    echo "model $$name: does not build, see $$out.rumur.log and $$out.cc.log"; failed=1; continue; \
	  fi; \
	  timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1; code=$$?; \
	  if [ $$code -eq 124 ]; then \
	    echo "model $$name: time-out after $(MODEL_TIMEOUT) s"; failed=1; \
	  elif [ $$code -ne 0 ] || ! grep -q "No error found" $$out.log; then \
	    echo "model $$name: failed (exit $$code), see $$out.log"; failed=1; \
	  else \
	    echo "model $$name: $$(grep -m1 "states, " $$out.log | sed "s/^[[:space:]]*//")"; \
	  fi; \
	done; \
	exit $$failed

# full design for ASAP7 at the slow corner; SYNTH_BUILD=x16 takes the x16 build
SYNTH_BUILD ?= default
SYNTH_DIR = $(BUILD)/synth$(if $(filter-out default,$(SYNTH_BUILD)),-$(SYNTH_BUILD))

synth:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(call synth_command,$(TOP),$(SYNTH_DIR),$($(SYNTH_BUILD)_LIST),$($(SYNTH_BUILD)_PARAMS)) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	@for report in summary timing area memories; do \
	  test -s $(SYNTH_DIR)/$$report.rpt || { echo "synth: no $$report report"; exit 1; }; \
	done
	@cat $(SYNTH_DIR)/summary.rpt
	@slack=$$(awk '/^worst slack/ {print $$3}' $(SYNTH_DIR)/summary.rpt); \
	if ! awk -v slack="$$slack" 'BEGIN {exit !(slack ~ /^-?[0-9.]+$$/ && slack >= 0)}'; then \
	  echo "synth: clock not met, worst slack $$slack ps"; exit 1; \
	fi

# Layout of each block in PNR_BLOCKS: synthesis with the block's top and parameters, the
# flow with syn/config.mk and the design's SDC, the layout check and equivalence of the
# routed netlist. A block's name is its top unless pnr_NAME_TOP gives one; block x16 is the
# full design of the x16 build.
PNR_BLOCKS ?= full
PNR_CONFIG = syn/config.mk
PNR_CORES ?= 4
pnr_full_TOP = $(TOP)
pnr_full_PARAMS = $(default_PARAMS)
pnr_x16_TOP = $(TOP)
pnr_x16_PARAMS = $(x16_PARAMS)

pnr:
	@failed=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || failed=1; \
	done; \
	for block in $(PNR_BLOCKS); do \
	  grep -h "^pnr $$block: " $(BUILD)/pnr/$$block/result.txt 2> /dev/null || \
	    echo "pnr $$block: no result: fail"; \
	done; \
	exit $$failed

pnr-%: JOBS = $(PNR_CORES)
pnr-%: PNR_TOP = $(or $(pnr_$*_TOP),$*)
pnr-%: PNR_WORK = $(BUILD)/pnr/$*
pnr-%: PNR_RESULTS = $(call pnr_results,$(PNR_CONFIG),$(PNR_TOP),$(PNR_WORK))
pnr-%:
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_WORK)/synth $(PNR_RESULTS)
	$(call synth_command,$(PNR_TOP),$(PNR_WORK)/synth,$(default_LIST),$(pnr_$*_PARAMS)) \
	  > $(PNR_WORK)/synth/synth.log 2>&1
	cp $(PNR_WORK)/synth/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	python3 syn/macro_lef.py $(ASAP7_DIR)/lef/fakeregfile_128x64.lef $(PNR_WORK)/lef
	@start=$$(date +%s); \
	MACRO_LEF_DIR=$(abspath $(PNR_WORK)/lef) $(call pnr_command,$(PNR_CONFIG),$(PNR_TOP),$(PNR_WORK),$(PNR_RESULTS)/1_2_yosys.v,$(PNR_CORES)) \
	  > $(PNR_WORK)/flow.log 2>&1; status=$$?; \
	python3 syn/pnr_check.py --block $* --top $(PNR_TOP) --work $(PNR_WORK) \
	  --flow-status $$status --seconds $$(( $$(date +%s) - start )) | tee $(PNR_WORK)/result.txt; \
	layout=$$?; \
	if $(MAKE) --no-print-directory equiv EQUIV_TOP=$(PNR_TOP) \
	     EQUIV_NETLIST=$(abspath $(PNR_RESULTS))/6_final.v EQUIV_PARAMS='$(pnr_$*_PARAMS)' \
	     > $(PNR_WORK)/equiv.log 2>&1; then \
	  equiv=pass; \
	else \
	  equiv=fail; \
	fi; \
	echo "pnr $* equivalence: log in $(PNR_WORK)/equiv.log: $$equiv" | tee -a $(PNR_WORK)/result.txt; \
	if [ $$layout -eq 0 ] && [ $$equiv = pass ]; then verdict=pass; else verdict=fail; fi; \
	echo "pnr $*: layout $$([ $$layout -eq 0 ] && echo pass || echo fail), equivalence $$equiv: $$verdict" \
	  | tee -a $(PNR_WORK)/result.txt; \
	[ $$verdict = pass ]

# MUTANTS='M012 M041' runs those rows alone
mutants:
	@python3 dv/mutants/run.py --runner "$(RUN_TESTS)" --jobs $(JOBS) --out $(BUILD)/mutants \
	  --table $(MUTANT_TABLE) $(if $(MUTANTS),--only $(MUTANTS))

# deliberate test bugs, each of which a named checker must report
test-bugs:
	@python3 dv/mutants/run.py --runner "$(RUN_TESTS)" --jobs $(JOBS) --out $(BUILD)/test-bugs \
	  --table dv/mutants/test_bugs.tsv

mutants-ci:
	@python3 dv/mutants/run.py --runner "$(RUN_TESTS)" --jobs $(JOBS) --out $(BUILD)/mutants \
	  --table $(MUTANT_TABLE) --units dv/mutants/ci_units.txt

clean:
	rm -rf $(addprefix $(BUILD)/,test elab model synth equiv gls pnr mutants)

# Equivalence of one unit's netlist to its RTL. Without EQUIV_NETLIST the unit is synthesized
# here and that netlist is proved. The folder is named by the netlist's origin and overrides,
# e.g. build/equiv/nk_rx_frame/synth-SIDE1, and ends in -boxes where EQUIV_BOXES are kept.
EQUIV_TOP ?= $(TOP)
EQUIV_NETLIST ?=
EQUIV_PARAMS ?=
EQUIV_BOXES ?=
empty :=
space := $(empty) $(empty)
EQUIV_DIR = $(BUILD)/equiv/$(EQUIV_TOP)/$(if $(EQUIV_NETLIST),given,synth)$(if $(strip \
  $(EQUIV_PARAMS)),-$(subst =,,$(subst $(space),-,$(strip $(EQUIV_PARAMS)))))$(if $(strip \
  $(EQUIV_BOXES)),-boxes)

equiv:
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/in
	$(call equiv_synth_command,$(EQUIV_TOP),$(EQUIV_DIR),$(default_LIST),$(EQUIV_PARAMS),$(EQUIV_BOXES)) \
	  > $(EQUIV_DIR)/synth.log 2>&1 || { tail -20 $(EQUIV_DIR)/synth.log; exit 1; }
	$(call equiv_command,$(EQUIV_TOP),$(EQUIV_DIR),$(default_LIST),$(or \
	  $(abspath $(EQUIV_NETLIST)),$(EQUIV_DIR)/in/$(EQUIV_TOP).v),$(EQUIV_PARAMS),$(EQUIV_BOXES))

# Every unit of the default build, as module or module:name=value,.. for each parameter set
# that the top uses, then the top with the units as boxes. Together they make up the design,
# where the top places the units of EQUIV_TWICE twice with the same parameters.
EQUIV_UNITS = nk_rx_frame:SIDE=0 nk_rx_frame:SIDE=1 nk_xlat:SIDE=0,TRACK_EN=0 \
  nk_xlat:SIDE=1,TRACK_EN=1 nk_np_tracker:REQ_SIDE=0 nk_np_tracker:REQ_SIDE=1 nk_local_req \
  nk_egress_q:SIDE=0,LP_RAM=1 nk_egress_q:SIDE=1,LP_RAM=0 nk_tx_frame nk_regs \
  nk_doorbell:SIDE=0 nk_doorbell:SIDE=1 nk_msix:SIDE=0 nk_msix:SIDE=1 nk_err nk_tracker
EQUIV_TWICE = nk_local_req nk_tx_frame
comma := ,
equiv_unit_top = $(word 1,$(subst :, ,$(1)))
equiv_unit_params = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))

equiv-units:
	@rm -f $(BUILD)/equiv/units.txt; \
	mkdir -p $(BUILD)/equiv; \
	failed=0; \
	$(foreach unit,$(EQUIV_UNITS),$(MAKE) -s --no-print-directory equiv \
	  EQUIV_TOP=$(call equiv_unit_top,$(unit)) EQUIV_PARAMS='$(call equiv_unit_params,$(unit))' \
	  | tee -a $(BUILD)/equiv/units.txt || failed=1;) \
	$(MAKE) -s --no-print-directory equiv EQUIV_TOP=$(TOP) \
	  EQUIV_BOXES='$(sort $(foreach unit,$(EQUIV_UNITS),$(call equiv_unit_top,$(unit))))' \
	  | tee -a $(BUILD)/equiv/units.txt || failed=1; \
	awk -v twice='$(EQUIV_TWICE)' 'BEGIN {split(twice, names, " "); for (i in names) count[names[i]] = 2} \
	  /^equiv / {for (i = 1; i < NF; i++) if ($$(i + 1) ~ /^cells/) \
	    sum += $$i * (($$2 in count) ? 2 : 1)} \
	  END {print "equiv-units: " sum " cells in the design"}' $(BUILD)/equiv/units.txt; \
	exit $$failed

# Gate-level run of the synthesized netlist (make synth) with the top-level testbench, from
# unknown register values. A shell named like the top holds the netlist and checks that
# every control output is known from the end of reset on. The netlist is the default build,
# and the other builds are named only so that the test list reads.
GLS_TESTS ?= top/smoke
GLS_TIMEOUT ?= 7200
GLS_NETLIST ?= $(BUILD)/synth/$(TOP).v

gls:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth"; exit 1; }
	rm -rf $(BUILD)/gls
	mkdir -p $(BUILD)/gls
	sed 's/^module $(TOP)\([ (]\)/module $(TOP)_gates\1/' $(GLS_NETLIST) > $(BUILD)/gls/$(TOP)_gates.v
	@grep -q '^module $(TOP)_gates[ (]' $(BUILD)/gls/$(TOP)_gates.v || \
	  { echo "gls: no module $(TOP) in $(GLS_NETLIST)"; exit 1; }
	printf '%s\n' $(SIM_GATE_OPTIONS) $(ASAP7_SIM_MODELS) $(SYN_MACRO_MODELS) \
	  $(BUILD)/gls/$(TOP)_gates.v > $(BUILD)/gls/gates.f
	python3 dv/run_tests.py --jobs 1 --timeout $(GLS_TIMEOUT) \
	  --check '$(SIM_CHECK)' --run '$(SIM_RUN)' --param '$(SIM_PARAM)' \
	  --random-state '$(SIM_RANDOM_STATE)' --known /dev/null \
	  $(foreach build,$(BUILDS),--build $(build) '$(BUILD)/gls/gates.f dv/gls/gls.f' \
	    '$($(build)_PARAMS)') --out $(BUILD)/gls/test \
	  --only $(GLS_TESTS)
	@for test in $(GLS_TESTS); do \
	  log=$(BUILD)/gls/test/$$test.log; \
	  for side in H C; do \
	    line=$$(grep "^X check $$side: [0-9]* cycles" $$log) || \
	      { echo "gls $$test: no X check summary for $$side in $$log"; exit 1; }; \
	    echo "gls $$test: $$line"; \
	    echo "$$line" | grep -q ": [1-9][0-9]* cycles checked after reset, 0 with" || exit 1; \
	  done; \
	done
