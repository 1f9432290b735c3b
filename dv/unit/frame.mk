BUILD ?= build
VERILATOR ?= verilator

FRAME_BUILD := $(BUILD)/frame
FRAME_SEED_tb_sched := 121
FRAME_SEED_tb_frame := 122
FRAME_SEED_tb_det_store := 123

include dv/coverage/sim.mk

FRAME_VFLAGS := --binary --timing --assert -Wno-fatal $(SIM_VFLAGS) -j 2 -Irtl -Idv/unit

SCHED_RTL := rtl/ovf_bus_pkg.sv rtl/ovf_pkg.sv rtl/ovf_sched.sv
FRAME_RTL := rtl/ovf_bus_pkg.sv rtl/ovf_pkg.sv rtl/ovf_prio_enc.sv rtl/ovf_frame_rd.sv \
  rtl/ovf_frame_check.sv rtl/ovf_frame_next.sv rtl/ovf_frame_walk.sv rtl/ovf_frame_end.sv \
  rtl/ovf_frame_load.sv rtl/ovf_frame_run.sv rtl/ovf_frame_ctl.sv
STORE_RTL := $(OVF_COMMON) rtl/ovf_pkg.sv rtl/ovf_gate_pkg.sv rtl/ovf_det_store.sv

FRAME_TESTS := tb_sched tb_frame tb_det_store

.PHONY: test-frame test-det-store lint-frame formal-sched

test-frame: $(foreach t,$(FRAME_TESTS),$(FRAME_BUILD)/$(t).log)
	@for t in $(FRAME_TESTS); do \
	  grep -q '^TEST PASSED' $(FRAME_BUILD)/$$t.log || { echo "$$t failed"; exit 1; }; \
	done
	@echo "test-frame passed"

test-det-store: $(FRAME_BUILD)/tb_det_store.log
	@grep -q '^TEST PASSED' $< || { echo "tb_det_store failed"; exit 1; }

$(FRAME_BUILD)/tb_sched.log: $(FRAME_BUILD)/tb_sched/Vtb_sched
	$< > $@.tmp; status=$$?; cat $@.tmp; mv $@.tmp $@; exit $$status

$(FRAME_BUILD)/tb_frame.log: $(FRAME_BUILD)/tb_frame/Vtb_frame
	$< > $@.tmp; status=$$?; cat $@.tmp; mv $@.tmp $@; exit $$status

$(FRAME_BUILD)/tb_sched/Vtb_sched: $(SCHED_RTL) dv/unit/tb_sched.sv
	@mkdir -p $(dir $@)
	$(call sim_sources,$@,$^)
	$(VERILATOR) $(FRAME_VFLAGS) --top-module tb_sched -Mdir $(dir $@) $^
	$(call sim_wrap,$@,$(FRAME_SEED_tb_sched))

$(FRAME_BUILD)/tb_det_store.log: $(FRAME_BUILD)/tb_det_store/Vtb_det_store
	$< > $@.tmp; status=$$?; cat $@.tmp; mv $@.tmp $@; exit $$status

# The frame testbench runs the real detection store beside the frame control.
# Make drops the second ovf_pkg.sv from the prerequisites.
$(FRAME_BUILD)/tb_frame/Vtb_frame: $(FRAME_RTL) $(STORE_RTL) dv/unit/tb_frame.sv
	@mkdir -p $(dir $@)
	$(call sim_sources,$@,$^)
	$(VERILATOR) $(FRAME_VFLAGS) --top-module tb_frame -Mdir $(dir $@) $^
	$(call sim_wrap,$@,$(FRAME_SEED_tb_frame))

$(FRAME_BUILD)/tb_det_store/Vtb_det_store: $(STORE_RTL) dv/unit/tb_f32_pkg.sv \
  dv/unit/tb_det_store.sv dv/unit/ovf_tb_unit_nested.svh
	@mkdir -p $(dir $@)
	$(call sim_sources,$@,$^)
	$(VERILATOR) $(FRAME_VFLAGS) --top-module tb_det_store -Mdir $(dir $@) $(filter %.sv,$^)
	$(call sim_wrap,$@,$(FRAME_SEED_tb_det_store))

# Most package constants serve other units, so unit lint skips UNUSEDPARAM
lint-frame:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_sched $(SCHED_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_frame_ctl $(FRAME_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module ovf_det_store $(STORE_RTL)
	slang --top ovf_sched $(SCHED_RTL)
	slang --top ovf_frame_ctl $(FRAME_RTL)

formal-sched:
	cd formal/sched && sby -f -d $(CURDIR)/$(FRAME_BUILD)/sched_formal sched.sby
