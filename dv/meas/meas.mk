BUILD ?= build
MEAS_BUILD := $(BUILD)/meas
MEAS_SEED  := 102

include dv/coverage/sim.mk

MEAS_RTL := rtl/ovf_bus_pkg.sv rtl/ovf_pkg.sv rtl/ovf_meas_pkg.sv rtl/ovf_meas_table_pkg.sv \
  rtl/ovf_meas_ucode_pkg.sv rtl/ovf_meas_xmul.sv rtl/ovf_meas_xadd.sv \
  rtl/ovf_meas_recip.sv rtl/ovf_meas_octant.sv rtl/ovf_meas_reduce.sv \
  rtl/ovf_meas_pack.sv rtl/ovf_meas_fadd.sv rtl/ovf_meas_residual.sv rtl/ovf_meas.sv

.PHONY: test-meas lint-meas meas-gen

test-meas: $(MEAS_BUILD)/obj/Vovf_meas_tb
	python3 dv/meas/meas_ref.py $(MEAS_BUILD)
	$(MEAS_BUILD)/obj/Vovf_meas_tb +dir=$(MEAS_BUILD)

$(MEAS_BUILD)/obj/Vovf_meas_tb: $(MEAS_RTL) dv/meas/ovf_meas_tb.sv
	mkdir -p $(MEAS_BUILD)
	$(call sim_sources,$@,$^)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(SIM_VFLAGS) -j 2 \
	  --top-module ovf_meas_tb --Mdir $(MEAS_BUILD)/obj $(MEAS_RTL) dv/meas/ovf_meas_tb.sv
	$(call sim_wrap,$@,$(MEAS_SEED))

lint-meas:
	python3 scripts/meas_tables.py --check
	python3 scripts/meas_ucode.py --check
	verilator --lint-only -Wall --top-module ovf_meas rtl/ovf_lint.vlt $(MEAS_RTL)
	slang --top ovf_meas $(MEAS_RTL)

# Regenerates the committed tables and micro-program
meas-gen:
	python3 scripts/meas_tables.py
	python3 scripts/meas_ucode.py
