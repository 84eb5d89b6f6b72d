# Layout with the stock OpenROAD flow

PNR_DESIGN ?= mgo_rx_core
PNR_STAGE ?= finish
PNR_CORES ?= $(shell nproc)
PNR_DIR ?= $(abspath $(BUILD))/pnr/$(PNR_DESIGN)
PNR_FLOW_ARGS ?=
PNR_STAGES := synth floorplan place cts route finish
PNR_HOLD_MARGIN := $(shell awk '$$1 == "MGO_HOLD_CHECK_MARGIN" { print $$3 }' syn/flow/config.mk)

.PHONY: pnr pnr-report

# Run the flow up to the stop stage, then tabulate its reports
pnr:
	@if [[ -z "$${FLOW_HOME:-}" || ! -f "$${FLOW_HOME}/Makefile" ]]; then \
	  echo "ERROR: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; fi
	@if [[ " $(PNR_STAGES) " != *" $(PNR_STAGE) "* ]]; then \
	  echo "ERROR: PNR_STAGE must be one of: $(PNR_STAGES)"; exit 1; fi
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_DESIGN) to $(PNR_STAGE) on $(PNR_CORES) cores in $(PNR_DIR), started $$(date +%H:%M)"
	@start=$$(date +%s); \
	$(MAKE) -f $${FLOW_HOME}/Makefile DESIGN_CONFIG=$(abspath syn/flow/config.mk) \
	  PNR_DESIGN=$(PNR_DESIGN) MGO_KEEP_UNITS=1 WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) TMPDIR=/tmp \
	  $(PNR_FLOW_ARGS) $(PNR_STAGE) >$(PNR_DIR)/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/flow.log; echo "ERROR: flow failed, see $(PNR_DIR)/flow.log"; exit 1; }; \
	echo "pnr: flow done in $$(( ($$(date +%s) - start) / 60 )) min"
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 syn/pnr_table.py $(PNR_DIR) $(PNR_DESIGN) $(PNR_STAGE) $(PNR_HOLD_MARGIN)
