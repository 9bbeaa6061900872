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

# The key of the sources is taken before the flow starts and written beside the netlist once
# it is finished, so that make synth can take the netlist from this work folder
syn_run = \
	test -d $(FLOW_HOME) || { echo "synth: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }; \
	mkdir -p $(SYN_WORK)/$(1); \
	key=$$(syn/part_key.sh $(1) $(SYN_MOCK) $(SYN_EXTRA_$(patsubst ntv_%,%,$(1)))); \
	echo "synth: $(1) synthesis and floorplan in $(SYN_WORK)/$(1)"; \
	cd $(SYN_WORK)/$(1) && $(call syn_flow,$(1),$(2),$(3)) $(call syn_target,$(1)); \
	echo $$key >$(SYN_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.key; \
	echo "synth: $(1) timing report"; \
	cd $(SYN_WORK)/$(1) && NTV_TIMING_STAGE=$(syn_stage) $(call syn_flow,$(1),$(2),$(3)) run \
		RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=ntv_timing; \
	echo "synth: $(1) summary"; \
	$(CURDIR)/syn/summary.sh $(SYN_WORK)/$(1) $(1)

.PHONY: synth synth-units synth-report synth-unit $(addprefix synth-,$(SYN_UNITS))

# The whole design is elaborated once by the flow and split into one design per unit and the
# top-level wiring, and the parts are synthesized side by side with the same config and SDC.
# A single Yosys run of the whole design spent more than 40 minutes in its first check pass.
# The joined netlist needs about 17 GB in OpenROAD, so the top is timed with a timing model of
# each part in its place (syn/part_timing.tcl, syn/top_timing.tcl).
SYN_TOP := $(SYN_WORK)/ntv_top
SYN_PARTS := $(SYN_WORK)/ntv_top_parts
# The parts run side by side as long as their measured peaks fit SYN_MEMORY_MB, and while
# the machine keeps SYN_FREE_MB available for its other jobs. SYN_JOBS caps the count only
# when it is set. Peaks measured by a run are kept in the parts folder and used by the next.
SYN_MEMORY_MB ?= 9000
SYN_FREE_MB ?= 2048
SYN_JOBS ?= 0
# Work folders whose netlists are taken when their key matches, colon separated
SYN_REUSE ?=
SYN_TOP_ARGS := SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=20000
syn_top_results := $(SYN_TOP)/results/asap7/ntv_top/base
syn_part_results = $(SYN_PARTS)/$(1)/results/asap7/$(1)/base
syn_parts := $(addprefix ntv_,$(SYN_UNITS)) ntv_top
syn_part_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	SYNTH_MEMORY_MAX_BITS=$(SYN_MEMORY_BITS_top) \
	NTV_ROOT=$(CURDIR) \
	NTV_SOURCES=rtl/ntv_top.f \
	NUM_CORES=1 \
	SYNTH_MOCK_LARGE_MEMORIES=$(SYN_MOCK) \
	SYNTH_SCRIPT=$(CURDIR)/syn/synth_part.tcl \
	$(SYN_TOP_ARGS)

# The timing steps run under an address space limit, so that a part too large for the
# machine stops with an error and not by the kernel's out-of-memory killer
SYN_MODEL_JOBS ?= 2
SYN_MODEL_MEMORY_MB ?= 4500
SYN_TOP_MEMORY_MB ?= 4500
syn_top_limit = ulimit -v $$(( $(SYN_TOP_MEMORY_MB) * 1024 ))
syn_parts_args = --parts-dir $(SYN_PARTS) --keys $(SYN_PARTS)/keys.tsv --reuse "$(SYN_PARTS):$(SYN_REUSE)"

synth:
	@set -eo pipefail; \
	test -d $(FLOW_HOME) || { echo "synth: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }; \
	mkdir -p $(SYN_TOP) $(SYN_PARTS); \
	$(MAKE) --no-print-directory synth-keys; \
	if python3 syn/parts.py $(syn_parts_args) --check $(syn_parts); then \
		echo "synth: every part is up to date or taken from SYN_REUSE"; \
	else \
		$(MAKE) --no-print-directory $(syn_top_results)/1_1_yosys_canonicalize.rtlil; \
		$(MAKE) --no-print-directory $(SYN_PARTS)/split.done; \
		echo "synth: parts synthesis within $(SYN_MEMORY_MB) MB"; \
		$(MAKE) --no-print-directory synth-parts; \
	fi; \
	$(MAKE) --no-print-directory synth-models; \
	$(MAKE) --no-print-directory synth-top-report

# Key of every part from its sources and the flow settings (syn/part_key.sh)
.PHONY: synth-keys synth-models
synth-keys:
	@mkdir -p $(SYN_PARTS)
	@set -e; { $(foreach part,$(syn_parts),key=$$(syn/part_key.sh $(part) $(SYN_MOCK) \
		$(SYN_EXTRA_$(patsubst ntv_%,%,$(part)))); echo "$(part) $$key";) } >$(SYN_PARTS)/keys.tsv.new
	@mv $(SYN_PARTS)/keys.tsv.new $(SYN_PARTS)/keys.tsv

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

# Timing of every unit netlist alone, and its timing models at WC and BC
synth-models:
	@echo "synth: part timing and models, $(SYN_MODEL_JOBS) at a time"
	@syn/models.sh $(SYN_PARTS) $(SYN_MODEL_JOBS) $(SYN_MODEL_MEMORY_MB) $(addprefix ntv_,$(SYN_UNITS))

# The top-level wiring with every unit as its model, and the table of the whole design
SYN_PATH_COUNT ?= 5000
synth-top-report:
	@set -eo pipefail; \
	mkdir -p $(SYN_TOP); \
	echo "synth: ntv_top timing with the unit models"; \
	test -s $(call syn_part_results,ntv_top)/1_2_yosys.v || { \
		echo "synth: no ntv_top wiring netlist in $(call syn_part_results,ntv_top)"; exit 1; }; \
	models=; \
	missing=; \
	for part in $(addprefix ntv_,$(SYN_UNITS)); do \
		if test -s $(SYN_PARTS)/$$part/model/$${part}_BC.lib; then \
			models="$$models $(SYN_PARTS)/$$part/model/$$part"; \
		else \
			missing="$$missing $$part"; \
		fi; \
	done; \
	test -z "$$missing" || echo "synth: no timing model for$$missing, timed as black boxes"; \
	$(syn_top_limit); \
	NTV_NETLIST=$(call syn_part_results,ntv_top)/1_2_yosys.v NTV_OUT=$(SYN_TOP) \
		NTV_PATH_COUNT=$(SYN_PATH_COUNT) NTV_MODELS="$$models" \
		syn/sta.sh syn/top_timing.tcl $(SYN_TOP)/ntv_top.log; \
	echo "synth: tree $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo ' with changes')"; \
	table=0; \
	python3 syn/table.py --parts-dir $(SYN_PARTS) --top-dir $(SYN_TOP) $(addprefix ntv_,$(SYN_UNITS)) \
		| tee $(SYN_TOP)/ntv_table.rpt || table=1; \
	syn/stages.sh $(SYN_WORK) $(syn_parts); \
	test -z "$$missing" || { echo "synth: the table lacks$$missing"; exit 1; }; \
	test $$table = 0 || { echo "synth: the whole design misses timing or a report, see the table"; exit 1; }

# Timing of each synthesized part on its own netlist, as the flow's timing script gives it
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

# A part is synthesized again only when its key changed
.PHONY: synth-parts synth-part synth-top-report synth-parts-report
synth-parts: synth-keys
	@python3 syn/parts.py $(syn_parts_args) --budget-mb $(SYN_MEMORY_MB) \
		--reserve-mb $(SYN_FREE_MB) --max-jobs $(SYN_JOBS) --table syn/part_memory.tsv \
		--record $(SYN_PARTS)/memory.tsv \
		--command '$(MAKE) --no-print-directory synth-part PART={part}' \
		$(syn_parts)

# One part from its split design. The key is written last, so that a part stopped half way
# is not taken for finished.
synth-part:
	@part=$(PART); \
	base=$(call syn_part_results,$(PART)); \
	key=$$(awk -v part=$$part '$$1 == part { print $$2 }' $(SYN_PARTS)/keys.tsv); \
	test -n "$$key" || { echo "synth: $$part has no key"; exit 1; }; \
	rm -f $$base/1_2_yosys.key $$base/1_2_yosys.v; \
	echo "synth: $$part started"; \
	cd $(SYN_PARTS)/$$part && $(syn_part_flow) DESIGN_NAME=$$part WORK_HOME=$(SYN_PARTS)/$$part do-yosys \
		>$(SYN_PARTS)/$$part/synth.log 2>&1 || { echo "synth: $$part failed, see $(SYN_PARTS)/$$part/synth.log"; exit 1; }; \
	echo $$key >$$base/1_2_yosys.key; \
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
