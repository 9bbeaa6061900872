# Make test runs one or two streams per feature, and every stream that a later case reuses.
MBSYN_TEST_STREAMS := qcif_cbp_ip gray_crop_high qcif_main_refs_b qcif_high_cabac_b_wp \
	qcif_main_slices qcif_high_cabac_slices qcif_main_cabac_ip qcif_high_8x8_cqm \
	qcif_high_cavlc_qp6 qcif_cavlc_direct_temporal qcif_cabac_direct_spatial \
	written_cabac_pcm written_cabac_escape written_fields wide_4096_cabac \
	mbaff_cabac_ip mbaff_cavlc_ip written_mvd_vertical_cavlc written_mvd_vertical_cabac \
	written_mvd_horizontal_cavlc written_mvd_horizontal_cabac mbaff_field_8x8_cavlc \
	mbaff_field_8x8_cabac

TESTS += test-mbsyn
.PHONY: test-mbsyn
test-mbsyn:
	@JOBS=$(JOBS) MBSYN_STREAMS="$(MBSYN_TEST_STREAMS:%=dv/tests/cases/%.264)" \
		dv/mbsyn/run.sh $(BUILD)/mbsyn

# Every stream of dv/tests/cases, the 1080p ones included
LONG_TESTS += test-mbsyn-long
.PHONY: test-mbsyn-long
test-mbsyn-long:
	@JOBS=$(JOBS) dv/mbsyn/run.sh $(BUILD)/mbsyn

LONG_TESTS += formal-mbsyn
.PHONY: formal-mbsyn
formal-mbsyn:
	@dv/mbsyn/formal/run.sh $(BUILD)/mbsyn

LONG_TESTS += perf-mbsyn
.PHONY: perf-mbsyn
perf-mbsyn:
	@JOBS=$(JOBS) dv/mbsyn/perf.sh $(BUILD)/mbsyn_perf
