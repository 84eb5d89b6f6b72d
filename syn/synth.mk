# Synthesis and timing for IHP SG13G2

SYNTH_TOP ?= mgo_ofdmrx
SYNTH_PERIOD_PS ?= 12500
SYNTH_DIR := $(BUILD)/synth/$(SYNTH_TOP)
STA_PATHS_PER_UNIT ?= 3
SYNTH_ENV := SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_PERIOD_PS=$(SYNTH_PERIOD_PS) \
  STA_PATHS_PER_UNIT=$(STA_PATHS_PER_UNIT) TMPDIR=/tmp
LISTEN_DOMAINS := dv/unit/listen_power/domains.txt

.PHONY: synth synth-netlist synth-sta listen-domains

synth: synth-sta

# Record the RTL digest before reading the RTL, so that a later edit is seen as a difference
synth-netlist:
	@$(call require_lists,$(DESIGN_LIST))
	@if [[ -z "$${PDK_ROOT:-}" || ! -d "$${PDK_ROOT}/ihp-sg13g2" ]]; then \
	  echo "ERROR: PDK_ROOT does not point at the IHP SG13G2 PDK"; exit 1; fi
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@python3 syn/flop_domains.py --digest >$(SYNTH_DIR)/rtl.sha256
	@echo "yosys synth: $(SYNTH_TOP) at $(SYNTH_PERIOD_PS) ps, slow corner, started $$(date +%H:%M)"
	@start=$$(date +%s); \
	$(SYNTH_ENV) yosys -q -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl \
	  || { echo "ERROR: synthesis of $(SYNTH_TOP) failed, see $(SYNTH_DIR)/yosys.log"; exit 1; }; \
	echo "yosys synth: done in $$(( ($$(date +%s) - start) / 60 )) min"
	@cat $(SYNTH_DIR)/units.txt

synth-sta: synth-netlist
	@echo "sta: $(SYNTH_TOP) with syn/mgo.sdc, started $$(date +%H:%M)"
	@start=$$(date +%s); \
	$(SYNTH_ENV) sta -no_init -no_splash -exit syn/sta.tcl >$(SYNTH_DIR)/sta.log 2>&1 \
	  || { echo "ERROR: timing of $(SYNTH_TOP) failed, see $(SYNTH_DIR)/sta.log"; exit 1; }; \
	echo "sta: done in $$(( ($$(date +%s) - start) / 60 )) min"
	@if grep -q -E '^(Error|Warning)' $(SYNTH_DIR)/sta.log; then \
	  grep -E '^(Error|Warning)' $(SYNTH_DIR)/sta.log | head -20; \
	  echo "ERROR: sta reported problems, see $(SYNTH_DIR)/sta.log"; exit 1; fi
	@if [[ -s $(SYNTH_DIR)/check_setup.txt ]]; then \
	  head -20 $(SYNTH_DIR)/check_setup.txt; \
	  echo "ERROR: unconstrained or unclocked timing points, see $(SYNTH_DIR)/check_setup.txt"; exit 1; fi
	@cat $(SYNTH_DIR)/units_timing.txt $(SYNTH_DIR)/timing_summary.txt
	@python3 syn/synth_table.py $(SYNTH_DIR) $(SYNTH_TOP) $(SYNTH_PERIOD_PS)
	@awk '/^worst setup slack/ { if ($$4 < 0) { print "FAIL synth: setup slack " $$4 " ns at " \
	  "$(SYNTH_PERIOD_PS) ps"; exit 1 } else { print "PASS synth: setup met at $(SYNTH_PERIOD_PS) ps" } }' \
	  $(SYNTH_DIR)/timing_summary.txt

# Count flop bits per clock gate in the netlist of make synth for the listen-power test.
# It reads the existing quad netlist, so run make synth first.
listen-domains:
	@python3 syn/flop_domains.py $(BUILD)/synth/mgo_ofdmrx --out $(LISTEN_DOMAINS)
