TESTS += test-model
test-model:
	@dv/model/run.sh $(BUILD)/model
