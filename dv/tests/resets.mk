# Soft reset and rst swept over the frame phases, and every error of the
# error table on every client. They share the multi-client testbench build.

RESETS_BUILD ?= $(MULTI_BUILD)
RESETS_ARGS  ?=

.PHONY: test-resets test-resets-self

test-resets-self:
	python3 dv/tests/scenarios_resets.py --group resets --build $(RESETS_BUILD) --self-test

test-resets: multi-tb
	python3 dv/tests/scenarios_resets.py --group resets --build $(RESETS_BUILD) \
	  --bin $(MULTI_BIN) --jobs $(E2E_JOBS) $(RESETS_ARGS)
