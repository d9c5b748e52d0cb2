# Pocono-MIMO detector make targets

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.ONESHELL:
.DEFAULT_GOAL := all

PYTHON ?= python3
BUILD_DIR := build
SHIPPED_LISTS := rtl/pmd_hs.f rtl/pmd_cpe.f
LINT_WAIVERS := rtl/lint_waivers.vlt
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2
FORMAT_FILES = $(sort $(wildcard rtl/*.sv rtl/*.svh dv/sva/*.sv dv/macros/*.sv))

# Simulation models of the ASAP7 memory macros. Lint reads them as modules,
# and elaboration as black boxes, as synthesis does from their Liberty views.
MACRO_LIST := dv/macros/pmd_macros.f
MACRO_MODELS = $(sort $(wildcard dv/macros/fakeram*.sv dv/macros/fakeregfile*.sv))

# Packages first, then interfaces, then modules
RTL_PACKAGES = $(sort $(wildcard rtl/*_pkg.sv))
RTL_INTERFACES = $(sort $(wildcard rtl/*_if.sv))
RTL_COLLECTION = $(RTL_PACKAGES) $(RTL_INTERFACES) \
	$(filter-out $(RTL_PACKAGES) $(RTL_INTERFACES),$(sort $(wildcard rtl/*.sv)))

# Print each command, then run it
define shell_helpers
show() { printf '+'; printf ' %q' "$$@"; printf '\n'; }
run() { show "$$@"; "$$@"; }
list_top() { sed -n 's|^//[[:space:]]*top:[[:space:]]*\([A-Za-z_][A-Za-z0-9_]*\).*|\1|p' "$$1" | head -n 1; }
list_sources() {
  local line nested
  while IFS= read -r line || [[ -n "$$line" ]]; do
    line="$${line%%//*}"
    read -r line <<< "$$line" || true
    case "$$line" in
      "") ;;
      "-f "*)
        read -r nested <<< "$${line#-f}"
        if [[ ! -f "$$nested" ]]; then
          echo "$$1 includes $$nested, which is missing" >&2
          return 1
        fi
        list_sources "$$nested" || return 1
        ;;
      -F*)
        echo "$$1: -F is not supported, use -f with a path from the repository root" >&2
        return 1
        ;;
      [-+]*) ;;
      *) echo "$(CURDIR)/$$line" ;;
    esac
  done < "$$1"
}
endef

# Physical design settings. SYNTH_PARAMS overrides top parameters as name
# and value pairs ("DEPTH 16 WIDTH 8"), and SYNTH_NAME keeps such a run apart.
SYNTH_TOP ?=
SYNTH_FILES ?=
SYNTH_PARAMS ?=
SYNTH_NAME ?= $(SYNTH_TOP)
FLOW_MAKE = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	NUM_CORES=2 \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	DESIGN_NAME=$(SYNTH_TOP) \
	VERILOG_TOP_PARAMS="$(SYNTH_PARAMS)" \
	WORK_HOME=$(abspath $(BUILD_DIR)/syn/$(SYNTH_NAME))
FLOW_REPORTS = $(BUILD_DIR)/syn/$(SYNTH_NAME)/reports/asap7/$(SYNTH_TOP)/base

.PHONY: all lint elab test coverage formal mutants accuracy synth unit-bits pnr gate gate-x format format-check

all: lint elab test

format:
	@$(shell_helpers)
	run verible-verilog-format --inplace $(FORMAT_FLAGS) $(FORMAT_FILES)

format-check:
	@$(shell_helpers)
	unformatted=()
	echo "+ verible-verilog-format --verify $(FORMAT_FLAGS) <file>, for each of $(words $(FORMAT_FILES)) files"
	for file in $(FORMAT_FILES); do
	  verible-verilog-format --verify $(FORMAT_FLAGS) "$$file" >/dev/null 2>&1 || unformatted+=("$$file")
	done
	if (( $${#unformatted[@]} )); then
	  echo "format-check: FAIL, run make format on: $${unformatted[*]}"
	  exit 1
	fi
	echo "format-check: PASS"

# Lint every rtl/*.f that names its top on a "// top: <module>" line. Until a
# list names a top, the whole rtl/ collection is linted with every
# uninstantiated module as a top.
lint:
	@$(shell_helpers)
	failed=()
	run $(MAKE) --no-print-directory format-check || failed+=("format")
	linted=0
	for list in $(wildcard rtl/*.f); do
	  top=$$(list_top "$$list")
	  if [[ -z "$$top" ]]; then
	    echo "lint: $$list names no top, so it is not linted on its own"
	    continue
	  fi
	  echo "lint: $$list, top $$top"
	  run verilator --lint-only -Wall --top-module "$$top" $(LINT_WAIVERS) -f "$$list" -f $(MACRO_LIST) || failed+=("verilator:$$list")
	  run slang --quiet --top "$$top" -f "$$list" -f $(MACRO_LIST) || failed+=("slang:$$list")
	  linted=$$((linted + 1))
	done
	for list in $(SHIPPED_LISTS); do
	  [[ -f "$$list" ]] || echo "lint: $$list is absent, so that build is not linted"
	done
	if (( linted == 0 )); then
	  if [[ -z "$(strip $(RTL_COLLECTION))" ]]; then
	    echo "lint: FAIL, no file list and no RTL to lint"
	    exit 1
	  fi
	  echo "lint: no list names a top, linting the rtl/ collection instead"
	  echo "lint: MULTITOP and UNUSEDPARAM are off here because no top uses every module and package item"
	  run verilator --lint-only -Wall -Wno-MULTITOP -Wno-UNUSEDPARAM -Irtl $(LINT_WAIVERS) $(RTL_COLLECTION) -f $(MACRO_LIST) || failed+=("verilator:collection")
	  run slang --quiet $(RTL_COLLECTION) -f $(MACRO_LIST) || failed+=("slang:collection")
	fi
	if (( $${#failed[@]} )); then
	  echo "lint: FAIL in $${failed[*]}"
	  exit 1
	fi
	echo "lint: PASS"

# Elaborate with Yosys; the clock gate latch is the only latch allowed
elab:
	@$(shell_helpers)
	mkdir -p $(BUILD_DIR)/elab
	failed=()
	elaborated=0
	for list in $(wildcard rtl/*.f); do
	  top=$$(list_top "$$list")
	  [[ -n "$$top" ]] || continue
	  log=$(BUILD_DIR)/elab/$$top.log
	  if run env ELAB_MACROS="$(MACRO_MODELS)" ELAB_TOP="$$top" ELAB_LIST="$$list" ELAB_NETLIST=$(BUILD_DIR)/elab/$$top.rtlil yosys -q -l "$$log" -c syn/elab.tcl; then
	    echo "elab: $$top PASS"
	  else
	    failed+=("$$top")
	    echo "elab: $$top FAIL, see $$log"
	    grep -E "error|ERROR|^Warning|elab: undriven" "$$log" | head -n 20 || true
	  fi
	  elaborated=$$((elaborated + 1))
	done
	for list in $(SHIPPED_LISTS); do
	  [[ -f "$$list" ]] || echo "elab: $$list is absent, so that build is not elaborated"
	done
	if (( elaborated == 0 )); then
	  [[ -n "$(strip $(RTL_COLLECTION))" ]] || { echo "elab: FAIL, no RTL"; exit 1; }
	  echo "elab: no list names a top, elaborating the rtl/ collection instead"
	  log=$(BUILD_DIR)/elab/collection.log
	  if run env ELAB_MACROS="$(MACRO_MODELS)" ELAB_FILES="$(RTL_COLLECTION)" ELAB_NETLIST=$(BUILD_DIR)/elab/collection.rtlil yosys -q -l "$$log" -c syn/elab.tcl; then
	    echo "elab: collection PASS"
	  else
	    failed+=("collection")
	    echo "elab: collection FAIL, see $$log"
	    grep -E "error|ERROR|^Warning|elab: undriven" "$$log" | head -n 20 || true
	  fi
	fi
	if (( $${#failed[@]} )); then
	  echo "elab: FAIL in $${failed[*]}"
	  exit 1
	fi
	echo "elab: PASS"

# Test files run side by side; the tests of one file share its Verilator build
TEST_JOBS ?= 4

test:
	@$(shell_helpers)
	run $(PYTHON) -m pytest -n $(TEST_JOBS) --dist loadfile

# Rerun the tests with coverage, then merge and annotate. Line and branch
# totals count rtl/ only. Cover points come from the checkers, and each
# build must hit the points that dv/cover_points.csv requires of it.
COVERAGE_MIN := 90

coverage:
	@$(shell_helpers)
	rm -f $(BUILD_DIR)/sim/*/coverage*.dat
	rm -rf $(BUILD_DIR)/coverage
	mkdir -p $(BUILD_DIR)/coverage
	status=0
	export PMD_COVERAGE=1
	run $(MAKE) --no-print-directory test || status=$$?
	shopt -s nullglob
	data=($(BUILD_DIR)/sim/*/coverage*.dat)
	if (( $${#data[@]} == 0 )); then
	  echo "coverage: FAIL, no coverage data written"
	  exit 1
	fi
	run verilator_coverage --write $(BUILD_DIR)/coverage/coverage.dat "$${data[@]}"
	show grep -a -P "^#|\x01f\x02$(CURDIR)/rtl/" $(BUILD_DIR)/coverage/coverage.dat ">" $(BUILD_DIR)/coverage/rtl.dat
	grep -a -P "^#|\x01f\x02$(CURDIR)/rtl/" $(BUILD_DIR)/coverage/coverage.dat > $(BUILD_DIR)/coverage/rtl.dat
	echo "coverage: rtl/ lines and branches"
	run verilator_coverage --annotate $(BUILD_DIR)/coverage/rtl --annotate-min 1 \
	  $(BUILD_DIR)/coverage/rtl.dat | tee $(BUILD_DIR)/coverage/rtl_summary.txt
	echo "coverage: cover points"
	run verilator_coverage --filter-type user --annotate $(BUILD_DIR)/coverage/user \
	  $(BUILD_DIR)/coverage/coverage.dat | tee $(BUILD_DIR)/coverage/user_summary.txt
	run $(PYTHON) dv/cover_points.py $(BUILD_DIR)/coverage/coverage.dat || status=1
	for kind in line branch; do
	  percent=$$(awk -v kind=$$kind '$$1 == kind && $$2 == ":" { sub("%", "", $$3); print $$3 }' \
	    $(BUILD_DIR)/coverage/rtl_summary.txt)
	  if [[ -z "$$percent" ]]; then
	    echo "coverage: FAIL, no $$kind total in the summary"
	    status=1
	  elif awk -v value="$$percent" 'BEGIN { exit !(value < $(COVERAGE_MIN)) }'; then
	    echo "coverage: FAIL, $$kind coverage $$percent% is below $(COVERAGE_MIN)%"
	    status=1
	  else
	    echo "coverage: $$kind coverage $$percent%"
	  fi
	done
	if (( status != 0 )); then
	  echo "coverage: FAIL"
	  exit $$status
	fi
	echo "coverage: PASS"

# Run every proof; anything but PASS fails. sby runs in dv/formal, so the
# [files] paths of a proof are relative to that folder.
formal:
	@$(shell_helpers)
	shopt -s nullglob
	proofs=(dv/formal/*.sby)
	if (( $${#proofs[@]} == 0 )); then
	  echo "formal: FAIL, no dv/formal/*.sby found"
	  exit 1
	fi
	work=$(abspath $(BUILD_DIR)/formal)
	mkdir -p "$$work"
	failed=()
	for proof in "$${proofs[@]}"; do
	  name=$$(basename "$$proof" .sby)
	  rm -rf "$$work/$$name" "$$work/$${name}"_*
	  (cd dv/formal && run sby -f -j 2 --prefix "$$work/$$name" "$$name.sby") || true
	  statuses=()
	  for status in "$$work/$$name"/status "$$work/$${name}"_*/status; do
	    [[ -f "$$status" ]] && statuses+=("$$status")
	  done
	  if (( $${#statuses[@]} == 0 )); then
	    echo "formal: $$name FAIL, no status written"
	    failed+=("$$name")
	  fi
	  for status in "$${statuses[@]}"; do
	    task=$$(basename "$$(dirname "$$status")")
	    result=$$(cut -d' ' -f1 "$$status")
	    echo "formal: $$task $$result"
	    [[ "$$result" == PASS ]] || failed+=("$$task")
	  done
	done
	if (( $${#failed[@]} )); then
	  echo "formal: FAIL in $${failed[*]}"
	  exit 1
	fi
	echo "formal: PASS, $${#proofs[@]} proof files"

# MUTANTS_ARGS passes options to the runner, e.g. "--jobs 4" or "--only M01 M07"
MUTANTS_ARGS ?=

mutants:
	@$(shell_helpers)
	if [[ ! -f dv/mutants/run.py ]]; then
	  echo "mutants: FAIL, dv/mutants/run.py is missing"
	  exit 1
	fi
	run $(PYTHON) dv/mutants/run.py $(MUTANTS_ARGS)

# ACCURACY_ARGS selects a subset, e.g. "--build hs"
ACCURACY_ARGS ?=

accuracy:
	@$(shell_helpers)
	if [[ ! -f dv/model/accuracy.py ]]; then
	  echo "accuracy: FAIL, dv/model/accuracy.py is missing"
	  exit 1
	fi
	run $(PYTHON) dv/model/accuracy.py $(ACCURACY_ARGS)

# Sources of SYNTH_TOP: SYNTH_FILES when set, else the file list that names
# it as its top, else the whole rtl/ collection. A nested "-f" list is read
# from the repository root, as Verilator and slang read it.
define synth_sources
sources="$(addprefix $(CURDIR)/,$(SYNTH_FILES))"
for list in $(wildcard rtl/*.f); do
  if [[ -z "$(SYNTH_FILES)" && "$$(list_top "$$list")" == "$(SYNTH_TOP)" ]]; then
    sources=$$(list_sources "$$list" | tr '\n' ' ')
  fi
done
if [[ -z "$$sources" ]]; then
  sources="$(addprefix $(CURDIR)/,$(RTL_COLLECTION))"
fi
endef

define check_flow
if [[ -z "$(SYNTH_TOP)" ]]; then
  echo "$@: FAIL, set SYNTH_TOP to a module, e.g. make $@ SYNTH_TOP=pmd_ram_1r1w"
  exit 1
fi
if [[ -z "$${FLOW_HOME:-}" || ! -f "$${FLOW_HOME}/Makefile" ]]; then
  echo "$@: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"
  exit 1
fi
endef

synth:
	@$(shell_helpers)
	$(check_flow)
	$(synth_sources)
	run $(FLOW_MAKE) VERILOG_FILES="$$sources" synth
	run $(FLOW_MAKE) VERILOG_FILES="$$sources" run \
	  RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=pmd_synth_timing \
	  PMD_STAGE_DB=1_synth.odb PMD_STAGE_SDC=1_synth.sdc \
	  | tee $(BUILD_DIR)/syn/$(SYNTH_NAME)/synth_timing.txt | grep '^pmd_timing:'
	run $(PYTHON) syn/unit_area.py $(FLOW_REPORTS)/synth_stat.txt $(SYNTH_TOP) \
	  | tee $(BUILD_DIR)/syn/$(SYNTH_NAME)/unit_area.txt

# Flop, array, adder and multiplier bits per unit from the flow's elaborated
# netlist, in minutes where a full synthesis takes hours
unit-bits:
	@$(shell_helpers)
	$(check_flow)
	$(synth_sources)
	work=$(abspath $(BUILD_DIR)/syn/$(SYNTH_NAME)_bits)
	run $(FLOW_MAKE) WORK_HOME=$$work VERILOG_FILES="$$sources" \
	  $$work/results/asap7/$(SYNTH_TOP)/base/1_1_yosys_canonicalize.rtlil
	run yosys -q -p "read_rtlil $$work/results/asap7/$(SYNTH_TOP)/base/1_1_yosys_canonicalize.rtlil; \
	  proc; opt_clean; write_json $$work/units.json"
	run $(PYTHON) syn/unit_area.py $$work/units.json $(SYNTH_TOP) | tee $$work/unit_bits.txt

# Route, then check DRC, routing and slack at both corners
pnr:
	@$(shell_helpers)
	$(check_flow)
	$(synth_sources)
	run $(FLOW_MAKE) VERILOG_FILES="$$sources" finish
	report=$(BUILD_DIR)/syn/$(SYNTH_NAME)/pnr_timing.txt
	run $(FLOW_MAKE) VERILOG_FILES="$$sources" run \
	  RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=pmd_pnr_timing \
	  PMD_STAGE_DB=6_final.odb PMD_STAGE_SDC=6_final.sdc PMD_STAGE_PARASITICS=routed \
	  | tee "$$report" | grep '^pmd_timing:'
	route_metrics=$(BUILD_DIR)/syn/$(SYNTH_NAME)/logs/asap7/$(SYNTH_TOP)/base/5_2_route.json
	drc=$$($(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$$route_metrics")
	unrouted=$$(sed -n 's/^pmd_timing: unrouted nets //p' "$$report")
	negative=$$(grep -c '^pmd_timing: all paths .* slack -' "$$report" || true)
	echo "pnr: router DRC violations $$drc, unrouted nets $${unrouted:-unknown}, negative slack corners $$negative"
	if [[ "$$drc" != 0 || "$$unrouted" != 0 || "$$negative" != 0 ]]; then
	  echo "pnr: FAIL"
	  exit 1
	fi
	echo "pnr: PASS"

# Gate-level runs of a netlist from make synth, outside CI. make gate runs
# the netlist under its cocotb tests in Verilator, and make gate-x starts it
# from X in Icarus and checks its control outputs after reset.
GATE_TOP ?= pmd_top_hs
GATE_NETLIST ?= $(firstword $(wildcard $(addprefix $(BUILD_DIR)/syn/$(GATE_TOP)/results/asap7/$(GATE_TOP)/base/,1_synth.v 1_2_yosys.v)))
GATE_RESET_CYCLES ?= 1
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

define check_netlist
if [[ ! -f "$(GATE_NETLIST)" ]]; then
  echo "$@: FAIL, no netlist of $(GATE_TOP); run make synth SYNTH_TOP=$(GATE_TOP) or set GATE_NETLIST"
  exit 1
fi
echo "$@: $(GATE_TOP) from $(GATE_NETLIST)"
endef

gate:
	@$(shell_helpers)
	$(check_netlist)
	run env PMD_GATE_NETLIST=$(abspath $(GATE_NETLIST)) $(PYTHON) -m pytest -p no:cacheprovider -s \
	  dv/tests/gate/gate_tests.py -k "test_$(GATE_TOP)"

gate-x:
	@$(shell_helpers)
	$(check_netlist)
	bench=dv/tests/gate/$(GATE_TOP)_x_tb.sv
	[[ -f "$$bench" ]] || { echo "gate-x: FAIL, no testbench $$bench"; exit 1; }
	[[ -n "$(wildcard $(GATE_CELLS)/asap7sc7p5t_*.v)" ]] || { echo "gate-x: FAIL, no ASAP7 cell models under FLOW_HOME"; exit 1; }
	work=$(BUILD_DIR)/gate_x/$(GATE_TOP)
	mkdir -p "$$work"
	run iverilog -g2012 -o "$$work/sim.vvp" -s $(GATE_TOP)_x_tb rtl/pmd_pkg.sv $(GATE_NETLIST) \
	  $(wildcard $(GATE_CELLS)/asap7sc7p5t_*.v) -f $(MACRO_LIST) "$$bench"
	run vvp -n "$$work/sim.vvp" +reset_cycles=$(GATE_RESET_CYCLES) | tee "$$work/run.log"
	grep -q "^reset_x: PASS" "$$work/run.log" || { echo "gate-x: FAIL"; exit 1; }
	echo "gate-x: PASS"
