# layout and equivalence of the small build, unit by unit
include syn/pnr/units.mk

PNR_OUT ?= $(BUILD_DIR)/pnr
PNR_THREADS ?= 3
# one unit or a list, all by default
PNR_UNIT ?= $(PNR_UNITS)

# every unit runs, and the report fails the target afterwards
define PNR_RECIPE
@$(if $(filter-out $(PNR_UNITS),$(PNR_UNIT)),echo "pnr: no unit $(filter-out $(PNR_UNITS),$(PNR_UNIT))"; exit 1)
@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
@for tool in gatesyn laypnr eqcheck yosys; do \
  command -v $$tool > /dev/null || { echo "pnr: $$tool is missing"; exit 1; }; \
done
@$(foreach unit,$(PNR_UNIT),echo "pnr: $(unit)"; \
  bash tools/pnr_unit.sh $(unit) $(PNR_TOP.$(unit)) $(PNR_OUT)/$(unit) $(PNR_THREADS) \
    $(PNR_PARAMETERS.$(unit)) || true;)
python3 syn/pnr/report.py $(PNR_OUT) $(PNR_UNIT)
endef
