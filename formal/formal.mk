# proofs at formal build sizes and their checks in simulation

FORMAL_BUILD   := $(BUILD)/formal
FORMAL_PROOFS  := agc output_order header sched_order
FORMAL_TIMEOUT := 600

.PHONY: formal formal-twins formal-first $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_PROOFS)) proof files passed"

# a failed, undecided or timed-out task gives a nonzero exit
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby

formal-twins: tools-check
	python3 formal/run_twins.py --sim "$(SIM)" --sim-random "$(SIM_RANDOM)" --build $(FORMAL_BUILD)/twins

# the first clock in which the header decoder can give a result, by runs that must fail
formal-first:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(FORMAL_BUILD))/header header.sby first_32 first_512
	@grep -h "failed assertion" $(FORMAL_BUILD)/header_first_*/logfile.txt
