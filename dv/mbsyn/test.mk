TESTS += test-mbsyn
.PHONY: test-mbsyn
test-mbsyn:
	@JOBS=$(JOBS) dv/mbsyn/run.sh $(BUILD)/mbsyn

LONG_TESTS += formal-mbsyn
.PHONY: formal-mbsyn
formal-mbsyn:
	@dv/mbsyn/formal/run.sh $(BUILD)/mbsyn

LONG_TESTS += perf-mbsyn
.PHONY: perf-mbsyn
perf-mbsyn:
	@JOBS=$(JOBS) dv/mbsyn/perf.sh $(BUILD)/mbsyn_perf
