# line and branch coverage of rtl/ over the unit testbenches and a subset of
# the top-level tests; each top-level parameter set is compiled once

COVER_BUILD     = $(BUILD)/coverage
COVER_MINIMUM   ?= 90
COVER_TOP_TESTS ?= e2e_256_g16 e2e_256_64qam e2e_256_one_ant_64qam b2b_frames_iter3 \
                   cfg_midframe dp_reset_stall hdr_errors false_alarm cfg_idle \
                   e2e_1024 b2b_boundary_stall hw_reset_traffic cfo_256_edge_pos preamble_seed \
                   output_overrun frame_end_stall random_2 random_3 random_5 random_7 \
                   builds_1_1024_12 builds_2_512_12 builds_2_1024_10 builds_1_256_16

.PHONY: coverage coverage-report

# the figures are still written when a run fails, and the target then fails
coverage:
	@mkdir -p $(COVER_BUILD)
	python3 scripts/coverage.py run --build $(COVER_BUILD) --top-tests "$(COVER_TOP_TESTS)"; \
	  status=$$?; $(MAKE) --no-print-directory coverage-report && exit $$status

coverage-report:
	python3 scripts/coverage.py report --data $(COVER_BUILD)/merged.dat \
	  --exclusions coverage/exclusions.txt --summary $(COVER_BUILD)/summary.txt \
	  --kept $(COVER_BUILD)/rtl.dat --minimum $(COVER_MINIMUM) \
	  --plan doc/verification.rst --unreached doc/coverage.rst
	rm -rf $(COVER_BUILD)/annotated
	verilator_coverage --annotate $(COVER_BUILD)/annotated --annotate-min 1 \
	  $(COVER_BUILD)/rtl.dat > $(COVER_BUILD)/annotate.log
