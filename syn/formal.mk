# Formal proofs with SymbiYosys

FORMAL_BUILD := $(BUILD)/formal
FORMAL_RUNS := fft:prove seq:prove egress:prove_state egress:prove_entries_0_7 egress:prove_entries_8_15 \
  egress:prove_entries_16_23 egress:prove_entries_24_31
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 1800

.PHONY: formal

# Run the proofs FORMAL_JOBS at a time, then report each one
formal:
	@command -v sby >/dev/null || { echo "ERROR: sby is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@root=$$(pwd); \
	for run in $(FORMAL_RUNS); do \
	  unit=$${run%%:*}; task=$${run##*:}; dir=$$root/$(FORMAL_BUILD)/$${unit}_$${task}; \
	  rm -rf $$dir $$dir.log $$dir.rc; echo "$$unit $$task $$dir"; \
	done | xargs -P $(FORMAL_JOBS) -L 1 bash -c 'echo "sby: mgo_$$0.sby $$1 started"; rc=0; \
	  cd syn/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$2 mgo_$$0.sby $$1 >$$2.log 2>&1 || rc=$$?; \
	  echo $$rc >$$2.rc'
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  unit=$${run%%:*}; task=$${run##*:}; dir=$(FORMAL_BUILD)/$${unit}_$${task}; \
	  rc=$$(cat $$dir.rc 2>/dev/null || echo missing); \
	  status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || echo MISSING); \
	  if [[ $$rc == 0 && $$status == PASS ]]; then \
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

# Check that the egress proof fails on each deliberate test bug of syn/formal/faults.sh
.PHONY: formal-faults

formal-faults:
	@MGO_FORMAL_FAULT_BUILD=$(FORMAL_BUILD)/faults syn/formal/faults.sh
