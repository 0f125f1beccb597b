# Pecos-TIADC build, checks and synthesis

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

# Yosys's abc hangs under a long TMPDIR
export TMPDIR := /tmp

BUILD := build
JOBS ?= $(shell nproc)
TOP ?= tic_top

# File lists
RTL_F := rtl/tic_rtl.f
CHECKERS_F := dv/checkers/tic_checkers.f
f_sources = $(filter %.sv %.svh %.v,$(shell sed -e 's://.*::' $(1) 2>/dev/null))
RTL_SRC := $(call f_sources,$(RTL_F))
CHECKERS_SRC := $(call f_sources,$(CHECKERS_F))

TB_CPP := $(wildcard dv/tb/*.cpp)
MODEL_CPP := $(filter-out dv/model/tic_model_selftest.cpp,$(wildcard dv/model/*.cpp))
COMMON_CPP := $(wildcard dv/common/*.cpp)
COMMON_HEADERS := $(wildcard dv/common/*.h)
CPP_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h sw/*.h) $(COMMON_HEADERS)

.PHONY: all lint lint-synth lint-sim elab formal tb selftest unit test sweep synth pnr gls study clean

all: lint test elab

# Lint

VERILATOR_LINT := verilator --lint-only -Wall --quiet lint/verilator.vlt --top-module tic_top
SLANG_LINT := slang -q -f lint/slang.f --top tic_top

lint: lint-synth lint-sim

# The synthesis build takes the lane RAM from the platform's fake RAM macro
# and the clock gates from its standard cells. The macro's model joins as a
# library file. The cell's own model is written for gate-level simulation and
# does not lint, so a port view stands in for it.
RAM_MACRO_MODEL = $(FLOW_HOME)/platforms/asap7/verilog/fakeram_32x46.v
CLOCK_GATE_VIEW = lint/asap7_icg.v
LINT_SYNTH_DEFINES = -DSYNTHESIS -DTIC_ASAP7_MACROS -DTIC_ASAP7_CELLS

lint-synth:
	@test -f "$(RAM_MACRO_MODEL)" || { echo "lint: RAM macro model $(RAM_MACRO_MODEL) not found"; exit 1; }
	$(VERILATOR_LINT) $(LINT_SYNTH_DEFINES) -f $(RTL_F) -v $(RAM_MACRO_MODEL) -v $(CLOCK_GATE_VIEW)
	$(SLANG_LINT) $(LINT_SYNTH_DEFINES) -f $(RTL_F) -v $(RAM_MACRO_MODEL) -v $(CLOCK_GATE_VIEW)
	@echo "lint: synthesis build clean"

lint-sim:
	$(VERILATOR_LINT) --assert -f $(RTL_F) -f $(CHECKERS_F)
	$(SLANG_LINT) -f $(RTL_F) -f $(CHECKERS_F)
	@echo "lint: simulation build clean"

# Elaboration check

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: tic_top, log in $(BUILD)/elab/yosys.log"
	@yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null 2>&1 \
	  || { grep -E -A8 ": error:|^Warning:|^ERROR:" $(BUILD)/elab/yosys.log | head -n 40; exit 1; }
	@echo "elab: no asynchronous flop, logic loop, undriven or multiply driven net, and no latch outside the clock gates"

# Formal proofs
#
# Every dv/formal/*.sby is one property set with a proof task and a cover
# task. A set passes only when its proof closes and every cover is reached;
# a failed, undecided or timed-out task fails it. A set listed as
# 'formal <set>' in the known issues is reported as XFAIL or XPASS.

FORMAL_TIMEOUT ?= 480

formal:
	@for tool in sby yosys yosys-abc bitwuzla yices-smt2; do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; done
	@$(call check_known_issues)
	@python3 dv/formal/run.py --work $(BUILD)/formal --known $(KNOWN_ISSUES) --jobs $(JOBS) \
	  --timeout $(FORMAL_TIMEOUT)

# Harness and model self-test. COVERAGE_FLAGS is set only by the coverage
# target, which builds its own copies in its own folders.

COVERAGE_FLAGS :=
TB_DIR := $(BUILD)/tb
TB_BIN := $(TB_DIR)/Vtic_top
SELFTEST_BIN := $(BUILD)/selftest/tic_model_selftest

tb: $(TB_BIN)
selftest: $(SELFTEST_BIN)

$(TB_BIN): $(RTL_F) $(RTL_SRC) $(CHECKERS_F) $(CHECKERS_SRC) $(TB_CPP) $(MODEL_CPP) $(COMMON_CPP) $(CPP_HEADERS) \
  lint/verilator.vlt \
  $(filter %.vlt,$(COVERAGE_FLAGS))
	@test -n "$(TB_CPP)" || { echo "tb: no harness sources in dv/tb"; exit 1; }
	@mkdir -p $(TB_DIR)
	verilator --cc --exe --build --assert -Wall --x-assign unique --x-initial unique \
	  --quiet -j $(JOBS) --Mdir $(TB_DIR) --top-module tic_top \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/common -I$(CURDIR)/sw" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
	  $(COVERAGE_FLAGS) lint/verilator.vlt -f $(RTL_F) -f $(CHECKERS_F) $(abspath $(TB_CPP) $(MODEL_CPP) $(COMMON_CPP))

$(SELFTEST_BIN): dv/model/tic_model_selftest.cpp $(MODEL_CPP) $(wildcard dv/model/*.h sw/*.h)
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -o $@ $(filter %.cpp,$^)

# Unit bench of the statistics engine, built with the checkers bound

STATS_UNIT := dv/unit/tic_stats
STATS_UNIT_DIR := $(BUILD)/unit/tic_stats
STATS_UNIT_BIN := $(STATS_UNIT_DIR)/Vtic_stats_unit
STATS_UNIT_CPP := $(wildcard $(STATS_UNIT)/*.cpp)
STATS_UNIT_LIST := $(STATS_UNIT)/testlist.txt

$(STATS_UNIT_BIN): $(RTL_F) $(RTL_SRC) $(CHECKERS_F) $(CHECKERS_SRC) $(STATS_UNIT)/tic_stats_unit.sv \
  $(STATS_UNIT_CPP) $(wildcard $(STATS_UNIT)/*.h) $(COMMON_CPP) $(COMMON_HEADERS) lint/verilator.vlt \
  $(filter %.vlt,$(COVERAGE_FLAGS))
	@mkdir -p $(STATS_UNIT_DIR)
	verilator --cc --exe --build --assert -Wall --x-assign unique --x-initial unique \
	  --quiet -j $(JOBS) --Mdir $(STATS_UNIT_DIR) --top-module tic_stats_unit \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/$(STATS_UNIT) -I$(CURDIR)/dv/common" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
	  $(COVERAGE_FLAGS) lint/verilator.vlt -f $(RTL_F) -f $(CHECKERS_F) $(STATS_UNIT)/tic_stats_unit.sv \
	  $(abspath $(STATS_UNIT_CPP) $(COMMON_CPP))

# Unit bench of the loop engine, built with the checkers bound and the
# reference model linked in

LOOP_UNIT := dv/unit/tic_loop
LOOP_UNIT_DIR := $(BUILD)/unit/tic_loop
LOOP_UNIT_BIN := $(LOOP_UNIT_DIR)/Vtic_loop_unit
LOOP_UNIT_CPP := $(wildcard $(LOOP_UNIT)/*.cpp)
LOOP_UNIT_LIST := $(LOOP_UNIT)/testlist.txt

$(LOOP_UNIT_BIN): $(RTL_F) $(RTL_SRC) $(CHECKERS_F) $(CHECKERS_SRC) $(LOOP_UNIT)/tic_loop_unit.sv \
  $(LOOP_UNIT_CPP) $(wildcard $(LOOP_UNIT)/*.h) $(MODEL_CPP) $(COMMON_CPP) $(CPP_HEADERS) lint/verilator.vlt \
  $(filter %.vlt,$(COVERAGE_FLAGS))
	@mkdir -p $(LOOP_UNIT_DIR)
	verilator --cc --exe --build --assert -Wall --x-assign unique --x-initial unique \
	  --quiet -j $(JOBS) --Mdir $(LOOP_UNIT_DIR) --top-module tic_loop_unit \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/$(LOOP_UNIT) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/common -I$(CURDIR)/sw" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
	  $(COVERAGE_FLAGS) lint/verilator.vlt -f $(RTL_F) -f $(CHECKERS_F) $(LOOP_UNIT)/tic_loop_unit.sv \
	  $(abspath $(LOOP_UNIT_CPP) $(MODEL_CPP) $(COMMON_CPP))

# Tests
#
# The closing line counts the model self-test, every line of the testlist
# and of the unit test lists, the oracle spur run and the sweep subset as one
# test each. A test line that matches the name and seed of a known issue is
# reported as XFAIL and left out of both counts, or as XPASS and counted as
# passed.

TESTLIST := dv/tests/testlist.txt
KNOWN_ISSUES := dv/tests/known_issues.txt
TEST_DIR := $(BUILD)/test
ORACLE_DIR := $(BUILD)/oracle
SWEEP_DIR := $(BUILD)/sweep
TEST_TIMEOUT ?= 900

# Convergence runs of the sweep. make test runs two of them beside the
# testlist: t0.13, whose spurs are checked against theory, and clip, whose
# bursts freeze every loop and which is judged against t0.13.
SWEEP = python3 dv/pymodel/sweep.py --sim $(TB_BIN) --known $(KNOWN_ISSUES)
SWEEP_TEST_CASES := t0.13 clip
SWEEP_TIMEOUT ?= 1800

# One test line in, one result line out, run by TEST_BIN with its log in
# TEST_LOGS, and with its coverage data in TEST_COVERAGE when that is set
define run_test
name=$$1 seed=$$2
shift 2
log=$$TEST_LOGS/$$name.$$seed.log
rc=0
coverage_file=$${TEST_COVERAGE:+"+verilator+coverage+file+$$TEST_COVERAGE/$$name.$$seed.dat"}
timeout -k 10 $(TEST_TIMEOUT) $$TEST_BIN +test=$$name +seed=$$seed "$$@" +verilator+rand+reset+2 $$coverage_file > $$log 2>&1 || rc=$$?
last=$$(grep -v '^[[:space:]]*$$' $$log | tail -n 1 || true)
if [ $$rc -eq 0 ] && [[ $$last == PASS* ]]; then
  verdict=PASS note=
elif [ $$rc -eq 124 ]; then
  verdict=FAIL note="timed out after $(TEST_TIMEOUT) s"
else
  verdict=FAIL note="exit $$rc: $${last:-no output}"
fi
reason=$$(awk -v name=$$name -v seed=$$seed '{ split($$0, part, "#"); split(part[1], key, " ") } key[1] == name && key[2] == seed { sub(/^[ \t]+/, "", part[2]); print part[2] }' $(KNOWN_ISSUES) 2> /dev/null || true)
if [ -n "$$reason" ]; then
  verdict=X$$verdict note="known issue: $$reason"
fi
echo "$$verdict $$name $$seed$${*:+ $$*}$${note:+  ($$note)}"
endef
export run_test

# Closing counts of a results file
define count_results
results=$$1
passed=$$(grep -c -E '^X?PASS ' $$results || true)
failed=$$(grep -c '^FAIL ' $$results || true)
xfail=$$(grep -c '^XFAIL ' $$results || true)
if grep -q '^XPASS ' $$results; then
  echo "********************************************************************"
  echo "XPASS: these known issues now pass, take them out of $(KNOWN_ISSUES):"
  grep '^XPASS ' $$results
  echo "********************************************************************"
fi
[ $$xfail -eq 0 ] || echo "XFAIL: $$xfail known issue(s) still fail, counted in neither total"
echo "$$passed passed, $$failed failed"
[ $$failed -eq 0 ]
endef
export count_results

# Test lines without comments or blank lines
test_lines = sed -e 's/\#.*//' -e 's/[[:space:]]*$$//' -e '/^$$/d' $(1) > $(2) && \
  { test -s $(2) || { echo "test: $(1) lists no test"; exit 1; }; }

check_known_issues = if [ -f $(KNOWN_ISSUES) ] && grep -v '^[[:space:]]*$$' $(KNOWN_ISSUES) \
  | grep -v '\#[[:space:]]*[^[:space:]]'; then echo "test: every known issue needs a reason after '\#'"; exit 1; fi

UNIT_RUN := $(BUILD)/unit/run

unit: $(STATS_UNIT_BIN) $(LOOP_UNIT_BIN)
	@rm -rf $(UNIT_RUN)
	@mkdir -p $(UNIT_RUN)
	@$(call check_known_issues)
	@$(call test_lines,$(STATS_UNIT_LIST),$(UNIT_RUN)/stats_unit_lines.txt)
	@$(call test_lines,$(LOOP_UNIT_LIST),$(UNIT_RUN)/loop_unit_lines.txt)
	@{ \
	  TEST_BIN=$(STATS_UNIT_BIN) TEST_LOGS=$(UNIT_RUN) xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ \
	    < $(UNIT_RUN)/stats_unit_lines.txt; \
	  TEST_BIN=$(LOOP_UNIT_BIN) TEST_LOGS=$(UNIT_RUN) xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ \
	    < $(UNIT_RUN)/loop_unit_lines.txt; \
	} | tee $(UNIT_RUN)/results.txt
	@bash -c "$$count_results" _ $(UNIT_RUN)/results.txt

test: $(TB_BIN) $(SELFTEST_BIN) $(STATS_UNIT_BIN) $(LOOP_UNIT_BIN)
	@rm -rf $(TEST_DIR) $(ORACLE_DIR)
	@mkdir -p $(TEST_DIR)
	@$(call check_known_issues)
	@$(call test_lines,$(TESTLIST),$(TEST_DIR)/lines.txt)
	@$(call test_lines,$(STATS_UNIT_LIST),$(TEST_DIR)/stats_unit_lines.txt)
	@$(call test_lines,$(LOOP_UNIT_LIST),$(TEST_DIR)/loop_unit_lines.txt)
	@{ \
	  sweep_log=$(TEST_DIR)/sweep.log; \
	  { timeout -k 10 $(SWEEP_TIMEOUT) $(SWEEP) --work $(TEST_DIR)/sweep --jobs 2 --cases $(SWEEP_TEST_CASES) \
	    > $$sweep_log 2>&1; echo $$? > $$sweep_log.rc; } & \
	  sweep_pid=$$!; \
	  if timeout -k 10 $(TEST_TIMEOUT) $(SELFTEST_BIN) > $(TEST_DIR)/model_selftest.log 2>&1; then echo "PASS model_selftest"; \
	  else echo "FAIL model_selftest  (see $(TEST_DIR)/model_selftest.log)"; fi; \
	  TEST_BIN=$(TB_BIN) TEST_LOGS=$(TEST_DIR) xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ < $(TEST_DIR)/lines.txt; \
	  TEST_BIN=$(STATS_UNIT_BIN) TEST_LOGS=$(TEST_DIR) xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ \
	    < $(TEST_DIR)/stats_unit_lines.txt; \
	  TEST_BIN=$(LOOP_UNIT_BIN) TEST_LOGS=$(TEST_DIR) xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ \
	    < $(TEST_DIR)/loop_unit_lines.txt; \
	  log=$(TEST_DIR)/oracle.log rc=0; \
	  timeout -k 10 $(TEST_TIMEOUT) python3 dv/pymodel/oracle.py --sim $(TB_BIN) --work $(ORACLE_DIR) --known $(KNOWN_ISSUES) > $$log 2>&1 || rc=$$?; \
	  closing=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  known=$$(grep -c '^XFAIL ' $$log || true); \
	  [ $$known -eq 0 ] || closing="$$closing, $$known known issue(s) failing as listed"; \
	  if [ $$rc -eq 0 ] && [[ $$closing == *" 0 failed"* ]]; then echo "PASS oracle  ($$closing)"; \
	  else echo "FAIL oracle  (exit $$rc, $${closing:-no closing line}, see $$log)"; fi; \
	  wait $$sweep_pid || true; \
	  rc=$$(cat $$sweep_log.rc 2> /dev/null || echo missing); \
	  closing=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$sweep_log | tail -n 1 || true); \
	  known=$$(grep -c '^XFAIL ' $$sweep_log || true); \
	  [ $$known -eq 0 ] || closing="$$closing, $$known known issue(s) failing as listed"; \
	  if [ "$$rc" = 0 ] && [[ $$closing == *" 0 failed"* ]]; then echo "PASS sweep $(SWEEP_TEST_CASES)  ($$closing)"; \
	  else echo "FAIL sweep $(SWEEP_TEST_CASES)  (exit $$rc, $${closing:-no closing line}, see $$sweep_log)"; fi; \
	} | tee $(TEST_DIR)/results.txt
	@bash -c "$$count_results" _ $(TEST_DIR)/results.txt

# Coverage
#
# Copies of the harness and of both unit benches are built with line
# and user coverage (Verilator's line coverage also instruments every if,
# else and case arm and both arms of ?:) and run every line of the test
# lists, each run into its own data file. The report merges the passing
# runs, applies the exclusions and checks the line and branch totals of the
# RTL and every cover property against the known issues.

COV_DIR := $(BUILD)/coverage
COV_TB_DIR := $(COV_DIR)/tb
COV_UNIT_DIR := $(COV_DIR)/unit
COV_LOOP_UNIT_DIR := $(COV_DIR)/loop_unit
COV_RUN := $(COV_DIR)/run
COV_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TARGET := 90

.PHONY: coverage
coverage:
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@$(MAKE) --no-print-directory tb TB_DIR=$(COV_TB_DIR) COVERAGE_FLAGS="$(COV_FLAGS)"
	@$(MAKE) --no-print-directory $(COV_UNIT_DIR)/Vtic_stats_unit STATS_UNIT_DIR=$(COV_UNIT_DIR) \
	  COVERAGE_FLAGS="$(COV_FLAGS)"
	@$(MAKE) --no-print-directory $(COV_LOOP_UNIT_DIR)/Vtic_loop_unit LOOP_UNIT_DIR=$(COV_LOOP_UNIT_DIR) \
	  COVERAGE_FLAGS="$(COV_FLAGS)"
	@rm -rf $(COV_RUN)
	@mkdir -p $(COV_RUN)/data
	@$(call check_known_issues)
	@$(call test_lines,$(TESTLIST),$(COV_RUN)/lines.txt)
	@$(call test_lines,$(STATS_UNIT_LIST),$(COV_RUN)/stats_unit_lines.txt)
	@$(call test_lines,$(LOOP_UNIT_LIST),$(COV_RUN)/loop_unit_lines.txt)
	@{ \
	  TEST_BIN=$(COV_TB_DIR)/Vtic_top TEST_LOGS=$(COV_RUN) TEST_COVERAGE=$(COV_RUN)/data \
	    xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ < $(COV_RUN)/lines.txt; \
	  TEST_BIN=$(COV_UNIT_DIR)/Vtic_stats_unit TEST_LOGS=$(COV_RUN) TEST_COVERAGE=$(COV_RUN)/data \
	    xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ < $(COV_RUN)/stats_unit_lines.txt; \
	  TEST_BIN=$(COV_LOOP_UNIT_DIR)/Vtic_loop_unit TEST_LOGS=$(COV_RUN) TEST_COVERAGE=$(COV_RUN)/data \
	    xargs -L 1 -P $(JOBS) bash -c "$$run_test" _ < $(COV_RUN)/loop_unit_lines.txt; \
	} | tee $(COV_RUN)/results.txt
	@tests=0; bash -c "$$count_results" _ $(COV_RUN)/results.txt || tests=$$?; \
	report=0; python3 dv/coverage/report.py --results $(COV_RUN)/results.txt --data $(COV_RUN)/data \
	  --rtl-f $(RTL_F) --exclusions $(COV_EXCLUSIONS) --known $(KNOWN_ISSUES) --target $(COV_TARGET) \
	  --out $(COV_DIR) || report=$$?; \
	[ $$tests -eq 0 ] || echo "coverage: a test failed, so the figures above lack its run"; \
	[ $$tests -eq 0 ] && [ $$report -eq 0 ]

# Every sweep case in parallel, with the results table
sweep: $(TB_BIN)
	@rm -rf $(SWEEP_DIR)
	@$(call check_known_issues)
	@$(SWEEP) --work $(SWEEP_DIR) --jobs $(JOBS)

# Mutant suite
#
# Each row of the table plants one fault in its own copy of the RTL, builds
# the harness against the copy with the tb recipe and runs the row's test. A
# killed mutant counts as passed. The time limits leave room for eight builds
# at once on a loaded machine; a build or test that runs out of time is never
# a kill.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD)/mutants

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --testlist $(TESTLIST) $(LOOP_UNIT_LIST) --rtl-f $(RTL_F) --known $(KNOWN_ISSUES) \
	  --out $(MUTANT_DIR) --jobs $(JOBS) --build-timeout 1200 --test-timeout 600

# Synthesis on ASAP7, TOP selects the unit. KEEP_UNITS=1 keeps every unit
# whole as well, in a run of its own, so that cells can be counted by unit.

KEEP_UNITS ?= 0
SYNTH_VARIANT := $(TOP)$(if $(filter 1,$(KEEP_UNITS)),_units)
SYNTH_WORK := $(abspath $(BUILD)/synth)
SYNTH_LOGS := $(SYNTH_WORK)/logs/asap7/tic/$(SYNTH_VARIANT)
SYNTH_REPORTS := $(SYNTH_WORK)/reports/asap7/tic/$(SYNTH_VARIANT)
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYNTH_WORK) FLOW_VARIANT=$(SYNTH_VARIANT) SYNTH_TOP=$(TOP) NUM_CORES=$(JOBS) \
  TIC_KEEP_UNITS=$(KEEP_UNITS)

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(SYNTH_LOGS)
	@echo "synth: $(SYNTH_VARIANT), log in $(SYNTH_LOGS)"
	@$(ORFS) synth > $(SYNTH_LOGS)/flow.log 2>&1 || { tail -n 30 $(SYNTH_LOGS)/flow.log; exit 1; }
	@$(ORFS) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=synth_timing > /dev/null 2>&1 \
	  || { tail -n 30 $(SYNTH_LOGS)/synth_timing.log; exit 1; }
	@python3 syn/report.py $(SYNTH_REPORTS)/synth_stat.txt $(SYNTH_REPORTS)/synth_timing_wc.rpt \
	  $(SYNTH_REPORTS)/synth_timing_core_wc.rpt $(TOP)

# Layout on ASAP7, outside CI. TOP selects the block or a unit with flat
# ports. The flow gets four cores, because the whole block needs most of the
# machine's memory in detailed route.

PNR_JOBS ?= 4
PNR_WORK := $(abspath $(BUILD)/pnr)
PNR_LOGS := $(PNR_WORK)/logs/asap7/tic/$(TOP)
PNR_REPORTS := $(PNR_WORK)/reports/asap7/tic/$(TOP)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_WORK) FLOW_VARIANT=$(TOP) SYNTH_TOP=$(TOP) NUM_CORES=$(PNR_JOBS)

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(PNR_LOGS)
	@echo "pnr: $(TOP), log in $(PNR_LOGS)/flow.log"
	@$(PNR_FLOW) finish > $(PNR_LOGS)/flow.log 2>&1 || { tail -n 30 $(PNR_LOGS)/flow.log; exit 1; }
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) RUN_LOG_NAME_STEM=pnr_corners > /dev/null 2>&1 \
	  || { grep -v STA-1111 $(PNR_LOGS)/pnr_corners.log | tail -n 30; exit 1; }
	@python3 syn/pnr_report.py $(PNR_REPORTS) $(PNR_LOGS)

# Gate-level check of the synthesized tic_top in Icarus, outside CI. The
# netlist comes from the layout's own synthesis of tic_top.

GLS_DIR := $(BUILD)/gls
GLS_NETLIST := $(PNR_WORK)/results/asap7/tic/tic_top/1_2_yosys.v
GLS_LOGS := $(PNR_WORK)/logs/asap7/tic/tic_top
CELL_MODELS_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_MODELS_DIR)/*RVT*.v) $(CELL_MODELS_DIR)/empty.v
GLS_SOURCES := syn/gls/tic_gls_tb.sv syn/gls/fakeram_32x46.v

gls:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "gls: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@test -f "$(CELL_MODELS_DIR)/empty.v" || { echo "gls: no ASAP7 cell models in $(CELL_MODELS_DIR)"; exit 1; }
	@mkdir -p $(GLS_DIR) $(GLS_LOGS)
	@echo "gls: synthesis of tic_top, log in $(GLS_LOGS)/gls_synth.log"
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(PNR_WORK) FLOW_VARIANT=tic_top SYNTH_TOP=tic_top NUM_CORES=$(PNR_JOBS) synth \
	  > $(GLS_LOGS)/gls_synth.log 2>&1 || { tail -n 30 $(GLS_LOGS)/gls_synth.log; exit 1; }
	@rm -f $(GLS_DIR)/tic_gls
	@iverilog -g2012 -s tic_gls_tb -o $(GLS_DIR)/tic_gls $(GLS_SOURCES) $(GLS_NETLIST) $(CELL_MODELS) \
	  > $(GLS_DIR)/iverilog.log 2>&1 || { cat $(GLS_DIR)/iverilog.log; exit 1; }
	@vvp -n $(GLS_DIR)/tic_gls > $(GLS_DIR)/vvp.log 2>&1 || { cat $(GLS_DIR)/vvp.log; exit 1; }
	@grep "^gls:" $(GLS_DIR)/vvp.log
	@grep -q "^gls: PASS" $(GLS_DIR)/vvp.log

# Algorithm study, outside CI. STUDY_OPTIONS passes options to the study,
# e.g. STUDY_OPTIONS="--arith both --jobs 3" compares the update arithmetics.

STUDY_OPTIONS ?=

study:
	python3 dv/study/run_study.py --out $(BUILD)/study $(STUDY_OPTIONS)

clean:
	rm -rf $(BUILD)
