BUILD ?= build
VERILATOR ?= verilator

# The three testbenches share one simulator, so the C++ is compiled once.
# Generated C++ is built at -O1, which halves the build time and still runs
# the tests in well under a second.
GT_BUILD ?= $(BUILD)/gatetrack
GT_RTL := $(OVF_COMMON) rtl/ovf_pkg.sv rtl/ovf_gate_pkg.sv rtl/ovf_det_store.sv rtl/ovf_gate_birth.sv \
	rtl/ovf_gate_scan.sv rtl/ovf_gate_cand.sv rtl/ovf_gate_match.sv rtl/ovf_gate_slots.sv \
	rtl/ovf_gate_port.sv \
	rtl/ovf_gate.sv rtl/ovf_track_out.sv rtl/ovf_track_finish.sv rtl/ovf_track_mgr.sv
GT_TB := dv/unit/tb_f32_pkg.sv dv/unit/tb_det_store.sv dv/unit/tb_gate.sv dv/unit/tb_track.sv \
	dv/unit/tb_gatetrack.sv
GT_INCS := dv/unit/ovf_tb_unit_nested.svh
GT_TESTS := tb_det_store tb_gate tb_track
GT_SEED := 131

# The store and gate tests also run at detection counts that are not a
# multiple of 32, each as its own simulator without the track manager test.
# They have their own goal, so that the mutants of these units keep building
# the one simulator of test-gatetrack.
GT_SIZES := 300 1000
GT_SIZE_TESTS := tb_det_store tb_gate
GT_SIZE_CHECKERS := formal/checkers/ovf_gate_match_check.sv formal/checkers/ovf_gate_match_bind.sv
GT_SIZE_SEED_300  := 133
GT_SIZE_SEED_1000 := 134

include dv/coverage/sim.mk

GT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(SIM_VFLAGS) -j 2 \
	-Idv/unit -MAKEFLAGS OPT_FAST=-O1

.PHONY: test-gatetrack test-gatetrack-sizes lint-gatetrack gatetrack-clear-logs

test-gatetrack: $(GT_BUILD)/tb_gatetrack.log

test-gatetrack-sizes: $(foreach n,$(GT_SIZES),$(GT_BUILD)/tb_gatetrack_$(n).log)

# Size logs go with the coverage data of an earlier run, as the 256 log does
coverage-clear: gatetrack-clear-logs

gatetrack-clear-logs:
	@rm -f $(foreach n,$(GT_SIZES),$(GT_BUILD)/tb_gatetrack_$(n).log)

$(GT_BUILD)/tb_gatetrack.log: $(GT_BUILD)/sim/sim
	$< > $@.part 2>&1; status=$$?; cat $@.part; [ $$status -eq 0 ] || exit 1; \
	for t in $(GT_TESTS); do grep -q "^TEST PASSED $$t" $@.part || { echo "$$t failed"; exit 1; }; done; \
	! grep -q '^TEST FAILED' $@.part
	mv $@.part $@

$(GT_BUILD)/sim/sim: $(GT_RTL) $(GT_TB) $(GT_INCS)
	@mkdir -p $(dir $@)
	$(call sim_sources,$@,$^)
	$(VERILATOR) $(GT_VFLAGS) --top-module tb_gatetrack -o sim -Mdir $(dir $@) $(filter %.sv,$^)
	$(call sim_wrap,$@,$(GT_SEED))

define GT_SIZE_RULES
$(GT_BUILD)/tb_gatetrack_$(1).log: $(GT_BUILD)/sim_$(1)/sim
	$$< > $$@.part 2>&1; status=$$$$?; cat $$@.part; [ $$$$status -eq 0 ] || exit 1; \
	for t in $(GT_SIZE_TESTS); do grep -q "^TEST PASSED $$$$t" $$@.part || { echo "$$$$t failed at $(1)"; exit 1; }; done; \
	! grep -q '^TEST FAILED' $$@.part
	mv $$@.part $$@

$(GT_BUILD)/sim_$(1)/sim: $(GT_RTL) $(GT_TB) $(GT_INCS) $(GT_SIZE_CHECKERS)
	@mkdir -p $$(dir $$@)
	$$(call sim_sources,$$@,$$^)
	$(VERILATOR) $(GT_VFLAGS) --top-module tb_gatetrack -GDetections=$(1) -GTrack=0 -o sim \
	  -Mdir $$(dir $$@) $$(filter %.sv,$$^)
	$$(call sim_wrap,$$@,$(GT_SIZE_SEED_$(1)))
endef

$(foreach n,$(GT_SIZES),$(eval $(call GT_SIZE_RULES,$(n))))

lint-gatetrack:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_gate $(GT_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_det_store $(GT_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_track_mgr $(GT_RTL)
	slang --top ovf_gate $(GT_RTL)
	slang --top ovf_track_mgr $(GT_RTL)
