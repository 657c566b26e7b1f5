# synthesis and timing of the large and small builds, asap7 slow corner
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_THREADS ?= $(JOBS)
SYNTH_SCRIPT ?= tools/synth.tcl
SYNTH_PNR_CELL_LIMIT := 40000

# one build: $(call synth_run,BUILD,PARAMETERS)
# The estimate note of the run is added to the summary because it counts the
# buffers that layout will add, which the slack of the reports leaves out.
synth_run = \
  mkdir -p $(SYNTH_DIR)/$(1); rm -f $(SYNTH_DIR)/$(1)/summary.txt; \
  echo "synth: $(1) build"; \
  status=0; \
  gatesyn $(SYNTH_SCRIPT) $(1) $(SYNTH_DIR)/$(1) $(SYNTH_THREADS) $(2) \
    > $(SYNTH_DIR)/$(1)/synth.log 2>&1 || status=$$?; \
  if [ -s $(SYNTH_DIR)/$(1)/summary.txt ]; then \
    grep -h '\[FLOW-04[02]\]' $(SYNTH_DIR)/$(1)/synth.log | sed 's/^Note: /estimate: /' \
      >> $(SYNTH_DIR)/$(1)/summary.txt || true; \
    cat $(SYNTH_DIR)/$(1)/summary.txt; \
  else \
    tail -20 $(SYNTH_DIR)/$(1)/synth.log; \
    [ $$status -ne 0 ] || status=2; \
  fi; \
  [ $$status -eq 0 ] || echo "synth: $(1) build FAILED (exit $$status, see $(SYNTH_DIR)/$(1))"

# both builds run even when the first fails
define SYNTH_RECIPE
@failed=0; \
$(call synth_run,large,$(LARGE_PARAMS)); [ $$status -eq 0 ] || failed=1; \
$(call synth_run,small,$(SMALL_PARAMS)); [ $$status -eq 0 ] || failed=1; \
cells=$$(awk '$$1 == "cells" {print $$2}' $(SYNTH_DIR)/small/summary.txt 2>/dev/null || true); \
if [ -z "$$cells" ]; then \
  echo "synth: small build has no cell count"; failed=1; \
elif [ $$cells -gt $(SYNTH_PNR_CELL_LIMIT) ]; then \
  echo "synth: the small build has $$cells cells, over the $(SYNTH_PNR_CELL_LIMIT) that the router takes whole, so make pnr lays it out unit by unit"; \
fi; \
if [ $$failed -eq 0 ]; then echo "synth: passed, both builds meet the clock"; else echo "synth: FAILED"; fi; \
exit $$failed
endef
