# layout and equivalence of the small build, unit by unit
include syn/pnr/units.mk

PNR_OUT ?= $(BUILD_DIR)/pnr
PNR_THREADS ?= 2
# units laid out at one time, each with PNR_THREADS threads
PNR_PARALLEL ?= 4
# one unit or a list, all by default
PNR_UNIT ?= $(PNR_UNITS)

# every unit runs, and the budget check and the report fail the target afterwards
define PNR_RECIPE
@$(if $(filter-out $(PNR_UNITS),$(PNR_UNIT)),echo "pnr: no unit $(filter-out $(PNR_UNITS),$(PNR_UNIT))"; exit 1)
@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
@for tool in gatesyn laypnr eqcheck yosys; do \
  command -v $$tool > /dev/null || { echo "pnr: $$tool is missing"; exit 1; }; \
done
@$(MAKE) --no-print-directory -j $(PNR_PARALLEL) $(addprefix pnr-unit-,$(PNR_UNIT))
@status=0; \
bash tools/pnr_budgets.sh --check $(PNR_OUT) $(PNR_THREADS) $(PNR_UNIT) || status=1; \
python3 syn/pnr/report.py $(PNR_OUT) $(PNR_UNIT) || status=1; \
exit $$status
endef

# port budgets of the units from the RTL, into syn/pnr/budgets.tcl
PNR_BUDGETS_OUT ?= $(BUILD_DIR)/pnr-budgets

.PHONY: pnr-budgets
pnr-budgets:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr-budgets: FLOW_HOME is not set"; exit 1; }
	bash tools/pnr_budgets.sh $(PNR_BUDGETS_OUT) $(PNR_THREADS)

# one unit; a failed step is left to the report
pnr-unit-%:
	@echo "pnr: $* started"
	@bash tools/pnr_unit.sh $* $(PNR_TOP.$*) $(PNR_OUT)/$* $(PNR_THREADS) $(PNR_PARAMETERS.$*) || true
	@echo "pnr: $* ended"
