# Top-level scenes of the range-Doppler engine against the reference model.

RDP_BUILD ?= $(BUILD)/rdp
RDP_JOBS  ?= 2
RDP_ARGS  ?=

RDP_TB_SRCS := dv/tb/ovf_tb_apb.sv dv/tb/ovf_tb_axi_mem.sv \
	dv/rdp/tb/ovf_rdp_tb_whold.sv dv/rdp/tb/ovf_rdp_tb_monitor.sv dv/rdp/tb/ovf_rdp_tb_top.sv
RDP_TB_DEPS := $(RDP_TB_SRCS) dv/tb/ovf_tb_axi_draw.svh $(wildcard rtl/*.sv rtl/rdp/*.sv \
	rtl/rdp/builds/*.sv rtl/rdp/*.f)

# Build defines; the file lists come from dv/rdp/rdp.mk
RDP_DEFINE_default :=
RDP_DEFINE_small  := +define+RDP_BUILD_SMALL
RDP_DEFINE_large  := +define+RDP_BUILD_LARGE

RDP_VFLAGS := --binary --timing --assert -j $(RDP_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module ovf_rdp_tb_top -Idv/tb

rdp_bin = $(RDP_BUILD)/$(1)/obj/Vovf_rdp_tb_top
rdp_run = nice python3 dv/rdp/tests/run_rdp.py --build $(1) --group $(2) --bin $(call rdp_bin,$(1)) \
	--out $(RDP_BUILD)/scenes --jobs $(RDP_JOBS) $(RDP_ARGS)

$(RDP_BUILD)/%/obj/Vovf_rdp_tb_top: $(RDP_TB_DEPS)
	@mkdir -p $(dir $@)
	nice verilator $(RDP_VFLAGS) -Mdir $(dir $@) $(RDP_DEFINE_$*) -f $(RDP_LIST_$*) $(RDP_TB_SRCS)

.PHONY: rdp-tb test-rdp test-rdp-perf test-rdp-bound test-rdp-mutant

rdp-tb: $(foreach b,default small large,$(call rdp_bin,$(b)))

# Every build runs even when an earlier one fails.
test-rdp: rdp-tb
	@rc=0; \
	for build in default small large; do \
	  $(call rdp_run,$$build,test) || rc=1; \
	done; \
	exit $$rc

# The frame of the frame-time target runs on the default build, the size ends on all three.
RDP_PERF_ENDS := perf_small_ends perf_large_n perf_large_c perf_large_nc

test-rdp-perf: rdp-tb
	@rc=0; \
	$(call rdp_run,default,perf) || rc=1; \
	for build in small large; do \
	  $(call rdp_run,$$build,perf) $(RDP_PERF_ENDS) || rc=1; \
	done; \
	exit $$rc

test-rdp-bound: $(call rdp_bin,default)
	$(call rdp_run,default,bound)

# The scenes of the default build alone, the test of the mutant rows whose
# units have no testbench of their own
test-rdp-mutant: $(call rdp_bin,default)
	$(call rdp_run,default,test) --fail-fast
