TESTS += test-dpb
test-dpb:
	@dv/dpb/run.sh $(BUILD)/dpb
