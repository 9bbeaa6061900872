# Coverage and proofs, outside make test
.PHONY: coverage formal

# Line, branch and cover point coverage of a set of unit and top-level tests
coverage:
	@MAKE="$(MAKE)" JOBS=$(JOBS) dv/cov/run.sh $(BUILD)/coverage

# Every SymbiYosys proof of formal/proofs.tsv, and the same properties in Verilator
formal:
	@JOBS=$(JOBS) formal/run.sh $(BUILD)/formal
