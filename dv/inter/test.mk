TESTS += test-inter
test-inter:
	@dv/inter/run.sh $(BUILD)/inter
