TESTS += test-nal
test-nal:
	@dv/nal/run.sh $(BUILD)/nal
