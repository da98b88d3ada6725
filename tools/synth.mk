# synthesis commands and targets, included by the Makefile

SYNTH         := gatesyn tools/synth.tcl
SYNTH_VERSION := gatesyn --version
SYNTH_DIR     ?= $(or $(BUILD),build)/synth

# antenna count, maximum FFT size, input width, goal
SYNTH_BUILD_full  := 2 1024 12 balanced
SYNTH_BUILD_small := 1 256 12 balanced
SYNTH_BUILD_speed := 2 1024 12 speed

# the includer's default goal stays its own
synth_default_goal := $(.DEFAULT_GOAL)

.PHONY: synth synth-small synth-speed synth-full-run synth-small-run synth-speed-run

synth: synth-full-run
synth-small: synth-small-run
synth-speed: synth-speed-run

synth-full-run synth-small-run synth-speed-run: synth-%-run:
	@mkdir -p $(SYNTH_DIR)/$*
	@$(SYNTH_VERSION) > $(SYNTH_DIR)/$*/version.txt
	@git rev-parse --short HEAD > $(SYNTH_DIR)/$*/commit.txt 2>/dev/null || true
	$(SYNTH) $(SYNTH_DIR)/$* $(SYNTH_BUILD_$*) > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/$*/synth.log; exit 1; }
	@grep -h "FLOW-04[0-2]" $(SYNTH_DIR)/$*/synth.log
	@cat $(SYNTH_DIR)/$*/results.rpt $(SYNTH_DIR)/$*/unit_slack.rpt
	@if [ "$*" != speed ] && ! grep -q "FLOW-040.*is met" $(SYNTH_DIR)/$*/synth.log; then \
	  echo "synthesis: the clock of the constraints is not met"; exit 1; fi

.DEFAULT_GOAL := $(synth_default_goal)
