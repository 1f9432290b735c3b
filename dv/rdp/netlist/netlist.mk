BUILD ?= build
VERILATOR ?= verilator
YOSYS ?= yosys

# Each arithmetic unit of the range-Doppler engine is simulated against its
# netlist from a generic synthesis, since RTL simulation cannot show where the
# synthesis front end reads the RTL differently.
RDP_NETLIST_BUILD := $(BUILD)/rdp_netlist
RDP_NETLIST_UNITS := butterfly twiddle
RDP_NETLIST_TOP_butterfly := ovf_rdp_fft_butterfly
RDP_NETLIST_RTL_butterfly := rtl/rdp/ovf_rdp_pkg.sv rtl/rdp/ovf_rdp_fft_butterfly.sv
RDP_NETLIST_TOP_twiddle := ovf_rdp_fft_twiddle
RDP_NETLIST_RTL_twiddle := rtl/rdp/ovf_rdp_pkg.sv rtl/rdp/ovf_rdp_twiddle_pkg.sv \
  rtl/rdp/ovf_rdp_fft_twiddle.sv
# The full quarter-wave table
RDP_NETLIST_PARAMS_twiddle := Log=8
RDP_NETLIST_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -j 2 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Same front end and read_slang options as the synthesis flow
RDP_NETLIST_SLANG := -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions

.PHONY: test-rdp-netlist $(addprefix test-rdp-netlist-,$(RDP_NETLIST_UNITS))

test-rdp-netlist: $(addprefix test-rdp-netlist-,$(RDP_NETLIST_UNITS))
	@echo "test-rdp-netlist passed"

# Per unit: netlist, simulator and run. A failed synthesis leaves no netlist.
define RDP_NETLIST_RULES
$(RDP_NETLIST_BUILD)/$(1)/netlist.v: $(RDP_NETLIST_RTL_$(1)) dv/rdp/netlist/netlist.mk
	@mkdir -p $(RDP_NETLIST_BUILD)/$(1)
	@rm -f $$@
	nice $(YOSYS) -q -l $(RDP_NETLIST_BUILD)/$(1)/yosys.log \
	  -p "read_slang $(RDP_NETLIST_SLANG) --top $(RDP_NETLIST_TOP_$(1)) \
	  $(addprefix -G ,$(RDP_NETLIST_PARAMS_$(1))) $(RDP_NETLIST_RTL_$(1)); \
	  synth -flatten -top $(RDP_NETLIST_TOP_$(1)); rename -top $(RDP_NETLIST_TOP_$(1))_netlist; \
	  write_verilog -noattr $$@.tmp" > /dev/null || { tail -n 20 $(RDP_NETLIST_BUILD)/$(1)/yosys.log; \
	  echo "FAIL no netlist of $(RDP_NETLIST_TOP_$(1))"; rm -f $$@.tmp; exit 1; }
	mv $$@.tmp $$@

$(RDP_NETLIST_BUILD)/$(1)/obj/Vtb_rdp_netlist_$(1): $(RDP_NETLIST_RTL_$(1)) \
  $(RDP_NETLIST_BUILD)/$(1)/netlist.v dv/rdp/netlist/tb_rdp_netlist_$(1).sv
	@mkdir -p $(RDP_NETLIST_BUILD)/$(1)/obj
	nice $(VERILATOR) $(RDP_NETLIST_VFLAGS) --top-module tb_rdp_netlist_$(1) \
	  $(addprefix -G,$(RDP_NETLIST_PARAMS_$(1))) -Mdir $(RDP_NETLIST_BUILD)/$(1)/obj $$^

test-rdp-netlist-$(1): $(RDP_NETLIST_BUILD)/$(1)/obj/Vtb_rdp_netlist_$(1)
	nice $$< > $(RDP_NETLIST_BUILD)/$(1)/sim.log 2>&1; status=$$$$?; \
	  cat $(RDP_NETLIST_BUILD)/$(1)/sim.log; exit $$$$status
	grep -q '^TEST PASSED' $(RDP_NETLIST_BUILD)/$(1)/sim.log
endef

$(foreach u,$(RDP_NETLIST_UNITS),$(eval $(call RDP_NETLIST_RULES,$(u))))
