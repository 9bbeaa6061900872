TESTS += test-itq
test-itq:
	@dv/itq/run.sh $(BUILD)/itq
