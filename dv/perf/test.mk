LONG_TESTS += perf

perf:
	@dv/perf/run.sh $(BUILD)/perf
