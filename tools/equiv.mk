# equivalence of split modules with the module before the split, outside CI

EQUIV_DIR    := $(or $(BUILD),build)/equiv_refactor
EQUIV_LIB    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
EQUIV_WALL_S := 900

# module, the commit before its split and the commit of the split; a module split
# again takes a suffix after a dot
EQUIV_REFACTOR := lgn_sequencer:dc1160c:c754c12 lgn_pilot_report:eca96c8:8a4eadb \
                  lgn_pilot_interp:8a4eadb:e270d43 lgn_demapper:e270d43:50026dd \
                  lgn_xcorr:0866e0a:53b966f lgn_sequencer.timeline:0a183df:243e5b3 \
                  lgn_reest_update:0a2786c:a79a39b

# the reference of the cross-correlation holds an x constant, which may take any value
EQUIV_X_lgn_xcorr := dont_care

equiv_modules = $(foreach entry,$(EQUIV_REFACTOR),$(word 1,$(subst :, ,$(entry))))
equiv_old = $(word 2,$(subst :, ,$(filter $(1):%,$(EQUIV_REFACTOR))))
equiv_new = $(word 3,$(subst :, ,$(filter $(1):%,$(EQUIV_REFACTOR))))
equiv_top = $(firstword $(subst ., ,$(1)))

# the includer's default goal stays its own
equiv_default_goal := $(.DEFAULT_GOAL)

.PHONY: equiv-refactor $(addprefix equiv-refactor-,$(equiv_modules))

equiv-refactor: $(addprefix equiv-refactor-,$(equiv_modules))
	@echo "equiv-refactor: $(words $(equiv_modules)) modules equivalent to their version before the split"

# the old module is synthesized and proved against the new RTL; only exit 0 passes
$(addprefix equiv-refactor-,$(equiv_modules)): equiv-refactor-%:
	@rm -rf $(EQUIV_DIR)/$*
	@mkdir -p $(EQUIV_DIR)/$*/old $(EQUIV_DIR)/$*/new $(EQUIV_DIR)/$*/out
	git archive $(call equiv_old,$*) rtl | tar -x -C $(EQUIV_DIR)/$*/old
	git archive $(call equiv_new,$*) rtl | tar -x -C $(EQUIV_DIR)/$*/new
	cd $(EQUIV_DIR)/$*/old && gatesyn --top $(call equiv_top,$*) --lib $(EQUIV_LIB) --same-polarity --threads 2 \
	  --stages ../out/st -o ../out/net.v -f rtl/lgn.f > ../out/synth.log 2>&1 \
	  || { tail -n 20 ../out/synth.log; exit 1; }
	cd $(EQUIV_DIR)/$*/new && gatesyn ref --top $(call equiv_top,$*) --lib $(EQUIV_LIB) -o ../out/ref.v \
	  --findings ../out/findings.txt -f rtl/lgn.f > ../out/ref.log 2>&1 \
	  || { tail -n 20 ../out/ref.log; exit 1; }
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['out/ref.v', 'out/ref.v.boxes']" \
	  "  - ['out/net.v', 'out/ref.v.boxes']" \
	  "verilog_design1_top: '$(call equiv_top,$*)'" \
	  "verilog_design2_top: '$(call equiv_top,$*)'" \
	  "liberty_files: ['$(EQUIV_LIB)']" \
	  "mode: replace" \
	  "golden_x: $(or $(EQUIV_X_$(call equiv_top,$*)),free)" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "reset: {rst_n: 0}" \
	  "reset_cycles: 1" \
	  "hints: ['out/st']" \
	  "budget_wall_s: $(EQUIV_WALL_S)" \
	  "threads: 2" \
	  "report_json: 'out/report.json'" \
	  "log_file: 'out/eqcheck.log'" \
	  "trace_vcd: 'out/difference.vcd'" > $(EQUIV_DIR)/$*/job.yaml
	cd $(EQUIV_DIR)/$* && eqcheck --config job.yaml > out/eqcheck.out 2>&1; \
	  status=$$?; grep "Verdict" out/eqcheck.out; \
	  [ $$status -eq 0 ] || { echo "equiv-refactor-$*: exit $$status"; exit 1; }

.DEFAULT_GOAL := $(equiv_default_goal)
