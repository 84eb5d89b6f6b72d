# Performance sweep of the top-level harness, outside CI

.PHONY: perf

perf:
	@MGO_TEST_BUILD=$${MGO_TEST_BUILD:-$(BUILD)/perf} python3 dv/perf.py
