# Frames whose LOAD runs beside the previous frame's passes, and the
# fair-share runs, against the model. They share the multi-client
# testbench build.

BUFFERS_BUILD ?= $(MULTI_BUILD)
BUFFERS_BIN   ?= $(MULTI_BIN)
BUFFERS_JOBS  ?= $(E2E_JOBS)
BUFFERS_ARGS  ?=
FAIR_ARGS     ?=

.PHONY: test-buffers test-buffers-self test-fairshare

test-buffers-self:
	python3 dv/tests/scenarios_buffers.py --group buffers --build $(BUFFERS_BUILD) --self-test

test-buffers: multi-tb
	python3 dv/tests/scenarios_buffers.py --group buffers --build $(BUFFERS_BUILD) \
	  --bin $(BUFFERS_BIN) --jobs $(BUFFERS_JOBS) $(BUFFERS_ARGS)

test-fairshare: multi-tb
	python3 dv/tests/scenarios_buffers.py --group fairshare-all --build $(BUFFERS_BUILD) \
	  --bin $(BUFFERS_BIN) --jobs $(BUFFERS_JOBS) --max-cycles 6000000 $(FAIR_ARGS)
