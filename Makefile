# Pocono-MIMO detector make targets

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.ONESHELL:
.DEFAULT_GOAL := all

PYTHON ?= python3
empty :=
space := $(empty) $(empty)
BUILD_DIR := build
SHIPPED_LISTS := rtl/pmd_hs.f rtl/pmd_cpe.f
LINT_WAIVERS := rtl/lint_waivers.vlt
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2
FORMAT_FILES = $(sort $(wildcard rtl/*.sv rtl/*.svh dv/sva/*.sv dv/macros/*.sv dv/formal/*.sv dv/tests/*/*.sv syn/*.sv))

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
# FLOW_CORES is the flow's thread count for placement and routing.
SYNTH_TOP ?=
SYNTH_FILES ?=
SYNTH_PARAMS ?=
SYNTH_NAME ?= $(SYNTH_TOP)
FLOW_CORES ?= 2
FLOW_MAKE = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	NUM_CORES=$(FLOW_CORES) \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	DESIGN_NAME=$(SYNTH_TOP) \
	VERILOG_TOP_PARAMS="$(SYNTH_PARAMS)" \
	WORK_HOME=$(abspath $(BUILD_DIR)/syn/$(SYNTH_NAME))
FLOW_REPORTS = $(BUILD_DIR)/syn/$(SYNTH_NAME)/reports/asap7/$(SYNTH_TOP)/base

.PHONY: all lint elab test coverage formal mutants accuracy rank-sweep synth synth-timing fanout unit-bits pnr gate gate-x format format-check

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

# Elaborate with Yosys; latches are allowed in the clock gate and at the RAM macro inputs only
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

# Build every simulation model first, one per worker, then deal the tests out
# one at a time. Runs of one model share its build, so the cases of one file
# spread over the workers. A failed build fails again, with its log, in the
# test pass.
TEST_JOBS ?= 4
TEST_DIST = -n $(TEST_JOBS) --dist load --maxschedchunk 1

test:
	@$(shell_helpers)
	echo "test: building the simulation models, $(TEST_JOBS) at a time"
	run env PMD_BUILD_ONLY=1 $(PYTHON) -m pytest $(TEST_DIST) -q -o addopts=--strict-markers --durations=20 \
	  || echo "test: a model did not build"
	echo "test: running the tests"
	run $(PYTHON) -m pytest $(TEST_DIST) --durations=20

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

# Run every task of every proof; anything but PASS fails. The tasks share one
# make job server, in which each Yosys or solver process of sby takes a job,
# so at most FORMAL_JOBS of them run at once. FORMAL_FIRST names the longest
# tasks, which start first so that the short ones fill in beside them. sby
# runs in dv/formal, so the [files] paths of a proof are relative to that
# folder. FORMAL_PROOFS selects proof files, e.g. dv/formal/pmd_pack.sby.
FORMAL_JOBS ?= 3
FORMAL_PROOFS ?= $(sort $(wildcard dv/formal/*.sby))
FORMAL_FIRST := pmd_dma_write.prove pmd_dma_write.cover pmd_pack_order.prove \
	pmd_dma_read.cover pmd_job_queue.cpe pmd_job_queue.handset
FORMAL_WORK = $(abspath $(BUILD_DIR)/formal)

formal:
	@$(shell_helpers)
	proofs=($(FORMAL_PROOFS))
	if (( $${#proofs[@]} == 0 )); then
	  echo "formal: FAIL, no proof file found"
	  exit 1
	fi
	mkdir -p $(FORMAL_WORK)

	# List each proof's tasks, as proof.task, or the proof alone without tasks
	tasks=()
	for proof in "$${proofs[@]}"; do
	  name=$$(basename "$$proof" .sby)
	  listed=$$(cd dv/formal && sby --dumptasks "$$name.sby")
	  if [[ -z "$$listed" ]]; then
	    tasks+=("$$name")
	  fi
	  for task in $$listed; do
	    tasks+=("$$name.$$task")
	  done
	done

	# Start the long tasks first
	ordered=()
	for task in $(FORMAL_FIRST); do
	  [[ " $${tasks[*]} " == *" $$task "* ]] && ordered+=("$$task")
	done
	for task in "$${tasks[@]}"; do
	  [[ " $${ordered[*]} " == *" $$task "* ]] || ordered+=("$$task")
	done
	echo "formal: $${#ordered[@]} tasks of $${#proofs[@]} proof files, $(FORMAL_JOBS) jobs"
	started=$$SECONDS
	run $(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) "$${ordered[@]/#/formal-task/}" || true

	# Read every task's status and time
	failed=()
	for task in "$${ordered[@]}"; do
	  name=$${task/./_}
	  folder=$(FORMAL_WORK)/$$name
	  if [[ ! -f "$$folder/status" ]]; then
	    echo "formal: $$name FAIL, no status written"
	    failed+=("$$name")
	    continue
	  fi
	  result=$$(cut -d' ' -f1 "$$folder/status")
	  elapsed=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$$folder/logfile.txt" | tail -n 1)
	  echo "formal: $$name $$result $${elapsed:-?} s"
	  [[ "$$result" == PASS ]] || failed+=("$$name")
	done
	echo "formal: $$((SECONDS - started)) s in all"
	if (( $${#failed[@]} )); then
	  echo "formal: FAIL in $${failed[*]}"
	  exit 1
	fi
	echo "formal: PASS, $${#ordered[@]} tasks"

# One task of a proof, as proof.task, failing unless sby writes PASS. The +
# hands the job server to sby.
formal-task/%:
	+@$(shell_helpers)
	proof=$(basename $*)
	task=$(patsubst .%,%,$(suffix $*))
	folder=$(FORMAL_WORK)/$${proof}$${task:+_$$task}

	# Remove the last run first, because sby stops before its own clean-up on a bad
	# task or proof file, and its old status would then be read as this run's
	rm -rf "$$folder"
	cd dv/formal
	run sby -f -d "$$folder" "$$proof.sby" $$task || true
	result=$$(cut -d' ' -f1 "$$folder/status" 2>/dev/null || true)
	echo "formal-task: $* $${result:-FAIL, no status written}"
	[[ "$$result" == PASS ]]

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

# Sweep the RANK_DEFICIENT capture latency of one top, outside CI. RANK_POINTS
# selects the points as crosses of field=values lists, separated by semicolons,
# e.g. "rbs=2 k=1-16 position=first,middle latency=8"; the fields left out, or
# an empty RANK_POINTS, take the lists of RANK_SWEEP_FIELDS in the top's test file.
RANK_BUILD ?= cpe
RANK_POINTS ?=

rank-sweep:
	@$(shell_helpers)
	run env PMD_RANK_POINTS="$(RANK_POINTS)" $(PYTHON) -m pytest -p no:cacheprovider -s \
	  dv/tests/top/rank_sweep.py -k "$(RANK_BUILD)"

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

# Time the synthesized netlist, with the report in $(1).txt of the build folder
define synth_timing
run $(FLOW_MAKE) VERILOG_FILES="$$sources" run \
  RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=pmd_$(1) \
  PMD_STAGE_DB=1_synth.odb PMD_STAGE_SDC=1_synth.sdc \
  | tee $(BUILD_DIR)/syn/$(SYNTH_NAME)/$(1).txt | grep '^pmd_timing:'
endef

synth:
	@$(shell_helpers)
	$(check_flow)
	$(synth_sources)
	run $(FLOW_MAKE) VERILOG_FILES="$$sources" synth
	$(call synth_timing,synth_timing)
	run $(PYTHON) syn/unit_area.py $(FLOW_REPORTS)/synth_stat.txt $(SYNTH_TOP) \
	  | tee $(BUILD_DIR)/syn/$(SYNTH_NAME)/unit_area.txt
	$(MAKE) --no-print-directory fanout

# Time a finished synthesis again, for example the fast corner alone of a
# top whose run could time only the slow one (CORNERS=BC)
synth-timing:
	@$(shell_helpers)
	$(check_flow)
	$(synth_sources)
	$(call synth_timing,synth_timing_$(subst $(space),_,$(CORNERS)))

# Nets with the most loads in the synthesized netlist, through buffers and
# across the kept hierarchy
fanout:
	@$(shell_helpers)
	$(check_flow)
	netlist=$(firstword $(wildcard $(addprefix $(BUILD_DIR)/syn/$(SYNTH_NAME)/results/asap7/$(SYNTH_TOP)/base/,1_synth.v 1_2_yosys.v)))
	[[ -n "$$netlist" ]] || { echo "fanout: FAIL, no netlist of $(SYNTH_TOP); run make synth SYNTH_TOP=$(SYNTH_TOP)"; exit 1; }
	libraries=$(FLOW_HOME)/platforms/asap7/lib/NLDM
	run $(PYTHON) syn/fanout.py "$$netlist" $(SYNTH_TOP) \
	  --liberty $$libraries/asap7sc7p5t_*_RVT_SS_*.lib* $$libraries/fake*.lib \
	  | tee $(BUILD_DIR)/syn/$(SYNTH_NAME)/fanout.txt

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
# from X in Icarus and checks its control outputs after reset. Neither binds
# the checkers of dv/sva/pmd_sva.f, which need RTL signals. make gate says so
# to the test runner by PMD_WITHOUT_CHECKERS=1, without which the runner builds
# no netlist, and make gate-x compiles a list of its own that leaves them out.
GATE_TOP ?= pmd_top_hs
GATE_NETLIST ?= $(firstword $(wildcard $(addprefix $(BUILD_DIR)/syn/$(GATE_TOP)/results/asap7/$(GATE_TOP)/base/,1_synth.v 1_2_yosys.v)))
GATE_RESET_CYCLES ?= 1
GATE_JOBS ?= 3
GATE_CELLS_AT_ONCE ?= 150000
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
	run env PMD_WITHOUT_CHECKERS=1 PMD_GATE_NETLIST=$(abspath $(GATE_NETLIST)) PMD_GATE_JOBS=$(GATE_JOBS) \
	  PMD_GATE_CELLS=$(GATE_CELLS_AT_ONCE) $(PYTHON) -m pytest -p no:cacheprovider -s \
	  dv/tests/gate/gate_tests.py -k "test_$(GATE_TOP)"

# GATE_X_MODELS names the cell models of make gate-x. With "flow primitive"
# the netlist runs under both and their output traces are compared.
GATE_X_MODELS ?= primitive
GATE_TIME := /usr/bin/time -f "gate-x: %e s, peak resident %M kB"

gate-x:
	@$(shell_helpers)
	$(check_netlist)
	bench=dv/tests/gate/$(GATE_TOP)_x_tb.sv
	[[ -f "$$bench" ]] || { echo "gate-x: FAIL, no testbench $$bench"; exit 1; }
	cells=($(wildcard $(GATE_CELLS)/asap7sc7p5t_*.v))
	(( $${#cells[@]} )) || { echo "gate-x: FAIL, no ASAP7 cell models under FLOW_HOME"; exit 1; }
	[[ -x /usr/bin/time ]] || { echo "gate-x: FAIL, /usr/bin/time is needed for the time and memory report"; exit 1; }
	work=$(BUILD_DIR)/gate_x/$(GATE_TOP)
	failed=()
	for models in $(GATE_X_MODELS); do
	  mkdir -p "$$work/$$models"
	  rm -f "$$work/$$models/sim.vvp" "$$work/$$models/run.log" "$$work/$$models/trace.txt"
	  echo "gate-x: $$models cell models"
	  case "$$models" in
	    flow)
	      sources=($(GATE_NETLIST) "$${cells[@]}")
	      ;;
	    primitive)
	      run $(GATE_TIME) $(PYTHON) dv/tests/gate/primitive_netlist.py --netlist $(GATE_NETLIST) \
	        --output "$$work/primitive/netlist.v" --cells "$$work/primitive/cells.v" \
	        --check "$$work/primitive/cell_check.v" "$${cells[@]}"
	      run iverilog -g2012 -o "$$work/primitive/cell_check.vvp" -s pmd_cell_check "$${cells[@]}" \
	        "$$work/primitive/cells.v" "$$work/primitive/cell_check.v" 2>&1 | { grep -v "sorry: ifnone" || true; }
	      run vvp -n "$$work/primitive/cell_check.vvp" | tee "$$work/primitive/cell_check.log" || true
	      grep -q "^cell_check: PASS" "$$work/primitive/cell_check.log" || { echo "gate-x: FAIL in the cell check"; exit 1; }
	      sources=("$$work/primitive/netlist.v" "$$work/primitive/cells.v")
	      ;;
	    *)
	      echo "gate-x: FAIL, GATE_X_MODELS takes primitive and flow, not $$models"
	      exit 1
	      ;;
	  esac
	  # Drop the notes on the flow's specify blocks, which Icarus does not run without -gspecify
	  run $(GATE_TIME) iverilog -g2012 -Idv/tests/gate -o "$$work/$$models/sim.vvp" -s $(GATE_TOP)_x_tb rtl/pmd_pkg.sv \
	    "$${sources[@]}" -f $(MACRO_LIST) "$$bench" 2>&1 | { grep -v "sorry: ifnone" || true; }
	  [[ -f "$$work/$$models/sim.vvp" ]] || { echo "gate-x: FAIL, the $$models compile wrote no simulation"; exit 1; }
	  run $(GATE_TIME) vvp -n "$$work/$$models/sim.vvp" +reset_cycles=$(GATE_RESET_CYCLES) \
	    +trace="$$work/$$models/trace.txt" 2>&1 | tee "$$work/$$models/run.log" || true
	  grep -q "^reset_x: PASS" "$$work/$$models/run.log" || failed+=("$$models")
	done
	if [[ "$(GATE_X_MODELS)" == *flow* && "$(GATE_X_MODELS)" == *primitive* ]]; then
	  run cmp "$$work/flow/trace.txt" "$$work/primitive/trace.txt" || { echo "gate-x: FAIL, the traces differ"; exit 1; }
	  echo "gate-x: flow and primitive traces equal, $$(wc -l < "$$work/flow/trace.txt") cycles"
	fi
	if (( $${#failed[@]} )); then
	  echo "gate-x: FAIL under the $${failed[*]} cell models, see run.log in $$work"
	  exit 1
	fi
	echo "gate-x: PASS"
