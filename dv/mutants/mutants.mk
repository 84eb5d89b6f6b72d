# Mutant run

.PHONY: mutants

mutants:
	+@MGO_MUTANT_BUILD=$(BUILD)/mutants dv/mutants/run.sh
