BUILD ?= build
VERILATOR ?= verilator

GT_BUILD := $(BUILD)/gatetrack
GT_COMMON := rtl/ovf_pkg.sv rtl/ovf_gate_pkg.sv rtl/ovf_sram_1p.sv rtl/ovf_sram_2p.sv \
	rtl/ovf_fifo.sv rtl/ovf_prio_enc.sv
GT_DET_RTL := $(GT_COMMON) rtl/ovf_det_store.sv
GT_GATE_RTL := $(GT_DET_RTL) rtl/ovf_gate_birth.sv rtl/ovf_gate_scan.sv rtl/ovf_gate.sv
GT_TRACK_RTL := $(GT_COMMON) rtl/ovf_track_out.sv rtl/ovf_track_mgr.sv
GT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2

GT_TESTS := tb_det_store tb_gate tb_track

.PHONY: test-gatetrack lint-gatetrack

test-gatetrack: $(foreach t,$(GT_TESTS),$(GT_BUILD)/$(t).log)

$(GT_BUILD)/%.log: $(GT_BUILD)/%/sim
	$< > $@.part 2>&1 || { cat $@.part; exit 1; }
	cat $@.part
	grep -q '^TEST PASSED' $@.part
	mv $@.part $@

$(GT_BUILD)/tb_det_store/sim: $(GT_DET_RTL) dv/unit/tb_det_store.sv
	$(VERILATOR) $(GT_VFLAGS) --top-module tb_det_store -o sim -Mdir $(dir $@) $^

$(GT_BUILD)/tb_gate/sim: $(GT_GATE_RTL) dv/unit/tb_gate.sv
	$(VERILATOR) $(GT_VFLAGS) --top-module tb_gate -o sim -Mdir $(dir $@) $^

$(GT_BUILD)/tb_track/sim: $(GT_TRACK_RTL) dv/unit/tb_track.sv
	$(VERILATOR) $(GT_VFLAGS) --top-module tb_track -o sim -Mdir $(dir $@) $^

lint-gatetrack:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_gate $(GT_GATE_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_det_store $(GT_DET_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_track_mgr $(GT_TRACK_RTL)
	slang --top ovf_gate $(GT_GATE_RTL)
	slang --top ovf_track_mgr $(GT_TRACK_RTL)
