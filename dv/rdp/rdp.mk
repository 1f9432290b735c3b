# Range-Doppler engine builds: lint and structural elaboration.
RDP_BUILDS       := default small large
RDP_TOP_default  := ovf_rdp_top
RDP_TOP_small    := ovf_rdp_build_small
RDP_TOP_large    := ovf_rdp_build_large
RDP_LIST_default := rtl/rdp/ovf_rdp.f
RDP_LIST_small   := rtl/rdp/ovf_rdp_small.f
RDP_LIST_large   := rtl/rdp/ovf_rdp_large.f

RDP_LINT := $(addprefix lint-rdp-,$(RDP_BUILDS))
RDP_ELAB := $(addprefix elab-rdp-,$(RDP_BUILDS))

# Phony, so that the tracker's lint-% and elab-% rules never stand in
.PHONY: lint-rdp lint-rdp-twiddle elab-rdp $(RDP_LINT) $(RDP_ELAB)

lint-rdp: $(RDP_LINT) lint-rdp-twiddle
elab-rdp: $(RDP_ELAB)

$(RDP_LINT): lint-rdp-%:
	$(VERILATOR) --lint-only -Wall --top-module $(RDP_TOP_$*) rtl/rdp/ovf_rdp_lint.vlt \
	  -f $(RDP_LIST_$*)
	$(SLANG) -q -Werror --top $(RDP_TOP_$*) -f $(RDP_LIST_$*)

$(RDP_ELAB): elab-rdp-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $(RDP_TOP_$*) $(RDP_LIST_$*) $(BUILD)/elab/rdp_$*.log

lint-rdp-twiddle:
	$(PYTHON) scripts/rdp_twiddle.py --check
