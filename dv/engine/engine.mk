BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator

ENGINE_BUILD := $(BUILD)/engine
ENGINE_RTL := rtl/ovf_bus_pkg.sv rtl/ovf_pkg.sv rtl/ovf_fma_mul.sv rtl/ovf_fma_lzc.sv rtl/ovf_fma.sv \
  rtl/ovf_lane.sv rtl/ovf_ucode_rom.sv rtl/ovf_useq.sv rtl/ovf_mx_engine.sv
ENGINE_CMD := $(ENGINE_BUILD)/engine.cmd
ENGINE_SIM := $(ENGINE_BUILD)/obj/Vtb_engine
ENGINE_SEED := 103

include dv/coverage/sim.mk

.PHONY: test-engine lint-engine

# Cycle figures come from the first run (calls at their latency limits), the
# unit's own latencies, a gate that refills its latches at once and a gate that
# fills the second latch set ahead of the acknowledge, once at its full pace and
# once with random pauses and no residual latency. The last run holds the track
# port off in 30% of the cycles. Commas separate the arguments of a run.
ENGINE_RUNS := limits:+stall=0 unit:+unit_latency fast:+fast_gate ahead:+ahead \
  ahead_random:+ahead=2,+fast_gate stall:+stall=30

test-engine: $(ENGINE_SIM) $(ENGINE_CMD)
	$(PYTHON) scripts/ucode_asm.py --check
	@set -e; for run in $(ENGINE_RUNS); do \
	  name=$${run%%:*}; \
	  $(ENGINE_SIM) +cmd=$(ENGINE_CMD) $$(echo $${run#*:} | tr , ' ') > $(ENGINE_BUILD)/sim_$$name.log || true; \
	  echo "== $$name"; grep -E '^(calls|cycles|engine|ERROR|PASSED)|Fatal|Assert' \
	    $(ENGINE_BUILD)/sim_$$name.log || true; \
	  grep -q '^PASSED' $(ENGINE_BUILD)/sim_$$name.log; \
	done

$(ENGINE_CMD): dv/engine/engine_ref.py
	mkdir -p $(ENGINE_BUILD)
	$(PYTHON) $< $@.tmp
	mv $@.tmp $@

$(ENGINE_SIM): $(ENGINE_RTL) dv/engine/tb_engine.sv dv/engine/engine_dpi.c
	mkdir -p $(ENGINE_BUILD)
	$(call sim_sources,$@,$^)
	$(VERILATOR) --binary --timing --assert -Wno-fatal $(SIM_VFLAGS) -j 2 --top-module tb_engine \
	  -Mdir $(ENGINE_BUILD)/obj $(ENGINE_RTL) dv/engine/tb_engine.sv $(abspath dv/engine/engine_dpi.c)
	$(call sim_wrap,$@,$(ENGINE_SEED))

lint-engine:
	$(PYTHON) scripts/ucode_asm.py --check
	$(VERILATOR) --lint-only -Wall --top-module ovf_mx_engine dv/engine/engine.vlt $(ENGINE_RTL)
	slang --top ovf_mx_engine $(ENGINE_RTL)
