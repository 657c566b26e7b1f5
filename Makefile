SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD_DIR ?= build
JOBS ?= $(shell nproc)

LARGE_PARAMS := NUM_HOSTS=8 NUM_CHANNELS=4 TRACKERS=192 LOG_RECORDS=8192 FILTER_SETS=1024 FILTER_WAYS=8
SMALL_PARAMS := NUM_HOSTS=2 NUM_CHANNELS=1 TRACKERS=64 LOG_RECORDS=2048 FILTER_SETS=256 FILTER_WAYS=4
FORMAL_PARAMS := NUM_HOSTS=2 NUM_CHANNELS=2 TRACKERS=4 LOG_RECORDS=512 FILTER_SETS=2 FILTER_WAYS=2
BUILDS := large small
# the small build without the filter, which lint checks as well
PLAIN_PARAMS := $(SMALL_PARAMS) COHERENT=0

TB_C_SOURCES := $(wildcard dv/model/*.c)
TEST_LIST := dv/tests/list.txt
OTHER_BUILD_LIST := dv/tests/other_build.txt
KNOWN_FAILURES := dv/tests/known_failures.txt
# unit benches: name, top module, file lists
UNIT_BENCHES := \
  hazard:tb_edg_hazard:rtl/edg.f,rtl/checkers.f,dv/unit/hazard/tb.f \
  arbiter:tb_edg_arbiter:rtl/edg.f,rtl/checkers.f,dv/unit/arbiter/tb.f \
  ingress:tb_edg_ingress:rtl/edg.f,rtl/checkers.f,dv/unit/ingress/tb.f \
  tracker:tb_edg_tracker:rtl/edg.f,rtl/checkers.f,dv/unit/tracker/tb.f \
  filter:tb_edg_filter:rtl/edg.f,rtl/checkers.f,dv/unit/filter/tb.f \
  response:tb_edg_response:rtl/edg.f,rtl/checkers.f,dv/unit/tracker/tb_response.f \
  tracker_ready:tb_edg_tracker_ready:rtl/edg.f,rtl/checkers.f,dv/unit/tracker/tb_ready.f \
  extent_table:tb_extent_table:rtl/edg.f,rtl/checkers.f,dv/unit/control/extent_table.f \
  qos:tb_qos:rtl/edg.f,rtl/checkers.f,dv/unit/control/qos.f \
  regs:tb_regs:rtl/edg.f,rtl/checkers.f,dv/unit/control/regs.f \
  logger:tb_edg_trace_logger:rtl/edg.f,rtl/checkers.f,dv/unit/logger/tb.f \
  replay:tb_edg_replay_sequencer:rtl/edg.f,rtl/checkers.f,dv/unit/replay/tb.f \
  trace_control:tb_edg_trace_control:rtl/edg.f,rtl/checkers.f,dv/unit/trace_control/tb.f \
  ram:tb_edg_ram:rtl/edg.f,dv/unit/ram/tb.f \
  ram_macros:tb_edg_ram:dv/unit/ram/tb_macros.f

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gates.mk


.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top test-other-build model mutants \
  coverage coverage-build coverage-runs formal synth pnr pnr-units pnr-gates clean

all: ci

# CI runs its checks side by side under one make of JOBS job slots, which the runners of the
# tests, proofs and mutants share through make's job server. The steps are listed longest first,
# so that the tag proof's host tasks and the coverage builds start at once, beside the rest.
CI_DIR := $(BUILD_DIR)/ci
CI_STEPS := formal coverage-testbench-large coverage-testbench-small test-top mutants coverage-runs \
  test-unit lint elab

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(CI_STEPS:%=ci-step-%) || status=1; \
	total=0; \
	for step in $(CI_STEPS); do \
	  if [ -s $(CI_DIR)/$$step.time ] && read -r result wall processor < $(CI_DIR)/$$step.time; then \
	    printf 'ci: %-26s %-7s %6d s, %6d s of processor time\n' $$step $$result $$wall $$processor; \
	    total=$$((total + processor)); \
	  else \
	    printf 'ci: %-26s not run\n' $$step; status=1; \
	  fi; \
	done; \
	echo "ci: $$(( $$(date +%s) - start )) s on $(JOBS) jobs, $$total s of processor time"; \
	exit $$status

# one step of CI with its wall and processor time
ci-step-%:
	@TIMEFORMAT="%0R %0U %0S"; status=0; \
	{ time $(MAKE) --no-print-directory $* 2>&1; } 2> $(CI_DIR)/$*.seconds || status=$$?; \
	read -r wall user system < $(CI_DIR)/$*.seconds; \
	result=passed; [ $$status -eq 0 ] || result=FAILED; \
	echo "$$result $$wall $$((user + system))" > $(CI_DIR)/$*.time; \
	exit $$status

ci-step-coverage-runs: ci-step-coverage-testbench-large ci-step-coverage-testbench-small

lint: lint-verilator lint-slang

# one pass per shipped build, so parameter-dependent widths are checked in both, and one of the
# small build without the filter
lint-verilator:
	@for build in large small plain; do \
	  params="$(LARGE_PARAMS)"; [ $$build = small ] && params="$(SMALL_PARAMS)"; \
	  [ $$build = plain ] && params="$(PLAIN_PARAMS)"; \
	  echo "lint: verilator, $$build build"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/edg.f --top-module edg_top \
	    $$(for p in $$params; do echo -G$$p; done); \
	done

# a default arm stays in every full case, so an x on the selector cannot infer a latch;
# width casts stay where they document an intended truncation or extension
SLANG_WARNINGS := -Wextra -Wconversion -Werror -Wno-case-redundant-default -Wno-useless-cast

lint-slang:
	@for build in large small plain; do \
	  params="$(LARGE_PARAMS)"; [ $$build = small ] && params="$(SMALL_PARAMS)"; \
	  [ $$build = plain ] && params="$(PLAIN_PARAMS)"; \
	  echo "lint: slang, $$build build"; \
	  slang --quiet $(SLANG_WARNINGS) -f rtl/edg.f -f rtl/checkers.f --top edg_top \
	    $$(for p in $$params; do echo -G$$p; done); \
	done

elab:
	@for build in large small; do \
	  params="$(LARGE_PARAMS)"; [ $$build = small ] && params="$(SMALL_PARAMS)"; \
	  echo "elab: $$build build"; \
	  $(ELAB_CHECK) $$(for p in $$params; do echo -G$$p; done); \
	done

test: test-unit test-top

test-unit:
	@mkdir -p $(BUILD_DIR)/unit $(SIM_CACHE_DIR)
	@fail=0; pass=0; \
	for entry in $(UNIT_BENCHES); do \
	  IFS=: read -r bench top lists <<< "$$entry"; \
	  if [ -n "$(UNIT)" ] && [ "$$bench" != "$(UNIT)" ]; then continue; fi; \
	  log=$(BUILD_DIR)/unit/$$bench.log; rm -f $$log; \
	  sources=$$(ls dv/unit/$${bench%_macros}/*.c 2>/dev/null || true); model=""; \
	  if [ -n "$$sources" ]; then \
	    library=$(BUILD_DIR)/unit/$$bench-model; model="$(call sim_model_load,$$library)"; \
	    $(call sim_model_build,$$library,$$sources) > $$log 2>&1 || { echo "unit $$bench: model not built (see $$log)"; fail=$$((fail+1)); continue; }; \
	  fi; \
	  lists=$$(sed 's/^/$(SIM_FILE_LIST_FLAG) /; s/,/ $(SIM_FILE_LIST_FLAG) /g' <<< "$$lists"); \
	  if $(call sim_run,$$lists,$$model,$$top,1,+SEED=1) >> $$log 2>&1; then \
	    echo "unit $$bench: PASSED"; pass=$$((pass+1)); \
	  else \
	    echo "unit $$bench: FAILED (see $$log)"; tail -20 $$log; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "unit benches: $$pass passed, $$fail failed"; \
	[ $$pass -gt 0 ] && [ $$fail -eq 0 ]

test-top: $(SIM_MODEL_LIB)
	@mkdir -p $(BUILD_DIR)/top $(SIM_CACHE_DIR)
	python3 dv/run_tests.py --list $(TEST_LIST) --known $(KNOWN_FAILURES) \
	  --error-line '$(SIM_ERROR_LINE)' --out $(BUILD_DIR)/top --jobs $(JOBS) --only '$(ONLY)' \
	  --template='$(SIM_TEST_TEMPLATE)' --param-format='$(SIM_PARAM_FORMAT)' \
	  --build large '$(LARGE_PARAMS)' --build small '$(SMALL_PARAMS)'

# the runs that CI leaves out, because the other build checks the same (see the test plan)
test-other-build: $(SIM_MODEL_LIB)
	@mkdir -p $(BUILD_DIR)/other-build $(SIM_CACHE_DIR)
	python3 dv/run_tests.py --list $(OTHER_BUILD_LIST) --known $(KNOWN_FAILURES) \
	  --error-line '$(SIM_ERROR_LINE)' --out $(BUILD_DIR)/other-build --jobs $(JOBS) --only '$(ONLY)' \
	  --template='$(SIM_TEST_TEMPLATE)' --param-format='$(SIM_PARAM_FORMAT)' \
	  --build large '$(LARGE_PARAMS)' --build small '$(SMALL_PARAMS)'

model:
	bash model/run_models.sh

# synthesis and timing of both builds, outside CI
synth:
	$(SYNTH_RECIPE)

# SymbiYosys proofs at the formal build's sizes
formal:
	python3 dv/formal/run_formal.py --out $(BUILD_DIR)/formal --jobs $(JOBS) --timeout 1800

# layout of the small build unit by unit, then the gate-level checks, outside CI
pnr: pnr-units pnr-gates

pnr-units:
	$(PNR_RECIPE)

pnr-gates:
	$(GATES_RECIPE)

mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --work $(BUILD_DIR)/mutants

clean:
	rm -rf $(BUILD_DIR)

# line and branch coverage of both builds, with the cover points of the test plan
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_BUILDS ?= $(BUILDS)
COVERAGE_THRESHOLD := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_LEAVE_OUT := dv/tests/outside_coverage.txt

# The two testbenches are verilated side by side and compiled from one pool of JOBS jobs. Slow
# code is compiled without optimization, because each build's table of coverage points is one
# function of tens of thousands of statements, which takes gcc many minutes at -O1.
COVERAGE_HALF_JOBS := $(shell echo $$(( ($(JOBS) + 1) / 2 )))
VERILATOR_COVERAGE_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --verilate-jobs $(COVERAGE_HALF_JOBS) --output-groups $(JOBS)
VERILATOR_COVERAGE_MAKE := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Verilator ends a run at its first $error by default. The limit is set above the testbench's own
# cap of 40 errors, so that a failed run reaches its finish report as in the simulator. A run then
# goes on past a failed assertion, and the runner fails every run that prints an error line.
VERILATOR_ERROR_LIMIT := 50
VERILATOR_ERROR_LINE := ^(\[[0-9]+\] )?%(Error|Fatal)

coverage-build:
	@mkdir -p $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory -j $(JOBS) $(addprefix coverage-testbench-,$(COVERAGE_BUILDS))

coverage-testbench-%:
	@params="$(LARGE_PARAMS)"; [ $* = small ] && params="$(SMALL_PARAMS)"; \
	[ $* = large ] || [ $* = small ] || { echo "coverage: no build named $*"; exit 1; }; \
	mkdir -p $(COVERAGE_DIR); log=$(COVERAGE_DIR)/$*.build.log; times=$(COVERAGE_DIR)/$*.build.seconds; rm -f $$times; \
	echo "coverage: building the $* testbench"; \
	TIMEFORMAT="%0R %0U %0S"; \
	{ time { verilator $(VERILATOR_COVERAGE_FLAGS) --top-module tb_edg -f dv/tb/tb.f -f rtl/checkers.f \
	    $(TB_C_SOURCES) -CFLAGS "-I$(CURDIR)/include" $$(for p in $$params; do echo -G$$p; done) \
	    -Mdir $(COVERAGE_DIR)/$* -o tb && \
	  $(MAKE) -C $(COVERAGE_DIR)/$* -f Vtb_edg.mk $(VERILATOR_COVERAGE_MAKE); } > $$log 2>&1; } 2> $$times \
	  || { tail -20 $$log; echo "coverage: the $* testbench did not build, see $$log"; exit 1; }; \
	read -r wall user system < $$times || true; \
	case "$${wall:-x}$${user:-x}$${system:-x}" in *[!0-9]*) echo "coverage: no build time in $$times"; exit 1;; esac; \
	echo "$$wall $$((user + system))" > $$times; \
	echo "coverage: $* testbench built in $$wall s, $$((user + system)) s of processor time"

# A failed run still leaves the report, and fails the target after it. The runs take both test
# lists, so that coverage is counted over every run whether CI runs it in the simulator or not,
# apart from the figure runs of COVERAGE_LEAVE_OUT, which add no point (see the test plan).
coverage: coverage-build
	@$(MAKE) --no-print-directory coverage-runs

coverage-runs:
	@rm -rf $(COVERAGE_DIR)/runs
	@mkdir -p $(COVERAGE_DIR)/runs
	@status=0; start=$$(date +%s); \
	python3 dv/run_tests.py --list $(TEST_LIST) --list $(OTHER_BUILD_LIST) --known $(KNOWN_FAILURES) \
	  --error-line '$(VERILATOR_ERROR_LINE)' --leave-out $(COVERAGE_LEAVE_OUT) --out $(COVERAGE_DIR)/runs \
	  --jobs $(JOBS) --only '$(ONLY)' \
	  --template='$(COVERAGE_DIR)/{build}/tb {plusargs} +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+error+limit+$(VERILATOR_ERROR_LIMIT) +verilator+coverage+file+$(COVERAGE_DIR)/runs/{name}.{build}.{seed}.dat' \
	  --param-format='' --build large '$(LARGE_PARAMS)' --build small '$(SMALL_PARAMS)' \
	  --select-builds '$(COVERAGE_BUILDS)' || status=1; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "coverage: the runs took $$seconds s on $(JOBS) jobs"; \
	for build in $(COVERAGE_BUILDS); do \
	  verilator_coverage --write $(COVERAGE_DIR)/$$build.dat $(COVERAGE_DIR)/runs/*.$$build.*.dat; \
	done; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_BUILDS:%=$(COVERAGE_DIR)/%.dat); \
	python3 dv/coverage_report.py $(COVERAGE_DIR)/merged.dat \
	  $(foreach build,$(COVERAGE_BUILDS),--build $(build) $(COVERAGE_DIR)/$(build).dat $(COVERAGE_DIR)/$(build).build.seconds) \
	  --run-seconds $$seconds --exclusions $(COVERAGE_EXCLUSIONS) --plan doc/test_plan.rst \
	  --runs $(COVERAGE_DIR)/runs --threshold $(COVERAGE_THRESHOLD) --out $(COVERAGE_DIR)/report.txt \
	  || status=1; \
	exit $$status
