PYTHON ?= python3
MUTANT_UNITS := fma meas engine unit frame gatetrack
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 300

.PHONY: mutants mutants-prove $(addprefix mutants-,$(MUTANT_UNITS)) $(addprefix mutants-draw-,$(MUTANT_UNITS))

# Every unit with rows in the table
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
	$(PYTHON) scripts/mutants.py summary

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	$(PYTHON) scripts/mutants.py run --unit $* --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
	$(PYTHON) scripts/mutants.py summary --unit $*

# Appends a unit's rows to the table. Run once, and commit before any run.
$(addprefix mutants-draw-,$(MUTANT_UNITS)): mutants-draw-%:
	$(PYTHON) scripts/mutants.py draw --unit $*

# Equivalence proof of one surviving row: make mutants-prove ID=m05
mutants-prove:
	$(PYTHON) scripts/mutants.py prove --id $(ID) --jobs $(MUTANT_JOBS)
