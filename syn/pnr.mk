# Layout of single units at full size, one work folder each (outside CI).
PNR_WORK  ?= $(BUILD)/pnr
PNR_UNITS ?= lane part_guard sched track_mgr gate_match apb_regs client_queue axi_mgr \
  frame_ctl det_store
PNR_ABS   := $(abspath $(PNR_WORK))

# A unit past 40,000 cells can be laid out at fewer tracks, for example
# PNR_TRACKS_gate_match=256. Empty lays it out at full size.
PNR_TRACKS_gate_match ?=

# The flow runs its steps one after another, so it gets no job server
pnr_flow = env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_ABS)/$(1) OVF_SRC=$(PNR_ABS)/source OVF_TOP=ovf_$(1) OVF_LIST=rtl/ovf_full.f \
  OVF_TRACKS=$(PNR_TRACKS_$(1)) SDC_FILE=$(abspath syn/unit.sdc) NUM_CORES=$(PNR_CORES)
PNR_CORES ?= 2

.PHONY: pnr pnr-source $(addprefix pnr-,$(PNR_UNITS))
pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_report.py $(PNR_ABS) $(PNR_UNITS)

pnr-source:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_ABS)/source
	@mkdir -p $(PNR_ABS)/source
	cp -r rtl $(PNR_ABS)/source/

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-source
	@mkdir -p $(PNR_ABS)/$*
	cd $(PNR_ABS)/$* && $(call pnr_flow,$*) > $(PNR_ABS)/$*/flow.log 2>&1
	rm -f $(PNR_ABS)/$*/reports/ihp-sg13g2/ovf/base/6_corners.rpt
	cd $(PNR_ABS)/$* && $(call pnr_flow,$*) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) \
	  RUN_LOG_NAME_STEM=6_corners >> $(PNR_ABS)/$*/flow.log 2>&1
