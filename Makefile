include tools/flow.mk

BUILD    := build
RTL_F    := rtl/lgn.f
WRAP     := syn/lgn_build.sv
WRAP_TOP := lgn_build

# shipped builds: antenna count, maximum FFT size, input width
BUILDS := 2_1024_12 1_1024_12 2_256_12 1_256_12 2_512_12 1_512_12 \
          2_1024_10 2_1024_16 1_256_10 1_256_16 2_256_10 2_512_16

build_params = -GNUM_ANT=$(word 1,$(subst _, ,$(1))) -GN_MAX=$(word 2,$(subst _, ,$(1))) \
               -GIN_W=$(word 3,$(subst _, ,$(1)))

include tools/synth.mk
include tools/equiv.mk
include tools/pnr.mk
include formal/formal.mk
include coverage/coverage.mk

.DEFAULT_GOAL := all

.PHONY: all lint test mer mer-ci llr-cal pass-replay reest-study combining-study detect dropout lock-mer lock-mer-ci random zeros-place cut-runs combining port-compare elab mutants mutants-ci mutants-draw tools-check regs-check clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

tools-check:
	@for tool in $(TOOL_BINARIES); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

lint: tools-check regs-check $(addprefix lint-,$(BUILDS))
	@echo "lint: $(words $(BUILDS)) builds clean"

# the generated register files must match their source
regs-check:
	python3 scripts/gen_regs.py --check

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint/$*
	$(LINT_VERILATOR) -f $(RTL_F) $(WRAP) --top-module $(WRAP_TOP) $(call build_params,$*) \
	  --Mdir $(BUILD)/lint/$*
	$(LINT_SLANG) -f $(RTL_F) $(WRAP) --top $(WRAP_TOP) $(call build_params,$*)

test: tools-check
	python3 scripts/run_tests.py --sim "$(SIM)" --sim-random "$(SIM_RANDOM)" --build $(BUILD)/test $(if $(ONLY),--only $(ONLY))

elab: tools-check $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CHECK) --top $(WRAP_TOP) $(call build_params,$*) -f $(RTL_F) $(WRAP) \
	  > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@if grep -q "ERROR" $(BUILD)/elab/$*.log; then cat $(BUILD)/elab/$*.log; exit 1; fi

# post-equalizer MER against the floating-point receiver on the same samples,
# and the iteration gain on a fading channel
mer: tools-check
	python3 scripts/mer_compare.py --sim "$(SIM)" --build $(BUILD)/mer $(if $(ONLY),--only $(ONLY))

# the same targets on the short runs of fixed seeds that CI runs
mer-ci: tools-check
	python3 scripts/mer_compare.py --sim "$(SIM)" --build $(BUILD)/mer-ci --only mer_sweep_ci_,mer_gain_ci_,mer_ti_ci_,mer_dr1,mer_llr_cal_ci_,mer_llr_static_ci_ --jobs $(shell nproc)

# the long calibration runs of the output LLRs alone
llr-cal: tools-check
	python3 scripts/mer_compare.py --sim "$(SIM)" --build $(BUILD)/llr_cal --only mer_llr_cal_256_,mer_llr_cal_1024_ --jobs 2

# one mer run (PASS_RUN) with the pass inputs dumped, then its passes replayed
# by the receiver model and in floating point on the design's own inputs
PASS_RUN ?= mer_gain_ci_1024_it3_ti0
pass-replay: tools-check
	-LGN_PASS_DUMP=pass_dump.txt python3 scripts/mer_compare.py --sim "$(SIM)" --build $(BUILD)/pass_replay --only $(PASS_RUN) --jobs 1
	python3 scripts/pass_replay.py $(BUILD)/pass_replay/$(PASS_RUN)

# the gain runs beside ideal channel knowledge, then re-estimation candidates in
# the floating-point receiver on their samples and on static channels
reest-study: tools-check
	-python3 scripts/mer_compare.py --sim "$(SIM)" --build $(BUILD)/reest_study --only mer_gain_256_,mer_gain_512_,mer_gain_1024_ --jobs 2
	python3 scripts/reest_study.py faded $(foreach n,256 512 1024,$(BUILD)/reest_study/mer_gain_$(n)_it0_ti0)
	python3 scripts/reest_study.py static
	python3 scripts/reest_study.py combining

# the passes' estimates averaged over symbols in the floating-point receiver,
# on static and faded channels, judged by the hard decisions
combining-study:
	python3 scripts/reest_study.py averaging

# worst loss-of-lock delay and reacquisition over random dropout placements
dropout: tools-check
	python3 scripts/dropout_sweep.py --sim "$(SIM)" --build $(BUILD)/dropout $(if $(RUNS),--runs $(RUNS))

# zeros and noise dropouts at random places in the data symbols (RUNS seeds per configuration)
zeros-place: tools-check
	python3 scripts/zeros_place.py --sim "$(SIM)" --build $(BUILD)/zeros_place $(if $(RUNS),--runs $(RUNS)) $(if $(ONLY),--only $(ONLY))

# where cut runs end and where the detector model places them, at every size, guard and SNR end
cut-runs:
	python3 scripts/cut_runs.py $(if $(TRIALS),--trials $(TRIALS))

# MER of the sampling-clock runs against the same runs without the offset,
# and of the neighbours of bad symbols
lock-mer: tools-check
	python3 scripts/lock_mer.py --sim "$(SIM)" --build $(BUILD)/lock_mer $(if $(ONLY),--only $(ONLY))

# the same checks on the runs' own frame lengths, shorter at N = 1024
lock-mer-ci: tools-check
	python3 scripts/lock_mer.py --sim "$(SIM)" --build $(BUILD)/lock_mer_ci --ci --jobs $(shell nproc) $(if $(ONLY),--only $(ONLY))

# the constrained-random test on more seeds (SEEDS from FIRST_SEED, LONG=1 for long frames)
SEEDS      ?= 40
FIRST_SEED ?= 1000
random: tools-check
	python3 scripts/random_seeds.py --sim "$(SIM)" --build $(BUILD)/random --first $(FIRST_SEED) \
	  --count $(SEEDS) $(if $(LONG),--long)

# combined MER against ideal maximal-ratio combining, and the deep-null runs
combining: tools-check
	python3 scripts/combining.py --sim "$(SIM)" --build $(BUILD)/combining

# preamble detection over 500 frames at every N, one antenna and a deep null, and noise alone at every N
detect: tools-check
	python3 scripts/detect_rate.py --sim "$(SIM)" --build $(BUILD)/detect $(if $(FRAMES),--frames $(FRAMES)) $(if $(ONLY),--only $(ONLY))

# the port streams of the runs in dv/top/port_compare.list on two checkouts (QUICK=1 for the
# short list), for changes that may move the ports' timing but not their content
port-compare: tools-check
	@test -n "$(REF)" -a -n "$(DUT)" || { echo "port-compare needs REF=checkout DUT=checkout"; exit 1; }
	python3 scripts/port_compare.py --sim "$(SIM)" --sim-random "$(SIM_RANDOM)" \
	  --build $(BUILD)/port_compare --ref $(REF) --dut $(DUT) $(if $(QUICK),--quick) \
	  $(if $(ONLY),--only $(ONLY)) $(if $(JOBS),--jobs $(JOBS))

# one-line faults, each applied to a copy and run against its test
mutants: tools-check
	python3 scripts/mutants.py run --sim "$(SIM)" $(if $(ONLY),--only $(ONLY))

# the same, without the mutants left open in dv/mutants/open.txt
mutants-ci: tools-check
	python3 scripts/mutants.py run --sim "$(SIM)" --skip-open

# a later draw names its files, count and seed (FILES comma-separated)
mutants-draw:
	python3 scripts/mutants.py draw $(if $(FILES),--files $(FILES)) $(if $(COUNT),--count $(COUNT)) \
	  $(if $(SEED),--seed $(SEED))

clean:
	rm -rf $(BUILD)
