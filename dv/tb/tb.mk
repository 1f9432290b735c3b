# Top-level testbench: build with Verilator and run command files.

BUILD   ?= build
TB_DIR  := $(BUILD)/tb
TB_JOBS ?= 2
TB_MAX_CYCLES ?= 2000000

# Builds by name. The default build goes to $(TB_DIR)/obj, any other to
# $(TB_DIR)/<name>/obj. Another build can be added with TB_PARAMS_<name>.
TB_VARIANT        ?= default
TB_PARAMS_default :=
TB_PARAMS_min     := -GClients=1 -GTracks=64 -GDetections=256
TB_PARAMS_mixed   := -GClients=4 -GTracks=64 -GDetections=256
TB_PARAMS_odd     := -GClients=3 -GTracks=100 -GDetections=300

# Seeds of the random initial state, one per build
TB_SEED_default := 201
TB_SEED_min     := 202
TB_SEED_mixed   := 203
TB_SEED_odd     := 204

include dv/coverage/sim.mk

# The core file list when it exists, else the packages in dependency order
# and a library search of TB_RTL_DIR. TB_DUT may name a stand-in ovf_top.
TB_RTL_DIR  ?= rtl
TB_RTL_LIST ?= $(wildcard $(TB_RTL_DIR)/ovf_core.f)
TB_RTL_PKGS ?= $(addprefix $(TB_RTL_DIR)/,ovf_bus_pkg.sv ovf_pkg.sv ovf_meas_pkg.sv ovf_meas_table_pkg.sv \
	ovf_meas_ucode_pkg.sv ovf_gate_pkg.sv)
TB_DUT      ?=
TB_RTL      := $(if $(TB_DUT),$(TB_RTL_DIR)/ovf_bus_pkg.sv $(TB_RTL_DIR)/ovf_pkg.sv $(TB_DUT), \
	$(if $(TB_RTL_LIST),-f $(TB_RTL_LIST),$(wildcard $(TB_RTL_PKGS))))
TB_SRCS     := dv/tb/ovf_tb_apb.sv dv/tb/ovf_tb_axi_mem.sv dv/tb/ovf_tb_check.sv \
	dv/tb/ovf_tb_top.sv dv/tb/ovf_tb_cover.sv dv/perf/ovf_step_probe.sv
TB_INCS     := dv/tb/ovf_tb_axi_draw.svh

TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(SIM_VFLAGS) \
	--timescale 1ns/1ps --top-module ovf_tb_top -y $(TB_RTL_DIR) -Idv/tb -j $(TB_JOBS)

tb_obj = $(if $(filter default,$(1)),$(TB_DIR)/obj,$(TB_DIR)/$(1)/obj)
tb_bin = $(call tb_obj,$(1))/Vovf_tb_top
tb_log = $(if $(filter default,$(1)),$(TB_DIR),$(TB_DIR)/$(1))
TB_BIN := $(call tb_bin,$(TB_VARIANT))
TB_DEPS := $(TB_SRCS) $(TB_INCS) $(wildcard $(TB_RTL_DIR)/*.sv $(TB_RTL_DIR)/*.f) $(TB_DUT)

TB_HOST_CMDS     := $(sort $(wildcard dv/tests/cases/host/*.cmd))
TB_HOST_MIN_CMDS := $(sort $(wildcard dv/tests/cases/host/min/*.cmd))

# $(1) build name
define tb_verilate
	@mkdir -p $(call tb_obj,$(1))
	$(call sim_sources,$(call tb_bin,$(1)),$(TB_DEPS))
	verilator $(TB_VFLAGS) -Mdir $(call tb_obj,$(1)) $(TB_PARAMS_$(1)) $(TB_RTL) $(TB_SRCS)
	$(call sim_wrap,$(call tb_bin,$(1)),$(TB_SEED_$(1)))
endef

.PHONY: tb-build tb-run test-host

tb-build: $(TB_BIN)

$(TB_DIR)/obj/Vovf_tb_top: $(TB_DEPS)
	$(call tb_verilate,default)

$(TB_DIR)/%/obj/Vovf_tb_top: $(TB_DEPS)
	$(call tb_verilate,$*)

# One command file: make tb-run CMD=<file> [TB_VARIANT=<build>]
tb-run: $(TB_BIN)
	@test -n "$(CMD)" || { echo "FAIL tb-run needs CMD=<file>"; exit 1; }
	$(TB_BIN) +CMD=$(CMD) +LOG=$(call tb_log,$(TB_VARIANT))/$(notdir $(basename $(CMD))).log \
	  +MAX_CYCLES=$(TB_MAX_CYCLES)

# Runs every command file of one build and fails on any failure.
# $(1) build name, $(2) command files
tb_run_all = ( \
	test -n "$(2)" || { echo "FAIL no command files for build $(1)"; exit 1; }; \
	mkdir -p $(call tb_log,$(1))/host; \
	pass=0; fail=0; \
	for cmd in $(2); do \
	  name=$$(basename $$cmd .cmd); \
	  log=$(call tb_log,$(1))/host/$$name.log; \
	  rm -f $$log; \
	  if $(call tb_bin,$(1)) +CMD=$$cmd +LOG=$$log +MAX_CYCLES=$(TB_MAX_CYCLES) \
	       > $(call tb_log,$(1))/host/$$name.out 2>&1 && grep -qx PASS $$log; then \
	    pass=$$((pass + 1)); echo "PASS $(1) $$name"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $(1) $$name"; \
	    grep '^FAIL' $$log 2>/dev/null | head -5; \
	    grep -v '^-' $(call tb_log,$(1))/host/$$name.out | tail -3; \
	  fi; \
	done; \
	echo "test-host $(1): $$pass passed, $$fail failed"; \
	test $$fail -eq 0 )

test-host: $(call tb_bin,default) $(call tb_bin,min)
	@rc=0; \
	$(call tb_run_all,default,$(TB_HOST_CMDS)) || rc=1; \
	$(call tb_run_all,min,$(TB_HOST_MIN_CMDS)) || rc=1; \
	exit $$rc
