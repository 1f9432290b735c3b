# Gate matching against the greedy reference, on pair sets drawn by the
# reference's generator.
GM_BUILD   ?= $(BUILD)/gate_match
GM_RTL_DIR ?= rtl
GM_SETS    ?= 400
GM_SEED    ?= 1
GM_SIM_SEED := 132
GM_RTL     := $(OVF_COMMON) $(addprefix $(GM_RTL_DIR)/,ovf_pkg.sv ovf_gate_pkg.sv ovf_gate_birth.sv \
	ovf_gate_match.sv)

include dv/coverage/sim.mk

GM_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(SIM_VFLAGS) -j 2 \
	-MAKEFLAGS OPT_FAST=-O1

.PHONY: test-gate-match

test-gate-match: $(GM_BUILD)/sim/Vtb_gate_match
	$(PYTHON) dv/model/assoc_ref.py --self-test --seed $(GM_SEED) --count $(GM_SETS) \
	  --vectors $(GM_BUILD)/gate_match.vec
	$< +VECTORS=$(GM_BUILD)/gate_match.vec > $(GM_BUILD)/tb_gate_match.log 2>&1; \
	  status=$$?; cat $(GM_BUILD)/tb_gate_match.log; [ $$status -eq 0 ] && \
	  grep -q '^TEST PASSED tb_gate_match' $(GM_BUILD)/tb_gate_match.log

$(GM_BUILD)/sim/Vtb_gate_match: $(GM_RTL) dv/unit/tb_gate_match.sv
	$(call sim_sources,$@,$^)
	$(VERILATOR) $(GM_VFLAGS) --top-module tb_gate_match -Mdir $(dir $@) $^
	$(call sim_wrap,$@,$(GM_SIM_SEED))
