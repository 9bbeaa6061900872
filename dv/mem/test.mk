TESTS += test-mem
.PHONY: test-mem
test-mem:
	@JOBS=$(JOBS) dv/mem/run.sh $(BUILD)/mem

LONG_TESTS += test-mem-long
.PHONY: test-mem-long
test-mem-long:
	@JOBS=$(JOBS) SEEDS="1 2 3 4 5 6 7 8 9 10" dv/mem/run.sh $(BUILD)/mem
