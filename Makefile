# Niteroi-VDEC build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
SEED ?= 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Shipped builds: the top and every unit with its own file list
TOP_F := rtl/ntv_top.f
UNITS := host mem nal cabac mbsyn dpb bectl mvp refc inter itq intra dbf

VERILATOR_LINT_FLAGS := --lint-only -Wall
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -j $(JOBS) \
	--x-initial unique --x-assign unique -CFLAGS -O1

# Unit and top-level tests add themselves here
TESTS :=
LONG_TESTS :=

.PHONY: all lint test mutants long clean help
all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on every shipped build"
	@echo "make test     unit and top-level tests"
	@echo "make elab     Yosys elaboration check of the whole design"
	@echo "make long     long cases, proofs and the unit elaboration checks"
	@echo "make mutants  planted-fault runs from dv/mutants/mutants.tsv"
	@echo "make synth-<unit>, make synth  ASAP7 synthesis and floorplan timing (outside CI)"
	@echo "make synth-units, make synth-report  every unit in turn, and their table"
	@echo "make synth-top-report, make synth-parts-report  tables of the last make synth"
	@echo "make macros   memory macros per unit, from elaboration only"
	@echo "make ci       lint, then test, elab and mutants side by side"

# Lint every shipped build with both tools
lint:
	@set -e; \
	echo "lint: verilator ntv_top"; \
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(TOP_F) -f rtl/ntv_check.f --top-module ntv_top; \
	echo "lint: slang ntv_top"; \
	$(SLANG) -f $(TOP_F) -f rtl/ntv_check.f --top ntv_top -Werror -q; \
	echo "lint: passed"

include $(sort $(wildcard dv/*/test.mk))
include syn/synth.mk
include syn/elab.mk

# Start the longest tests first, so that none of them is left to run alone at the end
TEST_FIRST := test-top test-damage test-mbsyn test-recon
test: $(foreach first,$(TEST_FIRST),$(filter $(first),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))
	@echo "test: all tests finished"

# One seed per case in make test; make long runs ten
test-host test-mem: export SEEDS ?= 1

long: $(LONG_TESTS)

mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) scripts/run_mutants.sh

clean:
	rm -rf $(BUILD)

# Compiler cache for Verilator builds, shared with the mutant copies
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
endif

# The README's test command: everything CI runs on each landing
.PHONY: ci
ci:
	@BUILD=$(BUILD) MAKE="$(MAKE)" scripts/run_ci.sh
