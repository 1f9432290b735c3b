BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator

FMA_BUILD := $(BUILD)/fma
FMA_RTL := rtl/ovf_fma_mul.sv rtl/ovf_fma_lzc.sv rtl/ovf_fma.sv
FMA_VECTORS := $(FMA_BUILD)/vectors.txt
FMA_SIM := $(FMA_BUILD)/obj/Vtb_fma
FMA_SEED := 101

include dv/coverage/sim.mk

.PHONY: test-fma lint-fma depth-fma

test-fma: $(FMA_SIM) $(FMA_VECTORS)
	$(FMA_SIM) +vectors=$(FMA_VECTORS) | tee $(FMA_BUILD)/sim.log
	grep -q '^TEST PASSED' $(FMA_BUILD)/sim.log

$(FMA_VECTORS): dv/fma/gen_fma_vectors.py
	mkdir -p $(FMA_BUILD)
	$(PYTHON) $< $@.tmp
	mv $@.tmp $@

$(FMA_SIM): $(FMA_RTL) dv/fma/tb_fma.sv
	@mkdir -p $(FMA_BUILD)/obj
	$(call sim_sources,$@,$^)
	$(VERILATOR) --binary --timing --assert -Wno-fatal $(SIM_VFLAGS) -j 2 --top-module tb_fma \
	  -Mdir $(FMA_BUILD)/obj $(FMA_RTL) dv/fma/tb_fma.sv
	$(call sim_wrap,$@,$(FMA_SEED))

lint-fma:
	$(VERILATOR) --lint-only -Wall $(FMA_RTL)
	slang $(FMA_RTL)

# Gate levels per stage with structural prefix adders, in stage order
depth-fma:
	mkdir -p $(FMA_BUILD)
	yosys -q -l $(FMA_BUILD)/depth.log dv/fma/fma_depth.ys > /dev/null
	grep 'Longest topological path' $(FMA_BUILD)/depth.log
