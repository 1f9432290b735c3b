BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator

RDP_FFT_BUILD := $(BUILD)/model/fft
RDP_FFT_SIZES := 256 512 1024
RDP_FFT_SEED := 211
RDP_FFT_VFLAGS := --binary --timing --assert -Wno-fatal -j 2 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
RDP_FFT_RTL = $(filter %.sv,$(shell cat rtl/ovf_common.f)) rtl/rdp/ovf_rdp_pkg.sv \
  rtl/rdp/ovf_rdp_twiddle_pkg.sv $(sort $(wildcard rtl/rdp/ovf_rdp_fft_*.sv)) rtl/rdp/ovf_rdp_fft.sv
RDP_FFT_SIM := $(RDP_FFT_BUILD)/obj/Vtb_rdp_fft_builds

.PHONY: test-rdp-fft $(addprefix test-rdp-fft-,$(RDP_FFT_SIZES))
.PRECIOUS: $(RDP_FFT_BUILD)/%/stimulus.txt

test-rdp-fft: $(addprefix test-rdp-fft-,$(RDP_FFT_SIZES))
	@echo "test-rdp-fft passed"

# One simulator holds the three builds and runs the one named by +max_fft.
# Each run is followed by the accuracy check of its outputs.
$(addprefix test-rdp-fft-,$(RDP_FFT_SIZES)): test-rdp-fft-%: $(RDP_FFT_SIM) \
  $(RDP_FFT_BUILD)/%/stimulus.txt
	nice $(RDP_FFT_SIM) +verilator+rand+reset+2 +verilator+seed+$(RDP_FFT_SEED) +max_fft=$* \
	  +stimulus=$(RDP_FFT_BUILD)/$*/stimulus.txt +results=$(RDP_FFT_BUILD)/$*/results.txt \
	  > $(RDP_FFT_BUILD)/$*/sim.log 2>&1; status=$$?; cat $(RDP_FFT_BUILD)/$*/sim.log; exit $$status
	grep -q '^TEST PASSED' $(RDP_FFT_BUILD)/$*/sim.log
	$(PYTHON) dv/rdp/fft/fft_vectors.py check --max-fft $* --dir $(RDP_FFT_BUILD)/$*

$(RDP_FFT_BUILD)/%/stimulus.txt: dv/rdp/fft/fft_vectors.py dv/rdp/model/rdp_model.py
	$(PYTHON) dv/rdp/fft/fft_vectors.py generate --max-fft $* --seed $(RDP_FFT_SEED) \
	  --dir $(RDP_FFT_BUILD)/$*

$(RDP_FFT_SIM): $(RDP_FFT_RTL) dv/rdp/fft/tb_rdp_fft.sv dv/rdp/fft/tb_rdp_fft_builds.sv
	@mkdir -p $(dir $@)
	nice $(VERILATOR) $(RDP_FFT_VFLAGS) --top-module tb_rdp_fft_builds -Mdir $(dir $@) \
	  $(RDP_FFT_RTL) dv/rdp/fft/tb_rdp_fft.sv dv/rdp/fft/tb_rdp_fft_builds.sv
