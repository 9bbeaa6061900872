TESTS += test-dbf
test-dbf:
	@dv/dbf/run.sh $(BUILD)/dbf
