TESTS += test-recon test-top

test-recon:
	@dv/model/recon/run.sh $(BUILD)/recon

test-top:
	@dv/top/run.sh $(BUILD)/top

LONG_TESTS += test-top-long

test-top-long:
	@dv/top/run.sh --long $(BUILD)/top/long
