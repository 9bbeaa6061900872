TESTS += test-host
.PHONY: test-host
test-host:
	@JOBS=$(JOBS) dv/host/run.sh $(BUILD)/host

LONG_TESTS += test-host-long
.PHONY: test-host-long
test-host-long:
	@JOBS=$(JOBS) SEEDS="1 2 3 4 5 6 7 8 9 10" dv/host/run.sh $(BUILD)/host
