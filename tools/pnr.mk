# layout, equivalence and gate-level commands and the pnr target, included by the Makefile

PNR_SYNTH         := gatesyn tools/pnr_synth.tcl
PNR_BLOCK         := tools/pnr_block.sh
PNR_VERSIONS      := gatesyn --version; laypnr --version; eqcheck --version; poppy --version
PNR_DIR           ?= $(or $(BUILD),build)/pnr
PNR_CORES         ?= 3
PNR_LIB_DIR       := $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_CELL_MODELS   := $(PNR_LIB_DIR)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                     $(PNR_LIB_DIR)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
PNR_GATE_FLAGS    := -nospecify

# the build that is laid out unit by unit: antennas, maximum FFT size, input width
PNR_BUILD         := 1 256 12
PNR_BUILD_PARAMS  := -GNUM_ANT=1 -GN_MAX=256 -GIN_W=12

# units of that build, smallest first
PNR_BLOCKS ?= lgn_reset_sync lgn_burst_arbiter lgn_input_pair lgn_symbol_buffer \
              lgn_level_step lgn_lock_supervisor lgn_agc lgn_sample_buffer lgn_sequencer \
              lgn_regs lgn_output lgn_header_decoder lgn_freq_recovery lgn_fft \
              lgn_reestimator lgn_preamble_detector lgn_pilot_estimator

# the smallest build that a top-level test runs, and that test
PNR_GATE_BUILD    := 1 256 10
PNR_GATE_TEST     := builds_1_256_10

pnr_default_goal := $(.DEFAULT_GOAL)

.PHONY: pnr pnr-synth pnr-equiv-synth pnr-blocks pnr-gate pnr-report

pnr: pnr-report

pnr-synth:
	@mkdir -p $(PNR_DIR)
	@{ $(PNR_VERSIONS); } > $(PNR_DIR)/versions.txt 2>&1
	@git rev-parse --short HEAD > $(PNR_DIR)/commit.txt 2>/dev/null || true
	SYNTH_THREADS=$(PNR_CORES) $(PNR_SYNTH) $(PNR_DIR)/synth $(PNR_BUILD) > $(PNR_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(PNR_DIR)/synth.log; exit 1; }
	@grep -h "FLOW-040" $(PNR_DIR)/synth.log

# the RTL against the synthesized netlist, unit by unit and then the top with
# the units as boxes, because the whole build is too large for one proof
PNR_EQUIV_SCRIPT  := tools/pnr_equiv.sh

pnr-equiv-synth: pnr-synth
	PNR_CORES=$(PNR_CORES) $(PNR_EQUIV_SCRIPT) $(PNR_DIR) $(PNR_BUILD) $(PNR_BLOCKS)
	@test "$$(cat $(PNR_DIR)/equiv/exit.txt)" = 0 || echo "pnr-equiv-synth: a proof did not pass"

# one layout at a time; a block that fails is recorded and the next one runs
pnr-blocks: pnr-synth
	@for block in $(PNR_BLOCKS); do \
	  echo "layout of $$block"; \
	  PNR_DIR=$(PNR_DIR) PNR_CORES=$(PNR_CORES) $(PNR_BLOCK) $$block || true; \
	done

pnr-gate: tools-check
	@mkdir -p $(PNR_DIR)/gate
	@rm -f $(PNR_DIR)/gate/exit.txt
	SYNTH_THREADS=$(PNR_CORES) $(PNR_SYNTH) $(PNR_DIR)/gate/synth $(PNR_GATE_BUILD) > $(PNR_DIR)/gate/synth.log 2>&1 \
	  || { tail -n 40 $(PNR_DIR)/gate/synth.log; exit 1; }
	python3 scripts/gate_sim.py --sim "$(SIM)" --gate-flags="$(PNR_GATE_FLAGS)" \
	  --netlist $(PNR_DIR)/gate/synth/lgn_build.v --cells $(PNR_CELL_MODELS) \
	  --test $(PNR_GATE_TEST) --build $(PNR_DIR)/gate/run; echo "$$?" > $(PNR_DIR)/gate/exit.txt

pnr-report: pnr-equiv-synth pnr-gate pnr-blocks
	python3 scripts/pnr_report.py $(PNR_DIR) $(PNR_BLOCKS)

.DEFAULT_GOAL := $(pnr_default_goal)
