# Synthesis and floorplan timing on ASAP7 through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
SYN_WORK ?= $(abspath $(BUILD))/syn
SYN_CORES ?= $(JOBS)
SYN_MOCK ?= 0
SYN_UNITS := $(UNITS)

# Extra sources a unit needs beyond the shared lists and its own
SYN_EXTRA_dbf := rtl/itq/ntv_itq_pkg.sv

# Yosys infers the reference location table of ntv_refc as a memory, but it is read without
# a clock in the address stage and must stay flops. The flow's memory guard is raised for it.
SYN_MEMORY_BITS_refc := 8192
SYN_MEMORY_BITS_top := $(SYN_MEMORY_BITS_refc)

syn_sources = rtl/ntv_pkg.f rtl/ntv_if.f rtl/ntv_lib.f rtl/$(1)/ntv_$(1).f $(SYN_EXTRA_$(1))

syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	SYNTH_MEMORY_MAX_BITS=$(or $(SYN_MEMORY_BITS_$(patsubst ntv_%,%,$(1))),4096) \
	NTV_ROOT=$(CURDIR) \
	WORK_HOME=$(SYN_WORK)/$(1) \
	DESIGN_NAME=$(1) \
	NTV_SOURCES="$(2)" \
	NUM_CORES=$(SYN_CORES) \
	SYNTH_MOCK_LARGE_MEMORIES=$(SYN_MOCK) \
	$(3)

# With SYN_QUICK=1 the floorplan stage stops before macro placement, which changes neither
# the netlist nor the timing before placement but takes most of the stage on a large unit
SYN_QUICK ?= 0
syn_stage = $(if $(filter 1,$(SYN_QUICK)),2_1_floorplan,2_floorplan)
syn_target = $(if $(filter 1,$(SYN_QUICK)),$(SYN_WORK)/$(1)/results/asap7/$(1)/base/2_1_floorplan.odb,floorplan)

syn_run = \
	test -d $(FLOW_HOME) || { echo "synth: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }; \
	mkdir -p $(SYN_WORK)/$(1); \
	echo "synth: $(1) synthesis and floorplan in $(SYN_WORK)/$(1)"; \
	cd $(SYN_WORK)/$(1) && $(call syn_flow,$(1),$(2),$(3)) $(call syn_target,$(1)); \
	echo "synth: $(1) timing report"; \
	cd $(SYN_WORK)/$(1) && NTV_TIMING_STAGE=$(syn_stage) $(call syn_flow,$(1),$(2),$(3)) run \
		RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=ntv_timing; \
	echo "synth: $(1) summary"; \
	$(CURDIR)/syn/summary.sh $(SYN_WORK)/$(1) $(1)

.PHONY: synth synth-units synth-report synth-unit $(addprefix synth-,$(SYN_UNITS))

# The whole design is elaborated once by the flow, split into one design per unit and the
# top-level wiring, and the parts are synthesized side by side with the same config and SDC.
# Their netlists are joined into one ntv_top netlist for the floorplan stage. A single Yosys
# run of the whole design spent more than 40 minutes in its first check pass.
SYN_TOP := $(SYN_WORK)/ntv_top
SYN_PARTS := $(SYN_WORK)/ntv_top_parts
# The parts run side by side as long as their measured peaks fit SYN_MEMORY_MB, and while
# the machine keeps SYN_FREE_MB available for its other jobs. SYN_JOBS caps the count only
# when it is set. Peaks measured by a run are kept in the parts folder and used by the next.
SYN_MEMORY_MB ?= 10000
SYN_FREE_MB ?= 2048
SYN_JOBS ?= 0
SYN_TOP_ARGS := SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=20000
syn_top_results := $(SYN_TOP)/results/asap7/ntv_top/base
syn_part_results = $(SYN_PARTS)/$(1)/results/asap7/$(1)/base
syn_parts := $(addprefix ntv_,$(SYN_UNITS)) ntv_top
syn_part_netlists := $(foreach part,$(syn_parts),$(call syn_part_results,$(part))/1_2_yosys.v)
syn_part_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	SYNTH_MEMORY_MAX_BITS=$(SYN_MEMORY_BITS_top) \
	NTV_ROOT=$(CURDIR) \
	NTV_SOURCES=rtl/ntv_top.f \
	NUM_CORES=1 \
	SYNTH_MOCK_LARGE_MEMORIES=$(SYN_MOCK) \
	SYNTH_SCRIPT=$(CURDIR)/syn/synth_part.tcl \
	$(SYN_TOP_ARGS)
syn_floorplan_steps := do-1_synth $(if $(filter 1,$(SYN_QUICK)),do-2_1_floorplan,do-floorplan)

# The OpenROAD steps of the whole design run under an address space limit, so that a design
# too large for the machine stops with an error and not by the kernel's out-of-memory killer
SYN_TOP_MEMORY_MB ?= 10000
syn_top_limit = ulimit -v $$(( $(SYN_TOP_MEMORY_MB) * 1024 ))

synth:
	@set -eo pipefail; \
	test -d $(FLOW_HOME) || { echo "synth: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }; \
	mkdir -p $(SYN_TOP) $(SYN_PARTS); \
	$(MAKE) --no-print-directory $(syn_top_results)/1_1_yosys_canonicalize.rtlil; \
	$(MAKE) --no-print-directory $(SYN_PARTS)/split.done; \
	echo "synth: parts synthesis within $(SYN_MEMORY_MB) MB"; \
	$(MAKE) --no-print-directory synth-parts; \
	echo "synth: ntv_top netlist from the parts"; \
	cat $(syn_part_netlists) >$(syn_top_results)/1_2_yosys.v; \
	cp syn/constraint.sdc $(syn_top_results)/1_2_yosys.sdc; \
	echo "synth: ntv_top floorplan"; \
	$(syn_top_limit); \
	cd $(SYN_TOP) && $(call syn_flow,ntv_top,rtl/ntv_top.f,$(SYN_TOP_ARGS)) \
		$(syn_floorplan_steps) >/dev/null; \
	$(MAKE) --no-print-directory synth-top-report

# The whole design is elaborated again only when a source changed
$(syn_top_results)/1_1_yosys_canonicalize.rtlil: $(shell syn/flist.sh . rtl/ntv_top.f) \
		$(wildcard rtl/*.f rtl/*/*.f) syn/config.mk
	@echo "synth: ntv_top elaboration in $(SYN_TOP)"
	@mkdir -p $(SYN_TOP)
	@cd $(SYN_TOP) && $(call syn_flow,ntv_top,rtl/ntv_top.f,$(SYN_TOP_ARGS)) do-yosys-canonicalize \
		>/dev/null

# The split runs again only after a new elaboration
$(SYN_PARTS)/split.done: $(syn_top_results)/1_1_yosys_canonicalize.rtlil syn/split.tcl
	@echo "synth: split into $(words $(syn_parts)) parts in $(SYN_PARTS)"
	@mkdir -p $(SYN_PARTS)
	@NTV_CANONICAL=$< NTV_PARTS=$(SYN_PARTS) NTV_UNITS="$(SYN_UNITS)" \
		$(YOSYS) -q -l $(SYN_PARTS)/split.log -c syn/split.tcl
	@touch $@

# Nets traced from their driver to every register they reach
SYN_TRACE_NETS := sync.*_pulse sync.* picq.* recbc.*

synth-top-report:
	@set -eo pipefail; \
	$(syn_top_limit); \
	echo "synth: ntv_top timing report"; \
	cd $(SYN_TOP) && NTV_TIMING_STAGE=$(syn_stage) $(call syn_flow,ntv_top,rtl/ntv_top.f,$(SYN_TOP_ARGS)) \
		run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=ntv_timing >/dev/null; \
	echo "synth: ntv_top unit table"; \
	cd $(SYN_TOP) && NTV_TIMING_STAGE=$(syn_stage) NTV_TRACE_NETS="$(SYN_TRACE_NETS)" \
		$(call syn_flow,ntv_top,rtl/ntv_top.f,$(SYN_TOP_ARGS)) \
		run RUN_SCRIPT=$(CURDIR)/syn/units.tcl RUN_LOG_NAME_STEM=ntv_units >/dev/null; \
	$(CURDIR)/syn/summary.sh $(SYN_TOP) ntv_top; \
	cat $(SYN_TOP)/reports/asap7/ntv_top/base/ntv_units.rpt; \
	$(CURDIR)/syn/stages.sh $(SYN_WORK) $(syn_parts)

# Timing of each synthesized part on its own netlist, with the unit ports constrained by the
# SDC, for the parts that have one
synth-parts-report:
	@set -eo pipefail; \
	for part in $(addprefix ntv_,$(SYN_UNITS)); do \
		test -s $(call syn_part_results,$$part)/1_2_yosys.v || { echo "synth: $$part has no netlist"; continue; }; \
		echo "synth: $$part timing report"; \
		cd $(SYN_PARTS)/$$part && NTV_TIMING_STAGE=1_2_yosys $(syn_part_flow) DESIGN_NAME=$$part \
			WORK_HOME=$(SYN_PARTS)/$$part run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
			RUN_LOG_NAME_STEM=ntv_timing >/dev/null; \
	done; \
	cd $(CURDIR) && syn/report.sh $(SYN_PARTS) $(addprefix ntv_,$(SYN_UNITS))

# A part is synthesized again only when the split changed its design
.PHONY: synth-parts synth-top-report synth-parts-report
synth-parts:
	@python3 syn/parts.py --parts-dir $(SYN_PARTS) --budget-mb $(SYN_MEMORY_MB) \
		--reserve-mb $(SYN_FREE_MB) --max-jobs $(SYN_JOBS) --table syn/part_memory.tsv \
		--record $(SYN_PARTS)/memory.tsv \
		--command '$(MAKE) --no-print-directory $(SYN_PARTS)/{part}/results/asap7/{part}/base/1_2_yosys.v' \
		$(syn_parts)

$(syn_part_netlists): $(SYN_PARTS)/%/1_2_yosys.v: $(SYN_PARTS)/%/1_1_yosys_canonicalize.rtlil
	@part=$(firstword $(subst /, ,$*)); \
	echo "synth: $$part started"; \
	cd $(SYN_PARTS)/$$part && $(syn_part_flow) DESIGN_NAME=$$part WORK_HOME=$(SYN_PARTS)/$$part do-yosys \
		>$(SYN_PARTS)/$$part/synth.log 2>&1 || { echo "synth: $$part failed, see $(SYN_PARTS)/$$part/synth.log"; exit 1; }; \
	echo "synth: $$part finished"

# Every unit in turn, then the table of their figures
synth-units:
	@set -e; for unit in $(SYN_UNITS); do $(MAKE) --no-print-directory synth-$$unit; done
	@$(MAKE) --no-print-directory synth-report

synth-report:
	@syn/report.sh $(SYN_WORK) $(addprefix ntv_,$(SYN_UNITS)) ntv_top

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@set -eo pipefail; $(call syn_run,ntv_$*,$(call syn_sources,$*))

# One module mapped alone with Yosys and ABC on the slow-corner libraries and timed without
# wires, for example synth-map-ntv_dpb_list. Its unit's sources come from the module name.
SYN_MAP_WORK ?= $(SYN_WORK)/map
.PHONY: synth-map-%
synth-map-%:
	@syn/map_alone.sh $* $(SYN_MAP_WORK)/$* $(call syn_sources,$(word 2,$(subst _, ,$*)))

ifneq ($(UNIT),)
synth-unit: synth-$(patsubst ntv_%,%,$(UNIT))
else
synth-unit:
	@echo "synth: set UNIT to one of $(SYN_UNITS)"; exit 1
endif

# Macros per unit from elaboration alone
.PHONY: macros
macros:
	@YOSYS=$(YOSYS) syn/macros.sh
