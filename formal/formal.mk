BUILD ?= build
SBY ?= sby

FORMAL_BUILD := $(BUILD)/host/formal

.PHONY: formal

# Partition guard: k-induction of depth 4, so the proof is unbounded.
# An undecided or failed proof leaves no PASS status and fails the target.
formal:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && $(SBY) -f -d $(abspath $(FORMAL_BUILD))/part_guard ovf_part_guard.sby
	@grep -q "^PASS" $(FORMAL_BUILD)/part_guard/status \
	  || { echo "partition guard proof not passed"; exit 1; }
	@echo "formal passed"
