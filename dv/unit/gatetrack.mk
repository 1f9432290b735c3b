BUILD ?= build
VERILATOR ?= verilator

# The three testbenches share one simulator, so the C++ is compiled once.
# Generated C++ is built at -O1, which halves the build time and still runs
# the tests in well under a second.
GT_BUILD ?= $(BUILD)/gatetrack
GT_RTL := rtl/ovf_pkg.sv rtl/ovf_gate_pkg.sv rtl/ovf_sram_pkg.sv rtl/ovf_sram_1p.sv \
	rtl/ovf_sram_2p.sv rtl/ovf_sram_decode.sv rtl/ovf_sram_tiles.sv \
	rtl/ovf_fifo.sv rtl/ovf_prio_enc.sv rtl/ovf_det_store.sv rtl/ovf_gate_birth.sv \
	rtl/ovf_gate_scan.sv rtl/ovf_gate_cand.sv rtl/ovf_gate_match.sv rtl/ovf_gate_slots.sv \
	rtl/ovf_gate_port.sv \
	rtl/ovf_gate.sv rtl/ovf_track_out.sv rtl/ovf_track_finish.sv rtl/ovf_track_mgr.sv
GT_TB := dv/unit/tb_f32_pkg.sv dv/unit/tb_det_store.sv dv/unit/tb_gate.sv dv/unit/tb_track.sv \
	dv/unit/tb_gatetrack.sv
GT_TESTS := tb_det_store tb_gate tb_track
GT_SEED := 131

include dv/coverage/sim.mk

GT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(SIM_VFLAGS) -j 2 \
	-MAKEFLAGS OPT_FAST=-O1

.PHONY: test-gatetrack lint-gatetrack

test-gatetrack: $(GT_BUILD)/tb_gatetrack.log

$(GT_BUILD)/tb_gatetrack.log: $(GT_BUILD)/sim/sim
	$< > $@.part 2>&1; status=$$?; cat $@.part; [ $$status -eq 0 ] || exit 1; \
	for t in $(GT_TESTS); do grep -q "^TEST PASSED $$t" $@.part || { echo "$$t failed"; exit 1; }; done; \
	! grep -q '^TEST FAILED' $@.part
	mv $@.part $@

$(GT_BUILD)/sim/sim: $(GT_RTL) $(GT_TB)
	@mkdir -p $(dir $@)
	$(call sim_sources,$@,$^)
	$(VERILATOR) $(GT_VFLAGS) --top-module tb_gatetrack -o sim -Mdir $(dir $@) $^
	$(call sim_wrap,$@,$(GT_SEED))

lint-gatetrack:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_gate $(GT_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_det_store $(GT_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_track_mgr $(GT_RTL)
	slang --top ovf_gate $(GT_RTL)
	slang --top ovf_track_mgr $(GT_RTL)
