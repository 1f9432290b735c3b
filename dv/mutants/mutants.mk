PYTHON ?= python3
MUTANT_UNITS := fma meas engine unit frame gatetrack
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 300

.PHONY: mutants mutants-tracker mutants-rdp mutants-prove $(addprefix mutants-,$(MUTANT_UNITS)) $(addprefix mutants-draw-,$(MUTANT_UNITS))

# Every unit with rows in either table; the two blocks run side by side
mutants: mutants-tracker mutants-rdp

mutants-tracker:
	$(PYTHON) dv/mutants/mutants.py run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
	$(PYTHON) dv/mutants/mutants.py summary

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	$(PYTHON) dv/mutants/mutants.py run --unit $* --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
	$(PYTHON) dv/mutants/mutants.py summary --unit $*

# Appends a unit's rows to the table. Run once, and commit before any run.
$(addprefix mutants-draw-,$(MUTANT_UNITS)): mutants-draw-%:
	$(PYTHON) dv/mutants/mutants.py draw --unit $*

# Equivalence proof of one surviving row: make mutants-prove ID=m05
mutants-prove:
	$(PYTHON) dv/mutants/mutants.py prove --id $(ID) --jobs $(MUTANT_JOBS)

# The range-Doppler engine's rows, in a table of their own
RDP_MUTANT_UNITS := fft cfar axi seq host feed

mutants-rdp:
	$(PYTHON) dv/mutants/mutants.py run --block rdp $(addprefix --unit ,$(RDP_MUTANT_UNITS)) \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
	$(PYTHON) dv/mutants/mutants.py summary --block rdp $(addprefix --unit ,$(RDP_MUTANT_UNITS))
