# Layout unit by unit, one work folder each (outside CI). Every unit of both
# blocks is listed, the ones past 40,000 cells at the reduced sizes below.
PNR_WORK  ?= $(BUILD)/pnr
PNR_JOBS  ?= 4
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 1 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_ABS   := $(abspath $(PNR_WORK))

PNR_TRACKER_UNITS ?= meas gate lane mx_engine track_mgr frame_ctl det_store part_guard \
  apb_regs client_queue axi_mgr sched
PNR_RDP_UNITS     ?= rdp_cfar rdp_fft rdp_seq rdp_axi rdp_window rdp_integ rdp_regs \
  rdp_queue rdp_records rdp_tile
PNR_UNITS         ?= $(PNR_TRACKER_UNITS) $(PNR_RDP_UNITS)

# Reduced sizes of the units past 40,000 cells. The gate unit, with its
# matching unit, is laid out at 128 tracks. The FFT's size is set in
# syn/config.mk.
PNR_TRACKS_gate ?= 128

pnr_list = $(if $(filter rdp_%,$(1)),rtl/rdp/ovf_rdp.f,rtl/ovf_full.f)

# The flow runs its steps one after another, so it gets no job server
pnr_flow = env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_ABS)/$(1) OVF_SRC=$(PNR_ABS)/source \
  OVF_TOP=ovf_$(1) OVF_LIST=$(call pnr_list,$(1)) OVF_TRACKS=$(PNR_TRACKS_$(1)) \
  SDC_FILE=$(abspath syn/unit.sdc) NUM_CORES=$(PNR_CORES)

# The lane unit has a rule of its own even when it is not listed, because the
# matrix engine takes its lanes from the lane's layout
PNR_RULES = $(addprefix pnr-,$(sort $(PNR_UNITS) lane))

.PHONY: pnr pnr-units pnr-source pnr-lane-abstract $(PNR_RULES)

# Every unit runs even when another fails, and the report names each miss
pnr: pnr-source
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units
	$(PYTHON) syn/pnr_report.py $(PNR_ABS) $(PNR_UNITS)

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

pnr-source:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_ABS)/source
	@mkdir -p $(PNR_ABS)/source
	cp -r rtl $(PNR_ABS)/source/

$(PNR_RULES): pnr-%:
	@test -d $(PNR_ABS)/source || { echo "run make pnr-source first"; exit 1; }
	@rm -rf $(PNR_ABS)/$*
	@mkdir -p $(PNR_ABS)/$*
	cd $(PNR_ABS)/$* && $(call pnr_flow,$*) > $(PNR_ABS)/$*/flow.log 2>&1
	cd $(PNR_ABS)/$* && $(call pnr_flow,$*) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) \
	  RUN_LOG_NAME_STEM=6_corners >> $(PNR_ABS)/$*/flow.log 2>&1

# LANE ABSTRACT
# The matrix engine lays out its eight lanes as hard blocks. Their LEF and
# the slow and fast timing models are written from the finished lane layout
# into the lane's own results, where syn/config.mk finds them.
pnr-mx_engine: pnr-lane-abstract

pnr-lane-abstract: pnr-lane
	cd $(PNR_ABS)/lane && $(call pnr_flow,lane) generate_abstract >> $(PNR_ABS)/lane/flow.log 2>&1
