# Line, branch and functional coverage of the RTL. Every test simulator is a
# coverage build (dv/coverage/sim.mk), so coverage reads the runs of make test
# and only merges and reports.

COV_MIN    ?= 90
COV_DIR    := $(BUILD)/cov_report
COV_SIMS    = $(FMA_BUILD) $(MEAS_BUILD) $(ENGINE_BUILD) $(HOST_BUILD) $(FRAME_BUILD) \
	$(GT_BUILD) $(GM_BUILD) $(BUILD)/tb
PYTHON     ?= python3

.PHONY: coverage coverage-report coverage-clear

# Runs of an earlier make test are removed before the suites start. The unit
# suites that keep a log as their target lose it too, so that they run again.
test: coverage-clear

coverage-clear:
	@for dir in $(COV_SIMS); do \
	  if [ -d $$dir ]; then find $$dir -path '*/coverage/*.dat' -delete; fi; \
	done
	@rm -f $(HOST_BUILD)/*.log $(FRAME_BUILD)/*.log $(GT_BUILD)/tb_gatetrack.log

coverage: test
	@$(MAKE) --no-print-directory coverage-report

# MERGE AND REPORT
coverage-report:
	@command -v verilator_coverage > /dev/null || { echo "FAIL verilator_coverage not found"; exit 1; }
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@begin=$$(date +%s); \
	files=$$(for dir in $(COV_SIMS); do \
	  [ -d $$dir ] && find $$dir -path '*/coverage/*.dat' -size +0; done | sort); \
	test -n "$$files" || { echo "FAIL no coverage data, run make test first"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$files || exit 1; \
	$(PYTHON) dv/coverage/cov_report.py --data $(COV_DIR)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --min $(COV_MIN) --sims $(COV_SIMS) \
	  > $(COV_DIR)/report.txt; rc=$$?; \
	cat $(COV_DIR)/report.txt; \
	echo "coverage report: $$(( $$(date +%s) - begin )) s"; \
	exit $$rc
