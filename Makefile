# Overfall-EKF build and test entry points.
BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
export BUILD PYTHON

# Bus package, RAM wrappers, FIFO and arbiters, for the unit builds
OVF_COMMON := $(shell sed -e 's/\#.*//' rtl/ovf_common.f)

# Shipped builds
BUILDS    := full min mixed
TOP_full  := ovf_top
TOP_min   := ovf_build_min
TOP_mixed := ovf_build_mixed

# Builds that are only checked: counts that no shipped build has
CHECKS    := odd
TOP_odd   := ovf_build_odd

.PHONY: all lint lint-ucode lint-meas-gen elab test coverage formal mutants synth clean
all: lint elab test

# LINT
lint: lint-ucode lint-meas-gen $(addprefix lint-,$(BUILDS) $(CHECKS)) lint-rdp

lint-ucode:
	$(PYTHON) scripts/ucode_asm.py --check

lint-meas-gen:
	$(PYTHON) scripts/meas_tables.py --check
	$(PYTHON) scripts/meas_ucode.py --check

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP_$*) rtl/ovf_lint.vlt -f rtl/ovf_$*.f
	$(SLANG) -q -Werror --top $(TOP_$*) -f rtl/ovf_$*.f

# ELABORATION: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS) $(CHECKS)) elab-rdp

elab-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $(TOP_$*) rtl/ovf_$*.f $(BUILD)/elab/$*.log

# TESTS
# The top-level tests share one testbench build under $(BUILD)/tb
E2E_BUILD   := $(BUILD)
ENDS_BUILD  := $(BUILD)
MULTI_BUILD := $(BUILD)/multi

include dv/fma/fma.mk
include dv/meas/meas.mk
include dv/engine/engine.mk
include dv/unit/unit.mk
include dv/unit/frame.mk
include dv/unit/gatetrack.mk
include dv/tb/tb.mk
include dv/tests/e2e.mk
include dv/tests/ends.mk
include dv/tests/buffers.mk
include dv/tests/resets.mk
include formal/formal.mk
include formal/rdp.mk
include syn/syn.mk
include syn/pnr.mk
include dv/perf/perf.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include dv/gl/gl.mk

# Range-Doppler engine
include dv/rdp/rdp.mk
include dv/rdp/axi/axi.mk
include dv/rdp/fft/fft.mk
include dv/rdp/cfar/cfar.mk
include dv/rdp/netlist/netlist.mk
include dv/rdp/tests/rdp_tests.mk

UNIT_TESTS := test-fma test-meas test-engine test-unit test-frame test-gatetrack \
  test-gatetrack-sizes test-gate-match
RDP_TESTS  := test-rdp-axi test-rdp-fft test-rdp-cfar test-rdp-netlist test-rdp test-rdp-perf \
  test-rdp-bound
TOP_TESTS  := test-host test-e2e test-multi test-review test-assoc test-perf test-ends \
	test-buffers test-fairshare test-resets

# The top-level tests start once the testbench builds exist, so that no two
# of them build the same testbench at once.
test:
	$(MAKE) $(UNIT_TESTS) $(foreach b,default min mixed odd,$(call tb_bin,$(b))) perf-tb rdp-tb
	$(MAKE) $(RDP_TESTS)
	$(MAKE) $(TOP_TESTS)
	$(MAKE) test-bound

clean:
	rm -rf $(BUILD)
