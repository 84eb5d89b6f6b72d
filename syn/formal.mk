# Formal proofs with SymbiYosys

FORMAL_BUILD := $(BUILD)/formal
FORMAL_RUNS := fft:prove seq:prove egress:prove
FORMAL_TIMEOUT ?= 1800

.PHONY: formal

# Run every proof in parallel, then report each one
formal:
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
	    echo "PASS formal $$unit $$task: $$(grep -m1 -oE 'engine_0 \(.*\) returned PASS|DONE \(PASS.*' $$dir.log)," \
	      "$$(grep -m1 -oE 'Elapsed clock time \[H:MM:SS \(secs\)\]: [0-9:]+ \([0-9]+\)' $$dir.log \
	      | sed -e 's/.*: \([0-9:]*\) (\([0-9]*\))/wall clock \1 (\2 s)/' || echo 'wall clock not reported')"; \
	  else \
	    echo "FAIL formal $$unit $$task: status $$status, exit code $$rc, see $$dir.log"; \
	    grep -E 'failed assertion|ERROR|TIMEOUT' $$dir.log | head -5 || true; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
