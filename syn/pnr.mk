# Layout of every unit on ASAP7 through detailed routing, with the checks of a release

PNR_WORK ?= $(abspath $(BUILD))/pnr
# Detailed routing of one unit can hold most of the machine's memory, so units go one at a time
PNR_JOBS ?= 1
PNR_CORES ?= $(shell nproc)
PNR_UNITS ?= bectl mem host cabac mbsyn mvp intra nal inter refc itq dbf dpb

# Settings that the layout adds to syn/config.mk, the same for every unit. Hold is repaired with
# 20 ps to spare, because the repair is timed before routing. The units have thousands of ports,
# so pins may sit on every track of the edge. The flow's step reports are left out, because
# syn/pnr_check.tcl replaces them and they took longer than the steps on large units.
PNR_ARGS := HOLD_SLACK_MARGIN=20 PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks" \
	SKIP_REPORT_METRICS=1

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
# its layout folder, whichever has the key of the current sources. The stages run through the
# flow's do- targets, each only while its database is missing, because the flow's own chain
# would synthesize the unit again from its sources. A new key or new settings start over.
PNR_STAGES := 1_synth:1_synth.odb floorplan:2_floorplan.odb place:3_place.odb cts:4_cts.odb \
	5_1_grt:5_1_grt.odb 5_2_route:5_2_route.odb 5_3_fillcell:5_3_fillcell.odb \
	5_route+5_route.sdc:5_route.sdc
# The platform keeps its hold buffers out with the other weak cells. Each input that reaches a
# register directly needs about 190 ps of hold delay at WC, and BUFx2 chains for that could not be
# placed beside the macros, so the layout takes the platform's list without them.
pnr_flow = cd $$work && $(call syn_flow,$(1),$(2),WORK_HOME=$$work NUM_CORES=$(PNR_CORES) $(PNR_ARGS)) \
	DONT_USE_CELLS="$$dont_use"
pnr_run = \
	test -d $(FLOW_HOME) || { echo "pnr: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }; \
	work=$(PNR_WORK)/$(1); \
	base=$$work/results/asap7/$(1)/base; \
	mkdir -p $$work; \
	rm -f $$work/reports/asap7/$(1)/base/ntv_pnr.rpt; \
	key=$$(syn/part_key.sh $(1) $(SYN_MOCK) $(SYN_EXTRA_$(patsubst ntv_%,%,$(1)))); \
	dont_use=$$(syn/pnr_dont_use.sh) || exit 1; \
	settings="$$key $$(echo '$(PNR_ARGS)' "$$dont_use" | sha256sum | cut -d' ' -f1)"; \
	netlist=; \
	for candidate in $(call syn_part_results,$(1)) $(SYN_WORK)/$(1)/results/asap7/$(1)/base \
			$$work/synth/results/asap7/$(1)/base; do \
		if test -s $$candidate/1_2_yosys.v && test "$$(cat $$candidate/1_2_yosys.key 2>/dev/null)" = "$$key"; then \
			netlist=$$candidate/1_2_yosys.v; break; \
		fi; \
	done; \
	if test -z "$$netlist"; then \
		echo "pnr: $(1) synthesis in $$work/synth"; \
		rm -rf $$work/synth; \
		mkdir -p $$work/synth; \
		(cd $$work/synth && $(call syn_flow,$(1),$(2),WORK_HOME=$$work/synth) synth) \
			>$$work/synth.log 2>&1 || { echo "pnr: $(1) synthesis failed, see $$work/synth.log"; exit 1; }; \
		netlist=$$work/synth/results/asap7/$(1)/base/1_2_yosys.v; \
		echo $$key >$${netlist%.v}.key; \
	fi; \
	if test "$$(cat $$work/settings 2>/dev/null)" != "$$settings"; then \
		echo "pnr: $(1) netlist from $$netlist"; \
		rm -rf $$base $$work/logs $$work/reports $$work/objects; \
		mkdir -p $$base; \
		cp -p $$netlist $$base/1_2_yosys.v; \
		cp -p $(CURDIR)/syn/constraint.sdc $$base/1_2_yosys.sdc; \
		echo "$$settings" >$$work/settings; \
	fi; \
	echo "pnr: $(1) layout in $$work"; \
	for stage in $(PNR_STAGES); do \
		test -s $$base/$${stage\#*:} && continue; \
		echo "pnr: $(1) $${stage%%:*}"; \
		targets=$$(echo $${stage%%:*} | sed 's/^/do-/; s/+/ do-/g'); \
		($(call pnr_flow,$(1),$(2)) $$targets) >>$$work/layout.log 2>&1 || { \
			echo "pnr: $(1) $${stage%%:*} failed, see $$work/layout.log"; break; }; \
	done; \
	echo "pnr: $(1) checks"; \
	stage=; \
	test -s $$base/5_1_grt.odb && stage=5_1_grt; \
	test -s $$base/5_route.sdc && stage=5_route; \
	if test -n "$$stage"; then \
		($(call pnr_flow,$(1),$(2)) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
			RUN_LOG_NAME_STEM=ntv_pnr NTV_PNR_STAGE=$$stage) >$$work/check.log 2>&1 || true; \
	fi; \
	syn/pnr_report.sh $(PNR_WORK) $(1)

$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	@set -o pipefail; $(call pnr_run,ntv_$*,$(call syn_sources,$*))

ifneq ($(UNIT),)
pnr-unit: pnr-$(patsubst ntv_%,%,$(UNIT))
else
pnr-unit:
	@echo "pnr: set UNIT to one of $(SYN_UNITS)"; exit 1
endif
