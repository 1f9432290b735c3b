OVF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
OVF_SRC  ?= $(OVF_ROOT)
OVF_TOP  ?= ovf_top
OVF_LIST ?= rtl/ovf_full.f

export DESIGN_NAME     = $(OVF_TOP)
export DESIGN_NICKNAME = ovf
export PLATFORM        = ihp-sg13g2

# File lists hold paths from the repository root and can nest with -f
ovf_list = $(shell cd $(OVF_SRC) && sed -e 's://.*::' -e 's/\#.*//' $(1))
ovf_files = $(foreach word,$(call ovf_list,$(1)),$(if $(filter %.f,$(word)),$(call ovf_files,$(word)),$(if $(filter -%,$(word)),,$(OVF_SRC)/$(word))))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Each kept module is mapped by ABC on its own. One flat ABC run over the
# full design did not finish within an hour.
export SYNTH_HIERARCHICAL = 1
export VERILOG_FILES      = $(call ovf_files,$(OVF_LIST))
export SDC_FILE           = $(OVF_ROOT)/syn/ovf.sdc

# A unit run at fewer tracks overrides the track count of the default
# configuration and keeps every other field
ifneq ($(OVF_TRACKS),)
export VERILOG_TOP_PARAMS = Cfg '{Clients:4,Tracks:$(OVF_TRACKS),Detections:1024,Lanes:8,DescQueueDepth:4,ComplQueueDepth:4,AxiAddrWidth:40,AxiIdWidth:4}
endif

# Every macro the RAM wrappers can pick
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = $(foreach size,64x64 256x64 512x64 1024x64 2048x64 256x32 512x32 1024x32,RM_IHPSG13_1P_$(size)_c2_bm_bist) \
              $(foreach size,256x16 512x16 1024x16 256x32 512x32 1024x32,RM_IHPSG13_2P_$(size)_c2_bm_bist)

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)

# Only makes slang take the macros as black boxes. Synthesis reads them
# through the typical corner.
export ADDITIONAL_LIBS      = $(ADDITIONAL_TYP_LIBS)

# The microcode ROM (about 100 kbit) and the reciprocal seed table are
# constant tables that synthesis maps to logic, but the flow counts them as
# memories. syn/report.py still fails on any array with a write port over
# 4,096 bits, which must go through the RAM wrappers to a macro.
export SYNTH_MEMORY_MAX_BITS = 262144

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.6
export PDN_TCL           = $(OVF_ROOT)/syn/pdn.tcl
export PRE_CTS_TCL          = $(OVF_ROOT)/syn/repair_cap.tcl
export PRE_GLOBAL_ROUTE_TCL = $(OVF_ROOT)/syn/repair_cap.tcl

# Unit pins on two layers per edge
# The guard, the matching unit and the track manager have about 1,740, 1,550
# and 5,860 pins. On one layer per edge they crowd the edge tracks of a core
# sized for their cells, and detailed route then fights for pin access along
# the boundary.
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4

# The lane is the matrix engine's hard block, one layout for all eight lanes.
# It is built at Index 7 so that it holds the relative address adders of
# lanes 1 to 7, which synthesis removes at Index 0, and at the default of 48
# registers, more than any lane of the engine uses. Its pins stay on the top
# edge, which syn/mx_engine_macros.tcl turns toward the engine's own logic,
# and its grid stops at TopMetal1 so that the engine's grid can cross it.
ifeq ($(OVF_TOP),ovf_lane)
export VERILOG_TOP_PARAMS = Index 7
export PLACE_PINS_ARGS    = -exclude left:* -exclude right:* -exclude bottom:*
export PDN_TCL            = $(OVF_ROOT)/syn/block_pdn.tcl
endif

# The detection store is built with the read latency of the block, which
# registers the macro read data before the store's outputs. Its macros are
# placed by syn/det_store_macros.tcl in four rows facing two logic bands of
# 160 um, with strips of logic about 160 um wide on the left and right edges
# that carry the pins. The macro placer had stacked them with their pin
# edges facing narrow channels, which global route could not fill.
ifeq ($(OVF_TOP),ovf_det_store)
export VERILOG_TOP_PARAMS    = ReadLatency 2
export CORE_UTILIZATION      =
export DIE_AREA              = 0 0 2770 1207
export CORE_AREA             = 17.5 17.5 2752.5 1189.5
export MACRO_PLACEMENT_TCL   = $(OVF_ROOT)/syn/det_store_macros.tcl
export POST_MACRO_PLACE_TCL  = $(OVF_ROOT)/syn/macro_halo.tcl
export PLACE_PINS_ARGS       = -exclude bottom:* -exclude top:*
# The clock reaches flops across a core 2.7 mm wide, and routes around the
# macros are longer than placement estimates. Without buffers every 100 um
# the clock wires of this unit had slews near 1.4 ns after global route.
export CTS_BUF_DISTANCE = 100
endif

# The matrix engine is laid out with its eight lanes as hard blocks from the
# lane unit's abstract. The lane's RTL is left out of the file list, so slang
# takes ovf_lane from the abstract's timing model, which has no parameters,
# and drops the Index and Regs overrides of the engine. Every lane is then the
# lane unit's layout (Index 7, Regs 48). The models have slow and fast
# corners only, and synthesis, which needs just the pins, reads the slow one.
ifeq ($(OVF_TOP),ovf_mx_engine)
OVF_LANE_WORK ?= $(abspath $(WORK_HOME)/../lane)
lane_results   = $(OVF_LANE_WORK)/results/$(PLATFORM)/$(DESIGN_NICKNAME)/base
export VERILOG_FILES         = $(filter-out %/ovf_lane.sv,$(call ovf_files,$(OVF_LIST)))
export SYNTH_BLACKBOXES      = ovf_lane
export SYNTH_SLANG_ARGS      = -Wno-undefined-param-override
export ADDITIONAL_LEFS      += $(lane_results)/ovf_lane.lef
export ADDITIONAL_GDS       += $(lane_results)/6_final.gds
export ADDITIONAL_SLOW_LIBS += $(lane_results)/ovf_lane_slow.lib
export ADDITIONAL_FAST_LIBS += $(lane_results)/ovf_lane_fast.lib
export ADDITIONAL_TYP_LIBS  += $(lane_results)/ovf_lane_slow.lib
export CORE_UTILIZATION      =
export DIE_AREA              = 0 0 4370 2395
export CORE_AREA             = 17.5 17.5 4352.5 2377.5
export MACRO_PLACEMENT_TCL   = $(OVF_ROOT)/syn/mx_engine_macros.tcl
export POST_MACRO_PLACE_TCL  = $(OVF_ROOT)/syn/macro_halo.tcl
export PDN_TCL               = $(OVF_ROOT)/syn/mx_engine_pdn.tcl
export PLACE_PINS_ARGS       = -exclude top:* -exclude bottom:*
endif

# Units built around SRAM macros. The utilization counts the macros, which
# leave little logic around them, so the core is sized tighter.
ifeq ($(OVF_TOP),ovf_gate_match)
export CORE_UTILIZATION  = 55
endif

# The track manager's macros are placed by syn/track_mgr_macros.tcl in a
# core sized around them: two rows of four track macros between two bands of
# logic 340 um high, side bands of 150 um, and the output buffer macros on
# the top and bottom edges, where no pins go.
ifeq ($(OVF_TOP),ovf_track_mgr)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 3615 1990
export CORE_AREA           = 17.5 17.5 3597.5 1972.5
export MACRO_PLACEMENT_TCL = $(OVF_ROOT)/syn/track_mgr_macros.tcl
export POST_MACRO_PLACE_TCL = $(OVF_ROOT)/syn/macro_halo.tcl
export PLACE_PINS_ARGS     = -exclude bottom:1070-2545 -exclude top:1070-2545
# Buffers that repair_design puts at a macro pin start inside the halo, and
# the default search of detailed placement found no site for one of them
# (DPL-0036).
export DETAIL_PLACEMENT_ARGS = -max_displacement {1000 200}
endif

# RANGE-DOPPLER UNITS
# The FFT, past 40,000 cells at the default size, is laid out at a range FFT
# of 256 points. The CFAR is laid out at full size: at smaller Doppler sizes
# its bank memories fall under the macro threshold and become flops.
ifeq ($(OVF_TOP),ovf_rdp_fft)
export VERILOG_TOP_PARAMS = Cfg '{MaxRangeFft:256,MaxDopplerFft:256,DescQueueDepth:4,ComplQueueDepth:4,AxiAddrWidth:40,AxiIdWidth:4}
endif
