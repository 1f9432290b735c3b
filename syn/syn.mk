# Synthesis of the full-size builds of both blocks and timing before placement.
BUILD    ?= build
PYTHON   ?= python3
SYN_WORK ?= $(BUILD)/syn
SYN_TOP  ?= ovf_top
SYN_LIST ?= rtl/ovf_full.f
SYN_CORES ?= $(shell nproc)

# Synthesis reads a copy of rtl/, so later edits cannot mix into a run
SYN_ABS  := $(abspath $(SYN_WORK))
SYN_FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYN_ABS) OVF_SRC=$(SYN_ABS)/source OVF_TOP=$(SYN_TOP) OVF_LIST=$(SYN_LIST)

.PHONY: synth synth-block synth-min synth-rdp
synth:
	$(MAKE) --no-print-directory synth-block
	$(MAKE) --no-print-directory synth-rdp

synth-block:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYN_ABS)/source
	@mkdir -p $(SYN_ABS)/source
	cp -r rtl $(SYN_ABS)/source/
	cd $(SYN_ABS) && $(SYN_FLOW) NUM_CORES=$(SYN_CORES) synth
	cd $(SYN_ABS) && OVF_TOP=$(SYN_TOP) \
	  OVF_NETLIST=$(SYN_ABS)/results/ihp-sg13g2/ovf/base/1_2_yosys.v \
	  OVF_SDC=$(abspath syn/ovf.sdc) \
	  OVF_LIBS="$$($(SYN_FLOW) print-SLOW_LIB_FILES | sed -n 's/^SLOW_LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit $(abspath syn/prelayout_sta.tcl) > $(SYN_ABS)/prelayout_sta.log
	$(PYTHON) syn/report.py $(SYN_ABS) $(SYN_TOP)

# Smallest build, for the gate-level checks
synth-min:
	$(MAKE) --no-print-directory synth-block SYN_TOP=ovf_build_min SYN_LIST=rtl/ovf_min.f SYN_WORK=$(BUILD)/syn_min

# Range-Doppler engine at its default build
synth-rdp:
	$(MAKE) --no-print-directory synth-block SYN_TOP=ovf_rdp_top SYN_LIST=rtl/rdp/ovf_rdp.f SYN_WORK=$(BUILD)/syn_rdp
