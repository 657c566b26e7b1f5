# gate-level checks of the synthesized small build
GATES_DIR ?= $(BUILD_DIR)/gates
GATES_NETLIST = $(GATES_DIR)/small/netlist.v
GATES_TIMEOUT ?= 7200
# tests of the list run on the netlist, each on GATES_THREADS threads
GATES_TESTS ?= smoke_all_ops coherent_smoke
GATES_JOBS ?= 2
GATES_THREADS ?= 1
GATES_BUILD_THREADS = $(shell echo $$(( $(GATES_THREADS) - 1 )))
gates_empty :=
gates_space := $(gates_empty) $(gates_empty)
GATES_ONLY = ^($(subst $(gates_space),|,$(strip $(GATES_TESTS))))$$

# ASAP7 cell models, their specify blocks off
GATES_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_MODELS = $(sort $(wildcard $(GATES_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GATES_CELL_DIR)/empty.v
GATES_SIM = poppy sim -nospecify --timescale 1ps/1ps --threads $(GATES_THREADS) --build-threads $(GATES_BUILD_THREADS) \
  $(GATES_NETLIST) $(GATES_CELL_MODELS)

# The tests take the testbench list without the RTL, which the netlist replaces. The runner
# fills {seed}, {params} and {plusargs} as for the RTL runs.
GATES_SMOKE_TEMPLATE = $(GATES_SIM) -f dv/gate/smoke.f -f $(GATES_DIR)/tb.f $(call sim_model_load,$(SIM_MODEL)) --top tb_edg --seed {seed} {params} {plusargs}
GATES_RESET_COMMAND = $(GATES_SIM) -f dv/gate/reset.f --top tb_gate_reset --seed 1 $(foreach parameter,$(SMALL_PARAMS),-G$(parameter))

# the netlist goes to its own folder, apart from the one of make synth
pnr-gates: SYNTH_DIR = $(GATES_DIR)
pnr-gates: $(SIM_MODEL_LIB)

define GATES_RECIPE
@if [ -z "$${FLOW_HOME:-}" ] || [ ! -d "$(GATES_CELL_DIR)" ]; then \
  echo "pnr-gates: the ASAP7 cell models are not found (FLOW_HOME)"; exit 1; \
fi; \
rm -rf $(GATES_DIR); mkdir -p $(GATES_DIR); \
start=$$(date +%s); passed=0; failed=0; \
step=$$(date +%s); \
$(call synth_run,small,$(SMALL_PARAMS)); \
echo "pnr-gates: synthesis took $$(( $$(date +%s) - step )) s"; \
if [ ! -s $(GATES_NETLIST) ] || ! grep -q '^module edg_top' $(GATES_NETLIST); then \
  echo "pnr-gates: no netlist of the small build in $(GATES_DIR)/small, FAILED"; exit 1; \
fi; \
if [ $$status -ne 0 ]; then \
  echo "pnr-gates: synthesis FAILED (exit $$status), the netlist it wrote is simulated all the same"; \
  failed=$$((failed + 1)); \
fi; \
if ! grep -qx -- '-f rtl/edg.f' dv/tb/tb.f; then \
  echo "pnr-gates: dv/tb/tb.f no longer names rtl/edg.f, so the RTL cannot be left out, FAILED"; exit 1; \
fi; \
grep -vx -- '-f rtl/edg.f' dv/tb/tb.f > $(GATES_DIR)/tb.f; \
step=$$(date +%s); \
python3 dv/run_tests.py --list $(TEST_LIST) --known $(KNOWN_FAILURES) \
  --error-line '$(SIM_ERROR_LINE)' --out $(GATES_DIR)/smoke --jobs $(GATES_JOBS) --timeout $(GATES_TIMEOUT) \
  --only '$(GATES_ONLY)' \
  --template='$(GATES_SMOKE_TEMPLATE)' --param-format='$(SIM_PARAM_FORMAT)' \
  --build small '$(SMALL_PARAMS)' --select-builds small > $(GATES_DIR)/smoke.txt 2>&1 \
  && smoke_status=0 || smoke_status=$$?; \
cat $(GATES_DIR)/smoke.txt; \
for test in $(GATES_TESTS); do \
  if grep -q "^PASSED  $$test (small" $(GATES_DIR)/smoke.txt; then \
    echo "pnr-gates: $$test on the netlist PASSED"; passed=$$((passed + 1)); \
  else \
    echo "pnr-gates: $$test on the netlist FAILED (exit $$smoke_status, see $(GATES_DIR)/smoke)"; failed=$$((failed + 1)); \
  fi; \
done; \
if [ $$smoke_status -ne 0 ] || ! grep -qx "$(words $(GATES_TESTS)) passed, 0 failed" $(GATES_DIR)/smoke.txt; then \
  echo "pnr-gates: the runner did not pass all of $(GATES_TESTS) (exit $$smoke_status), FAILED"; failed=$$((failed + 1)); \
fi; \
echo "pnr-gates: tests on the netlist took $$(( $$(date +%s) - step )) s"; \
step=$$(date +%s); \
$(GATES_RESET_COMMAND) > $(GATES_DIR)/reset.log 2>&1 && reset_status=0 || reset_status=$$?; \
if [ $$reset_status -eq 0 ] && grep -q '^tb_gate_reset: PASSED' $(GATES_DIR)/reset.log; then \
  grep '^tb_gate_reset: PASSED' $(GATES_DIR)/reset.log; \
  echo "pnr-gates: reset from unknown state PASSED in $$(( $$(date +%s) - step )) s"; passed=$$((passed + 1)); \
else \
  tail -20 $(GATES_DIR)/reset.log; \
  echo "pnr-gates: reset from unknown state FAILED (exit $$reset_status, see $(GATES_DIR)/reset.log)"; failed=$$((failed + 1)); \
fi; \
echo "pnr-gates: $$passed passed, $$failed failed in $$(( $$(date +%s) - start )) s"; \
[ $$failed -eq 0 ] && [ $$passed -eq $(words $(GATES_TESTS) reset) ]
endef
