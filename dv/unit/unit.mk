BUILD ?= build
VERILATOR ?= verilator

HOST_BUILD  := $(BUILD)/host

include dv/coverage/sim.mk
HOST_VFLAGS := --binary --timing --assert -Wno-fatal $(SIM_VFLAGS) -j 2 -Idv/unit \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
HOST_INCS   := dv/unit/ovf_tb_unit_common.svh

HOST_COMMON := $(OVF_COMMON) rtl/ovf_pkg.sv
HOST_RTL_tb_axi_mgr      := $(HOST_COMMON) rtl/ovf_axi_issue.sv rtl/ovf_axi_resp.sv rtl/ovf_axi_rd.sv \
  rtl/ovf_axi_wr.sv rtl/ovf_axi_mgr.sv
HOST_RTL_tb_client_queue := $(HOST_COMMON) rtl/ovf_client_queue.sv
HOST_RTL_tb_part_guard   := $(HOST_COMMON) rtl/ovf_part_guard.sv
HOST_RTL_tb_apb_regs     := $(HOST_COMMON) rtl/ovf_apb_regs.sv
HOST_RTL_tb_sram         := $(OVF_COMMON)
HOST_RTL_tb_gate_birth   := rtl/ovf_bus_pkg.sv rtl/ovf_pkg.sv rtl/ovf_prio_enc.sv rtl/ovf_gate_birth.sv

HOST_BIRTH_SIZES := 300 256 280 1000
HOST_TESTS := tb_axi_mgr tb_client_queue tb_part_guard tb_apb_regs tb_sram tb_sram_macro \
  $(foreach n,$(HOST_BIRTH_SIZES),tb_gate_birth_$(n))

# Seeds of the random initial state
HOST_SEED_tb_axi_mgr      := 111
HOST_SEED_tb_client_queue := 112
HOST_SEED_tb_part_guard   := 113
HOST_SEED_tb_apb_regs     := 114
HOST_SEED_tb_sram         := 115
HOST_SEED_tb_sram_macro   := 116
HOST_SEED_tb_gate_birth_300 := 117
HOST_SEED_tb_gate_birth_256 := 118
HOST_SEED_tb_gate_birth_280 := 119
HOST_SEED_tb_gate_birth_1000 := 120

# The macro test runs the RAM testbench on the PDK's functional SRAM models
HOST_SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
HOST_MACRO_FILES = $(wildcard $(HOST_SRAM_MODELS)/RM_IHPSG13_1P_*_c2_bm_bist.v) \
  $(wildcard $(HOST_SRAM_MODELS)/RM_IHPSG13_2P_*_c2_bm_bist.v) \
  $(HOST_SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(HOST_SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

.PHONY: test-unit

test-unit: $(foreach t,$(HOST_TESTS),$(HOST_BUILD)/$(t).log)
	@for t in $(HOST_TESTS); do \
	  grep -q '^TEST PASSED' $(HOST_BUILD)/$$t.log || { echo "$$t failed"; exit 1; }; \
	done
	@echo "test-unit passed"

# One simulator and one log per testbench
define HOST_TEST_RULES
$(HOST_BUILD)/$(1)/V$(1): $(HOST_RTL_$(1)) dv/unit/$(1).sv $(HOST_INCS)
	@mkdir -p $(HOST_BUILD)/$(1)
	$$(call sim_sources,$$@,$$^)
	$(VERILATOR) $(HOST_VFLAGS) --top-module $(1) -Mdir $(HOST_BUILD)/$(1) $$(filter %.sv,$$^)
	$$(call sim_wrap,$$@,$(HOST_SEED_$(1)))

$(HOST_BUILD)/$(1).log: $(HOST_BUILD)/$(1)/V$(1)
	$$< > $$@.tmp; status=$$$$?; cat $$@.tmp; mv $$@.tmp $$@; exit $$$$status
endef

$(foreach t,$(filter-out tb_sram_macro tb_gate_birth_%,$(HOST_TESTS)),$(eval $(call HOST_TEST_RULES,$(t))))

# The birth search is built with partial last groups of 32 detections and
# without one
define HOST_BIRTH_RULES
$(HOST_BUILD)/tb_gate_birth_$(1)/Vtb_gate_birth: $(HOST_RTL_tb_gate_birth) dv/unit/tb_gate_birth.sv \
  $(HOST_INCS)
	@mkdir -p $(HOST_BUILD)/tb_gate_birth_$(1)
	$$(call sim_sources,$$@,$$^)
	$(VERILATOR) $(HOST_VFLAGS) --top-module tb_gate_birth -GDetections=$(1) \
	  -Mdir $(HOST_BUILD)/tb_gate_birth_$(1) $$(filter %.sv,$$^)
	$$(call sim_wrap,$$@,$(HOST_SEED_tb_gate_birth_$(1)))

$(HOST_BUILD)/tb_gate_birth_$(1).log: $(HOST_BUILD)/tb_gate_birth_$(1)/Vtb_gate_birth
	$$< > $$@.tmp; status=$$$$?; cat $$@.tmp; mv $$@.tmp $$@; exit $$$$status
endef

$(foreach n,$(HOST_BIRTH_SIZES),$(eval $(call HOST_BIRTH_RULES,$(n))))

$(HOST_BUILD)/tb_sram_macro/Vtb_sram: $(HOST_RTL_tb_sram) dv/unit/tb_sram.sv $(HOST_INCS)
	@test -f $(HOST_SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	  || { echo "SRAM models not found under PDK_ROOT"; exit 1; }
	@mkdir -p $(HOST_BUILD)/tb_sram_macro
	$(call sim_sources,$@,$^)
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style $(SIM_VFLAGS) -j 2 -Idv/unit \
	  --top-module tb_sram -Mdir $(HOST_BUILD)/tb_sram_macro +define+SYNTHESIS +define+FUNCTIONAL \
	  $(filter %.sv,$^) $(HOST_MACRO_FILES)
	$(call sim_wrap,$@,$(HOST_SEED_tb_sram_macro))

$(HOST_BUILD)/tb_sram_macro.log: $(HOST_BUILD)/tb_sram_macro/Vtb_sram
	$< > $@.tmp; status=$$?; cat $@.tmp; mv $@.tmp $@; exit $$status
