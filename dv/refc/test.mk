TESTS += test-refc
test-refc:
	@dv/refc/run.sh $(BUILD)/refc
