TESTS += test-intra
test-intra:
	@dv/intra/run.sh $(BUILD)/intra
