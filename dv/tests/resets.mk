# Soft reset and rst swept over the frame phases, and every error of the
# error table on every client. They share the multi-client testbench build.
# The scenes of bursts issued after a frame has ended run on the default
# build and on the smallest one, and those that need four clients on the
# default build and on the 4/64/256 one.

RESETS_BUILD      ?= $(MULTI_BUILD)
RESETS_ARGS       ?=
RESETS_MIN_ARGS   ?=
RESETS_MIXED_ARGS ?=
RESETS_MIN_BIN    := $(MULTI_TB_BUILD)/tb/min/obj/Vovf_tb_top
RESETS_MIXED_BIN  := $(MULTI_TB_BUILD)/tb/mixed/obj/Vovf_tb_top

.PHONY: test-resets test-resets-self resets-min-tb resets-mixed-tb

test-resets-self:
	python3 dv/tests/scenarios_resets.py --group resets --build $(RESETS_BUILD) --self-test
	python3 dv/tests/scenarios_resets.py --group resets-min --build $(RESETS_BUILD) --self-test
	python3 dv/tests/scenarios_resets.py --group resets-mixed --build $(RESETS_BUILD) --self-test

resets-min-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(MULTI_TB_BUILD) TB_VARIANT=min TB_JOBS=$(E2E_JOBS)

resets-mixed-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(MULTI_TB_BUILD) TB_VARIANT=mixed TB_JOBS=$(E2E_JOBS)

test-resets: multi-tb resets-min-tb resets-mixed-tb
	@rc=0; \
	python3 dv/tests/scenarios_resets.py --group resets --build $(RESETS_BUILD) \
	  --bin $(MULTI_BIN) --jobs $(E2E_JOBS) $(RESETS_ARGS) || rc=1; \
	python3 dv/tests/scenarios_resets.py --group resets-min --build $(RESETS_BUILD) \
	  --bin $(RESETS_MIN_BIN) --jobs $(E2E_JOBS) $(RESETS_MIN_ARGS) || rc=1; \
	python3 dv/tests/scenarios_resets.py --group resets-mixed --build $(RESETS_BUILD) \
	  --bin $(RESETS_MIXED_BIN) --jobs $(E2E_JOBS) $(RESETS_MIXED_ARGS) || rc=1; \
	exit $$rc
