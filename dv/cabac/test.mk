TESTS += test-cabac
test-cabac:
	@dv/cabac/run.sh $(BUILD)/cabac

LONG_TESTS += formal-cabac
formal-cabac:
	@formal/cabac/run.sh $(BUILD)/cabac/formal
