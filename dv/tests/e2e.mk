# End-to-end scenarios against the reference model.

E2E_BUILD ?= build/e2e
E2E_JOBS  ?= 2
E2E_BIN   := $(E2E_BUILD)/tb/obj/Vovf_tb_top
E2E_ARGS  ?=

.PHONY: test-model test-e2e e2e-tb

test-model:
	python3 dv/model/test_model.py
	python3 dv/tests/run_e2e.py --build $(E2E_BUILD) --self-test

e2e-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(E2E_BUILD) TB_JOBS=$(E2E_JOBS)

test-e2e: test-model e2e-tb
	python3 dv/tests/run_e2e.py --build $(E2E_BUILD) --bin $(E2E_BIN) --jobs $(E2E_JOBS) $(E2E_ARGS)

# Multi-client, fault, reset and target runs. They share the e2e testbench
# build unless MULTI_TB_BUILD names another folder.
MULTI_BUILD    ?= build/multi
MULTI_TB_BUILD ?= $(E2E_BUILD)
MULTI_BIN      := $(MULTI_TB_BUILD)/tb/obj/Vovf_tb_top
MULTI_ARGS     ?=

.PHONY: multi-tb test-multi-self test-multi

multi-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(MULTI_TB_BUILD) TB_JOBS=$(E2E_JOBS)

test-multi-self:
	python3 dv/tests/run_multi.py --build $(MULTI_BUILD) --self-test

test-multi: multi-tb
	python3 dv/tests/run_multi.py --group test-multi --build $(MULTI_BUILD) --bin $(MULTI_BIN) \
	  --jobs $(E2E_JOBS) $(MULTI_ARGS)

# Directed cases of the second plan review. The fair-share scenes run in
# test-fairshare.
REVIEW_BUILD    ?= $(BUILD)/review
REVIEW_TB_BUILD ?= $(MULTI_TB_BUILD)
REVIEW_BIN      := $(REVIEW_TB_BUILD)/tb/obj/Vovf_tb_top
REVIEW_ARGS     ?=

.PHONY: review-tb test-review test-assoc

review-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(REVIEW_TB_BUILD) TB_JOBS=$(E2E_JOBS)

test-review: review-tb
	python3 dv/tests/run_multi.py --group review --build $(REVIEW_BUILD) --bin $(REVIEW_BIN) \
	  --jobs $(E2E_JOBS) $(REVIEW_ARGS)

include dv/unit/gate_match.mk

# Association cases on the default build: charge beside flooders, a held
# detection contested in the next frame, windows past 32 candidates, four
# clients matching at once beside a soft reset, and rescans of truncated
# candidate lists.
test-assoc: review-tb
	python3 dv/model/assoc_ref.py --self-test
	python3 dv/tests/run_multi.py --group assoc --build $(REVIEW_BUILD) --bin $(REVIEW_BIN) \
	  --jobs $(E2E_JOBS) $(REVIEW_ARGS)

# Frame-time cases. They run on a one-client build so that the client owns
# all 512 slots and the births of the measured frame fill the free ones.
PERF_BUILD    ?= $(MULTI_BUILD)
PERF_TB_BUILD ?= $(MULTI_TB_BUILD)
PERF_BIN      := $(PERF_TB_BUILD)/tb/solo/obj/Vovf_tb_top
PERF_ARGS     ?=

.PHONY: perf-tb test-perf perf

perf-tb:
	$(MAKE) -f dv/tb/tb.mk tb-build BUILD=$(PERF_TB_BUILD) TB_VARIANT=solo \
	  TB_PARAMS_solo=-GClients=1 TB_JOBS=$(E2E_JOBS)

test-perf: perf-tb
	python3 dv/tests/run_multi.py --group perf --build $(PERF_BUILD) --bin $(PERF_BIN) \
	  --jobs $(E2E_JOBS) --max-cycles 6000000 $(PERF_ARGS)

perf: test-perf
