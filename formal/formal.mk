# proofs at formal build sizes and their checks in simulation

FORMAL_BUILD   := $(BUILD)/formal
FORMAL_PROOFS  := agc output_order header
FORMAL_TIMEOUT := 600

.PHONY: formal formal-twins $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_PROOFS)) proof files passed"

# a failed, undecided or timed-out task gives a nonzero exit
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby

formal-twins: tools-check
	python3 formal/run_twins.py --sim "$(SIM)" --sim-random "$(SIM_RANDOM)" --build $(FORMAL_BUILD)/twins
