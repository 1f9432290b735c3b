BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator

ENGINE_BUILD := $(BUILD)/engine
ENGINE_RTL := rtl/ovf_pkg.sv rtl/ovf_fma_mul.sv rtl/ovf_fma_lzc.sv rtl/ovf_fma.sv \
  rtl/ovf_lane.sv rtl/ovf_ucode_rom.sv rtl/ovf_useq.sv rtl/ovf_mx_engine.sv
ENGINE_CMD := $(ENGINE_BUILD)/engine.cmd
ENGINE_SIM := $(ENGINE_BUILD)/obj/Vtb_engine

.PHONY: test-engine lint-engine

# One run with a free track port for the cycle report, one with backpressure
test-engine: $(ENGINE_SIM) $(ENGINE_CMD)
	$(PYTHON) scripts/ucode_asm.py --check
	$(ENGINE_SIM) +cmd=$(ENGINE_CMD) +stall=0 | tee $(ENGINE_BUILD)/sim.log
	grep -q '^PASSED' $(ENGINE_BUILD)/sim.log
	$(ENGINE_SIM) +cmd=$(ENGINE_CMD) +stall=30 | tee $(ENGINE_BUILD)/sim_stall.log
	grep -q '^PASSED' $(ENGINE_BUILD)/sim_stall.log

$(ENGINE_CMD): dv/engine/engine_ref.py
	mkdir -p $(ENGINE_BUILD)
	$(PYTHON) $< $@.tmp
	mv $@.tmp $@

$(ENGINE_SIM): $(ENGINE_RTL) dv/engine/tb_engine.sv dv/engine/engine_dpi.c
	mkdir -p $(ENGINE_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_engine \
	  -Mdir $(ENGINE_BUILD)/obj $(ENGINE_RTL) dv/engine/tb_engine.sv $(abspath dv/engine/engine_dpi.c)

lint-engine:
	$(PYTHON) scripts/ucode_asm.py --check
	$(VERILATOR) --lint-only -Wall --top-module ovf_mx_engine dv/engine/engine.vlt $(ENGINE_RTL)
	slang --top ovf_mx_engine $(ENGINE_RTL)
