# Frames whose LOAD runs beside the previous frame, and the fair-share runs.
# They share the multi-client testbench build.

BUFFERS_BUILD ?= $(MULTI_BUILD)
BUFFERS_BIN   ?= $(MULTI_BIN)
BUFFERS_JOBS  ?= $(E2E_JOBS)
BUFFERS_ARGS  ?=
FAIR_ARGS     ?=

.PHONY: test-buffers test-buffers-self test-fairshare

test-buffers-self:
	python3 dv/tests/scenarios_buffers.py --group buffers --build $(BUFFERS_BUILD) --self-test

# The completion bound is checked on the same logs.
test-buffers: multi-tb
	python3 dv/tests/scenarios_buffers.py --group buffers --build $(BUFFERS_BUILD) \
	  --bin $(BUFFERS_BIN) --jobs $(BUFFERS_JOBS) $(BUFFERS_ARGS)
	python3 dv/tests/run_ends.py bound --dir $(BUFFERS_BUILD)/buffers \
	  --out $(BUFFERS_BUILD)/buffers-bound

test-fairshare: multi-tb
	python3 dv/tests/scenarios_buffers.py --group fairshare-all --build $(BUFFERS_BUILD) \
	  --bin $(BUFFERS_BIN) --jobs $(BUFFERS_JOBS) --max-cycles 6000000 $(FAIR_ARGS)
