TESTS += test-recon test-top

test-recon:
	@dv/model/recon/run.sh $(BUILD)/recon

# Make test keeps one entropy mode of each prediction feature; make long runs the other
TOP_LONG_CASES := top.cavlc_direct_temporal top.cabac_direct_spatial top.cabac_weight_p \
	top.cavlc_weight_implicit

# Make test runs the cases in three groups side by side, each group keeping the cases of one
# stream together, so that a stream's expected pictures are made once
TOP_GROUP_1 := top.selfcheck top.selfcheck_field top.qcif_ip top.bdelay top.ring_wrap \
	top.few_slots top.close_waiting top.ref_slots top.enable_fetch top.fatal_fetch
TOP_GROUP_2 := top.cavlc_direct_spatial top.ring_wrap_direct top.cabac_direct_temporal \
	top.cavlc_weight_p top.cabac_weight_implicit top.weight_b_explicit
TOP_GROUP_3 := top.wide_4096 top.cabac_pcm_edges top.cabac_escape top.cabac_escape_beyond \
	top.cabac_init top.mvd_vertical_cavlc top.mvd_vertical_cabac top.mvd_horizontal_cavlc \
	top.mvd_horizontal_cabac top.field_8x8_cavlc top.field_8x8_cabac

# Multi-context plans of dv/top/plan.py in two more groups: sixteen contexts, fences, the enable
# drain, fatal errors, the front end watchdog, ring record errors at a picture start and fences
# whose last transaction fails
TOP_GROUP_4 := top.multi16 top.drain top.fe_watchdog_bound top.ring_read_slverr top.ring_read_decerr \
	top.ring_write_slverr
TOP_GROUP_5 := top.fence_saved top.timeout_later top.fatal_cpl top.fatal_cmd top.fe_watchdog \
	top.fence_last_read_error top.fence_last_write_error

# Fences that must stay final while the failing command's own work still waits for the memory
# port behind another context: eight rounds each
TOP_FENCE_CASES := top.fence_ps_write_error top.fence_ps_write_plain top.fence_ps_only \
	top.fence_slice_header top.fence_lookahead_wait top.fence_ps_load_wait
TOP_GROUP_6 := $(TOP_FENCE_CASES)

.PHONY: test-top test-top-1 test-top-2 test-top-3 test-top-4 test-top-5 test-top-6 \
	test-top-plan-long
test-top: test-top-1 test-top-2 test-top-3 test-top-4 test-top-5 test-top-6

test-top-4 test-top-5 test-top-6: test-top-%: tb-top model
	@dv/top/plan.py $(BUILD)/top/group$* $(TOP_GROUP_$*)

test-top-1 test-top-2 test-top-3: test-top-%: tb-top model
	@CASES="$(TOP_GROUP_$*)" TOP_SKIP="$(TOP_LONG_CASES)" dv/top/run.sh $(BUILD)/top/group$*

LONG_TESTS += test-top-all test-top-long test-top-plan-long test-top-fence-seeds

test-top-plan-long: tb-top model
	@dv/top/plan.py $(BUILD)/top/plan_long top.multi16_long

# The fences whose last transaction fails on twelve seeds, and the other fence cases on sixteen,
# besides the one of make test
.PHONY: test-top-fence-seeds
test-top-fence-seeds: tb-top model
	@status=0; \
	dv/top/plan.py --seed 1 --seeds 12 $(BUILD)/top/fence_seeds top.fence_last_read_error \
		top.fence_last_write_error || status=1; \
	dv/top/plan.py --seed 1 --seeds 16 $(BUILD)/top/fence_seeds_16 $(TOP_FENCE_CASES) || status=1; \
	exit $$status

test-top-all:
	@dv/top/run.sh $(BUILD)/top

test-top-long:
	@dv/top/run.sh --long $(BUILD)/top/long

# Four 1920x1088 contexts, one access unit of each in turn, at 120 cycles of read latency.
# It runs for hours; CYCLES caps it.
LONG_TESTS += perf-contexts
.PHONY: perf-contexts
perf-contexts: tb-top model
	@dv/top/plan.py $(BUILD)/perf_contexts perf.contexts
