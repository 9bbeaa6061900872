# Layout of every unit on ASAP7 through detailed routing, with the checks of a release

PNR_WORK ?= $(abspath $(BUILD))/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 4
PNR_UNITS ?= bectl mem host cabac mbsyn mvp intra nal inter refc itq dbf dpb

# Settings that the layout adds to syn/config.mk, the same for every unit
# Hold is repaired with 20 ps to spare, because the repair is timed before routing
PNR_ARGS := HOLD_SLACK_MARGIN=20

.PHONY: pnr pnr-report pnr-unit $(addprefix pnr-,$(SYN_UNITS))

# Every unit laid out alone, PNR_JOBS at a time, then the table. A unit that misses a check or
# leaves no report fails the target.
pnr:
	@test -d $(FLOW_HOME) || { echo "pnr: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || true
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@syn/pnr_report.sh $(PNR_WORK) $(addprefix ntv_,$(PNR_UNITS))

# The netlist comes from make synth, from make synth-<unit> or from a synthesis of the unit in
# its layout folder, whichever has the key of the current sources
pnr_run = \
	test -d $(FLOW_HOME) || { echo "pnr: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }; \
	work=$(PNR_WORK)/$(1); \
	base=$$work/results/asap7/$(1)/base; \
	mkdir -p $$work; \
	rm -f $$work/reports/asap7/$(1)/base/ntv_pnr.rpt; \
	key=$$(syn/part_key.sh $(1) $(SYN_MOCK) $(SYN_EXTRA_$(patsubst ntv_%,%,$(1)))); \
	netlist=; \
	for candidate in $(call syn_part_results,$(1)) $(SYN_WORK)/$(1)/results/asap7/$(1)/base $$base; do \
		if test -s $$candidate/1_2_yosys.v && test "$$(cat $$candidate/1_2_yosys.key 2>/dev/null)" = "$$key"; then \
			netlist=$$candidate/1_2_yosys.v; break; \
		fi; \
	done; \
	if test -z "$$netlist"; then \
		echo "pnr: $(1) synthesis in $$work"; \
		rm -rf $$base; \
		(cd $$work && $(call syn_flow,$(1),$(2),WORK_HOME=$$work $(PNR_ARGS)) synth) \
			>$$work/synth.log 2>&1 || { echo "pnr: $(1) synthesis failed, see $$work/synth.log"; exit 1; }; \
		echo $$key >$$base/1_2_yosys.key; \
		netlist=$$base/1_2_yosys.v; \
	fi; \
	given=; \
	if test "$$netlist" != "$$base/1_2_yosys.v"; then \
		echo "pnr: $(1) netlist from $$netlist"; \
		rm -rf $$base; \
		given="SYNTH_NETLIST_FILES=$$netlist"; \
	fi; \
	echo "pnr: $(1) layout in $$work"; \
	(cd $$work && $(call syn_flow,$(1),$(2),WORK_HOME=$$work NUM_CORES=$(PNR_CORES) $(PNR_ARGS) $$given) route) \
		>$$work/layout.log 2>&1 || echo "pnr: $(1) layout stopped, see $$work/layout.log"; \
	test -z "$$given" || echo $$key >$$base/1_2_yosys.key; \
	echo "pnr: $(1) checks"; \
	(cd $$work && $(call syn_flow,$(1),$(2),WORK_HOME=$$work NUM_CORES=$(PNR_CORES) $(PNR_ARGS)) run \
		RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=ntv_pnr) >$$work/check.log 2>&1 || true; \
	syn/pnr_report.sh $(PNR_WORK) $(1)

$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	@set -o pipefail; $(call pnr_run,ntv_$*,$(call syn_sources,$*))

ifneq ($(UNIT),)
pnr-unit: pnr-$(patsubst ntv_%,%,$(UNIT))
else
pnr-unit:
	@echo "pnr: set UNIT to one of $(SYN_UNITS)"; exit 1
endif
