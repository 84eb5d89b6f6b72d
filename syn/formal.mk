# Formal proofs with SymbiYosys

FORMAL_BUILD := $(BUILD)/formal
FORMAL_RUNS := fft:prove seq:prove egress:prove
FORMAL_TIMEOUT ?= 1800
FORMAL_PKG := $(FORMAL_BUILD)/pkg/mgo_pkg.sv

.PHONY: formal formal-pkg

# Shrink the egress tone FIFO to 8 entries for the unbounded egress proof
formal-pkg:
	@mkdir -p $(dir $(FORMAL_PKG))
	@sed -e 's/localparam int EgressToneDepth = 32;/localparam int EgressToneDepth = 8;/' \
	  rtl/mgo_pkg.sv >$(FORMAL_PKG)
	@if [[ $$(diff rtl/mgo_pkg.sv $(FORMAL_PKG) | grep -c '^>') -ne 1 ]]; then \
	  echo "ERROR: reduced package for the egress proof does not differ in exactly one line"; exit 1; fi

# Run every proof in parallel, then report each one
formal: formal-pkg
	@command -v sby >/dev/null || { echo "ERROR: sby is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@root=$$(pwd); pids=(); \
	for run in $(FORMAL_RUNS); do \
	  unit=$${run%%:*}; task=$${run##*:}; dir=$$root/$(FORMAL_BUILD)/$${unit}_$${task}; \
	  echo "sby: mgo_$$unit.sby $$task started"; \
	  ( cd syn/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$dir mgo_$$unit.sby $$task \
	    >$$dir.log 2>&1 ) & pids+=($$!); \
	done; \
	failed=0; index=0; \
	for run in $(FORMAL_RUNS); do \
	  unit=$${run%%:*}; task=$${run##*:}; dir=$(FORMAL_BUILD)/$${unit}_$${task}; \
	  rc=0; wait $${pids[$$index]} || rc=$$?; index=$$((index + 1)); \
	  status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || echo MISSING); \
	  if [[ $$rc -eq 0 && $$status == PASS ]]; then \
	    echo "PASS formal $$unit $$task: $$(grep -m1 -oE 'engine_0 \(.*\) returned PASS|DONE \(PASS.*' $$dir.log)"; \
	  else \
	    echo "FAIL formal $$unit $$task: status $$status, exit code $$rc, see $$dir.log"; \
	    grep -E 'failed assertion|ERROR|TIMEOUT' $$dir.log | head -5 || true; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
