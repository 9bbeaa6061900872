# Niteroi-VDEC build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
SEED ?= 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Log wall and processor time of every recipe line when CI_TIMES names a file. Make splits
# SHELL at spaces, so the format has none.
ifdef CI_TIMES
SHELL = /usr/bin/time -a -o $(CI_TIMES) -f $(notdir $(CURDIR))/$@,%e,%U,%S /bin/bash
endif

# Shipped builds: the top and every unit with its own file list
TOP_F := rtl/ntv_top.f
UNITS := host mem nal cabac mbsyn dpb bectl mvp refc inter itq intra dbf

VERILATOR_LINT_FLAGS := --lint-only -Wall
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal \
	--x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O1

# Verilator compiles the top testbench in one C++ group per job, so more jobs shorten its build
TB_TOP_JOBS ?= $(JOBS)

# Unit and top-level tests add themselves here
TESTS :=
LONG_TESTS :=

.PHONY: all lint test mutants long clean help
all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on every shipped build"
	@echo "make test     unit and top-level tests"
	@echo "make elab     Yosys elaboration check of every unit and of the top wiring"
	@echo "make long     long cases, proofs and the whole-design loop check"
	@echo "make mutants  the CI sample of the planted faults in dv/mutants/mutants.tsv"
	@echo "make mutants-all  every planted fault (part of make long)"
	@echo "make synth-<unit>, make synth  ASAP7 synthesis and floorplan timing (outside CI)"
	@echo "make synth-units, make synth-report  every unit in turn, and their table"
	@echo "make synth-top-report, make synth-parts-report  tables of the last make synth"
	@echo "make pnr, make pnr-<unit>      layout of every unit through detailed routing (outside CI)"
	@echo "make macros   memory macros per unit, from elaboration only"
	@echo "make ci       lint, then test, elab, mutants and formal side by side"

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
include syn/pnr.mk
include syn/elab.mk

# Shared builds: one reference model and one ntv_top testbench for every test that uses them
SHARED := $(BUILD)/shared
MODEL_CXX = $(if $(OBJCACHE),$(OBJCACHE) )g++
MODEL_FLAGS := -std=c++17 -O2 -Idv/model -MMD -MP \
	-DNTV_CABAC_INIT_FILE="\"$(CURDIR)/dv/model/tables/cabac_init.txt\""
MODEL_LIBRARY := $(filter-out %_test.cpp,$(shell grep -L "^int main" dv/model/*.cpp)) \
	dv/model/recon/recon.cpp dv/model/recon/ntv_recon_dpi.cpp
MODEL_OBJECTS := $(patsubst dv/%.cpp,$(SHARED)/model/%.o,$(MODEL_LIBRARY))
export NTV_MODEL := $(abspath $(SHARED)/model/ntv_model)
export NTV_RECON_PLAY := $(abspath $(SHARED)/model/recon_play)
export NTV_TB_TOP := $(abspath $(SHARED)/tb_top/tb_top)

$(SHARED)/model/%.o: dv/%.cpp
	@mkdir -p $(dir $@)
	@$(MODEL_CXX) $(MODEL_FLAGS) -c $< -o $@

$(NTV_MODEL): $(MODEL_OBJECTS) $(SHARED)/model/model/ntv_model.o
	@echo "model: linking the reference model"
	@g++ -o $@ $^

$(NTV_RECON_PLAY): $(SHARED)/model/model/recon/recon.o $(SHARED)/model/model/recon/ntv_recon_dpi.o \
	$(SHARED)/model/model/recon/recon_test.o $(SHARED)/model/model/records.o
	@echo "model: linking the reconstruction player"
	@g++ -o $@ $^

-include $(wildcard $(SHARED)/model/model/*.d $(SHARED)/model/model/recon/*.d)

.PHONY: model tb-top
model: $(NTV_MODEL) $(NTV_RECON_PLAY)

# Verilator skips the compile when nothing changed, so the testbench is always remade
tb-top:
	@mkdir -p $(SHARED)/tb_top
	@echo "tb-top: building ntv_top_tb in $(SHARED)/tb_top"
	@if ! $(VERILATOR) $(VERILATOR_SIM_FLAGS) -j $(TB_TOP_JOBS) +incdir+dv/common \
		-f $(TOP_F) -f rtl/ntv_check.f dv/common/ntv_axil_master_bfm.sv \
		dv/common/ntv_axi_mem_bfm.sv dv/top/ntv_tb_bus_check.sv dv/top/ntv_top_tb.sv \
		--top-module ntv_top_tb --Mdir $(SHARED)/tb_top -o tb_top >$(SHARED)/tb_top.log 2>&1; then \
		grep -E "%Error" $(SHARED)/tb_top.log | head -n 20; \
		echo "tb-top: build failed"; \
		exit 1; \
	fi

test-top test-damage test-damage-20 damage damage-bus test-top-all test-top-long: tb-top model
test-recon test-dpb test-mbsyn test-mbsyn-long: model

# Start the longest tests first, so that none of them is left to run alone at the end
TEST_FIRST := test-top test-damage test-mbsyn test-recon
test: $(foreach first,$(TEST_FIRST),$(filter $(first),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))
	@echo "test: all tests finished"

# One seed per case in make test; make long runs ten
test-host test-mem: export SEEDS ?= 1

long: $(LONG_TESTS)

clean:
	rm -rf $(BUILD)

# Compiler cache for Verilator builds, shared with the mutant copies. It lives in the build
# folder, so a new folder starts cold as CI does, and the mutant copies inherit it.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export NTV_CCACHE ?= $(abspath $(BUILD))/ccache
export CCACHE_DIR := $(NTV_CCACHE)
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
endif

# The README's test command: everything CI runs on each landing
.PHONY: ci
ci:
	@BUILD=$(BUILD) MAKE="$(MAKE)" scripts/run_ci.sh
