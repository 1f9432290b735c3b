# Smoke test of the range-Doppler AXI manager
BUILD ?= build
VERILATOR ?= verilator

RDP_AXI_BUILD := $(BUILD)/axi
RDP_AXI_SEEDS := 7 11 23 42 99
RDP_AXI_RTL := rtl/ovf_bus_pkg.sv rtl/ovf_pkg.sv rtl/ovf_sram_pkg.sv rtl/ovf_prio_enc.sv \
  rtl/ovf_rr_arb.sv rtl/ovf_fifo.sv rtl/ovf_sram_2p.sv rtl/rdp/ovf_rdp_pkg.sv \
  rtl/rdp/ovf_rdp_axi_split.sv rtl/rdp/ovf_rdp_axi_rd.sv rtl/rdp/ovf_rdp_axi_wr.sv \
  rtl/rdp/ovf_rdp_axi.sv
RDP_AXI_TB := dv/tb/ovf_tb_axi_mem.sv dv/rdp/axi/tb_rdp_axi.sv

.PHONY: test-rdp-axi

test-rdp-axi: $(foreach s,$(RDP_AXI_SEEDS),$(RDP_AXI_BUILD)/tb_rdp_axi_$(s).log)
	@for s in $(RDP_AXI_SEEDS); do \
	  grep -q '^TEST PASSED' $(RDP_AXI_BUILD)/tb_rdp_axi_$$s.log || { echo "seed $$s failed"; exit 1; }; \
	done
	@echo "test-rdp-axi passed"

$(RDP_AXI_BUILD)/tb/Vtb_rdp_axi: $(RDP_AXI_RTL) $(RDP_AXI_TB) dv/tb/ovf_tb_axi_draw.svh \
  dv/unit/ovf_tb_unit_common.svh
	@mkdir -p $(RDP_AXI_BUILD)/tb
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 -Idv/tb -Idv/unit \
	  --x-initial unique --x-assign unique --top-module tb_rdp_axi -Mdir $(RDP_AXI_BUILD)/tb \
	  $(RDP_AXI_RTL) $(RDP_AXI_TB)

$(RDP_AXI_BUILD)/tb_rdp_axi_%.log: $(RDP_AXI_BUILD)/tb/Vtb_rdp_axi
	$< +verilator+rand+reset+2 +verilator+seed+$* +seed=$* > $@.tmp; status=$$?; cat $@.tmp; \
	  mv $@.tmp $@; exit $$status
