# Scenarios of the smallest, the mixed and the odd-sized build, and the
# completion bound checked on the logs of the multi-client runs.

ENDS_BUILD ?= build/ends
ENDS_JOBS  ?= 2
ENDS_ARGS  ?=
# The default build is shared with the e2e runs.
E2E_BUILD  ?= build/e2e
ENDS_DEFAULT_BIN := $(E2E_BUILD)/tb/obj/Vovf_tb_top

.PHONY: ends-tb test-ends test-bound bound-multi

ends-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(ENDS_BUILD) TB_VARIANT=min TB_JOBS=$(ENDS_JOBS)
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(ENDS_BUILD) TB_VARIANT=mixed TB_JOBS=$(ENDS_JOBS)
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(ENDS_BUILD) TB_VARIANT=odd TB_JOBS=$(ENDS_JOBS)
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(E2E_BUILD) TB_JOBS=$(ENDS_JOBS)

# The checker is first run on logs made from the float32 model.
test-ends: ends-tb
	python3 dv/tests/run_ends.py ends --build $(ENDS_BUILD) --default-bin $(ENDS_DEFAULT_BIN) \
	  --jobs $(ENDS_JOBS) $(ENDS_ARGS)

# The logs of test-multi are used as they are. They are made only when the
# folder holds none, so run test-multi first after a change.
MULTI_BUILD ?= build/multi
BOUND_DIR   := $(MULTI_BUILD)/test-multi

bound-multi:
	$(MAKE) -f dv/tests/e2e.mk test-multi MULTI_BUILD=$(MULTI_BUILD)

test-bound: $(if $(wildcard $(BOUND_DIR)/*.log),,bound-multi)
	python3 dv/tests/run_ends.py bound --dir $(BOUND_DIR) --out $(ENDS_BUILD)/bound
