TESTS += test-bectl
test-bectl:
	@dv/bectl/run.sh $(BUILD)/bectl
