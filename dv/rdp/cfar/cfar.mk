BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator

RDP_CFAR_BUILD := $(BUILD)/model/cfar
RDP_CFAR_BUILDS := 256 512 1024
RDP_CFAR_DOPPLER_256 := 64
RDP_CFAR_DOPPLER_512 := 256
RDP_CFAR_DOPPLER_1024 := 256
RDP_CFAR_SEED := 223
RDP_CFAR_VFLAGS := --binary --timing --assert -Wno-fatal -j 2 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
RDP_CFAR_RTL = $(filter %.sv,$(shell cat rtl/ovf_common.f)) rtl/rdp/ovf_rdp_pkg.sv \
  $(sort $(wildcard rtl/rdp/ovf_rdp_cfar_*.sv)) rtl/rdp/ovf_rdp_cfar.sv
RDP_CFAR_TB := dv/rdp/cfar/tb_rdp_cfar.sv dv/rdp/cfar/tb_rdp_cfar_builds.sv
RDP_CFAR_SIM := $(RDP_CFAR_BUILD)/obj/Vtb_rdp_cfar_builds

.PHONY: test-rdp-cfar $(addprefix test-rdp-cfar-,$(RDP_CFAR_BUILDS))
.PRECIOUS: $(RDP_CFAR_BUILD)/%/stimulus.txt

test-rdp-cfar: $(addprefix test-rdp-cfar-,$(RDP_CFAR_BUILDS))
	@echo "test-rdp-cfar passed"

# One simulator holds the three builds and runs the one named by +max_range
$(addprefix test-rdp-cfar-,$(RDP_CFAR_BUILDS)): test-rdp-cfar-%: $(RDP_CFAR_SIM) \
  $(RDP_CFAR_BUILD)/%/stimulus.txt
	nice $(RDP_CFAR_SIM) +verilator+rand+reset+2 +verilator+seed+$(RDP_CFAR_SEED) +max_range=$* \
	  +stimulus=$(RDP_CFAR_BUILD)/$*/stimulus.txt > $(RDP_CFAR_BUILD)/$*/sim.log 2>&1; \
	  status=$$?; cat $(RDP_CFAR_BUILD)/$*/sim.log; exit $$status
	grep -q '^TEST PASSED' $(RDP_CFAR_BUILD)/$*/sim.log

$(RDP_CFAR_BUILD)/%/stimulus.txt: dv/rdp/cfar/cfar_vectors.py dv/rdp/model/rdp_model.py
	$(PYTHON) dv/rdp/cfar/cfar_vectors.py --max-r $* --max-c $(RDP_CFAR_DOPPLER_$*) \
	  --seed $(RDP_CFAR_SEED) --dir $(RDP_CFAR_BUILD)/$*

$(RDP_CFAR_SIM): $(RDP_CFAR_RTL) $(RDP_CFAR_TB)
	@mkdir -p $(dir $@)
	nice $(VERILATOR) $(RDP_CFAR_VFLAGS) --top-module tb_rdp_cfar_builds -Mdir $(dir $@) \
	  $(RDP_CFAR_RTL) $(RDP_CFAR_TB)
