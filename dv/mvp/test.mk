TESTS += test-mvp
test-mvp:
	@dv/mvp/run.sh $(BUILD)/mvp
