# Line and branch coverage of the RTL over the unit and top-level tests.
# Not part of CI: a full run takes several minutes.

COV_BUILD ?= build/cov
COV_JOBS  ?= 2
COV_MIN   ?= 90
COV_DIR   := $(abspath $(COV_BUILD))
COV_TREE  := $(COV_DIR)/tree
PYTHON    ?= python3

# Every simulator build goes through the wrapper, which adds coverage and a
# main that writes one data file per run into OVF_COV_DIR.
OVF_VERILATOR ?= $(shell command -v verilator)
COV_ENV = PATH=$(COV_DIR)/bin:$$PATH OVF_VERILATOR=$(OVF_VERILATOR) OVF_COV_DIR=$(COV_DIR)/dat/$(1)

COV_UNIT_TESTS := test-fma test-meas test-engine test-unit test-frame test-gatetrack
COV_TOP_TESTS  := test-host test-e2e test-multi test-review

# Shared top-level testbench folders, as in the CI run
COV_TOP_VARS := BUILD=$(COV_DIR) E2E_BUILD=$(COV_DIR) E2E_JOBS=$(COV_JOBS) TB_JOBS=$(COV_JOBS) \
	MULTI_BUILD=$(COV_DIR)/multi MULTI_TB_BUILD=$(COV_DIR) \
	REVIEW_BUILD=$(COV_DIR)/review REVIEW_TB_BUILD=$(COV_DIR)

COV_TB_BINS := $(COV_DIR)/tb/obj/Vovf_tb_top $(COV_DIR)/tb/min/obj/Vovf_tb_top

# One suite in the background, $(1) suite and $(2) make variables
cov_suite = ( \
	mkdir -p $(COV_DIR)/dat/$(1); begin=$$(date +%s); \
	$(call COV_ENV,$(1)) $(MAKE) --no-print-directory -C $(COV_TREE) $(1) $(2) \
	  > $(COV_DIR)/$(1).out 2>&1 || echo $(1) >> $(COV_DIR)/failed.txt; \
	echo "ran $(1) in $$(( $$(date +%s) - begin )) s" )

.PHONY: coverage

# The suites' own rules do not see the wrapper, so a change to it drops every
# simulator built with the old one.
$(COV_DIR)/wrapper.stamp: dv/coverage/verilator_cov.sh dv/coverage/cov_main.cpp
	rm -rf $(COV_DIR)/unit $(COV_DIR)/tb $(COV_TREE)
	@mkdir -p $(COV_DIR)/bin
	@ln -sf $(abspath dv/coverage/verilator_cov.sh) $(COV_DIR)/bin/verilator
	@touch $@

# The run works on a copy of the tree, so that edits made meanwhile cannot mix
# two versions of a file. The copy is updated by content, not by time stamp,
# because a file edited while a simulator builds can be older than the
# simulator. The unit suites run while the top-level testbenches build, then
# the top-level suites run together. A failing suite is recorded and the
# others still run.
coverage: $(COV_DIR)/wrapper.stamp
	@test -x "$(OVF_VERILATOR)" || { echo "FAIL verilator not found"; exit 1; }
	@test -d $(COV_TREE) || rm -rf $(COV_DIR)/unit $(COV_DIR)/tb
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/failed.txt
	@mkdir -p $(COV_TREE) $(COV_DIR)/dat $(COV_DIR)/unit/fma
	@date +%s > $(COV_DIR)/start.txt
	@rsync -rlpc --delete --exclude=/build --exclude=/.git $(CURDIR)/ $(COV_TREE)/
	@find $(COV_DIR) -name '*.log' -delete
	@for suite in $(COV_UNIT_TESTS); do \
	  $(call cov_suite,$$suite,BUILD=$(COV_DIR)/unit) & \
	done; \
	$(call COV_ENV,tb-build) $(MAKE) --no-print-directory -C $(COV_TREE) -j2 $(COV_TOP_VARS) \
	  $(COV_TB_BINS) > $(COV_DIR)/tb-build.out 2>&1 || echo tb-build >> $(COV_DIR)/failed.txt; \
	wait
	@for suite in $(COV_TOP_TESTS); do \
	  $(call cov_suite,$$suite,$(COV_TOP_VARS)) & \
	done; \
	wait

# MERGE AND REPORT
	@ls $(COV_DIR)/dat/*/*.dat > /dev/null 2>&1 || { echo "FAIL no coverage data"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*/*.dat
	cd $(COV_TREE) && verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 \
	  $(COV_DIR)/merged.dat
	@cd $(COV_TREE) && $(PYTHON) dv/coverage/cov_report.py --data $(COV_DIR)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --min $(COV_MIN) --failed $(COV_DIR)/failed.txt \
	  --runs $(COV_DIR)/dat > $(COV_DIR)/report.txt; rc=$$?; \
	cat $(COV_DIR)/report.txt; \
	echo "coverage: $$(( $$(date +%s) - $$(cat $(COV_DIR)/start.txt) )) s"; \
	exit $$rc
