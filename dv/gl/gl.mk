# Gate-level checks of the smallest build in Icarus, kept out of make test.
# The netlist comes from make synth-min.

GL_DIR      ?= $(BUILD)/gl
GL_SYN      ?= $(BUILD)/syn_min
GL_NETLIST  ?= $(GL_SYN)/results/ihp-sg13g2/ovf/base/1_2_yosys.v
GL_SCENE    ?= gl_min_short
# seconds per run
GL_TIMEOUT  ?= 14400
GL_CELLS     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_SRAM      = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GL_MODELS    = $(GL_CELLS)/sg13g2_stdcell.v $(GL_CELLS)/sg13g2_udp.v \
	$(GL_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	$(GL_SRAM)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GL_IVFLAGS  := -g2012 -gno-specify -I dv/gl -I dv/tb
GL_HARNESS  := dv/gl/ovf_gl_types.svh dv/tb/ovf_tb_axi_draw.svh dv/tb/ovf_tb_apb.sv \
	dv/gl/ovf_gl_mem.sv dv/gl/ovf_gl_top.sv
GL_MAX_CYCLES ?= 20000
GL_RTL_SEED := 204

.PHONY: gl gl-frame gl-reset gl-rtl

# Both checks run, and either failing fails the target
gl:
	@rc=0; \
	$(MAKE) --no-print-directory gl-reset || rc=1; \
	$(MAKE) --no-print-directory gl-frame || rc=1; \
	if [ $$rc -eq 0 ]; then echo "gl: both checks passed"; else echo "gl: FAIL"; fi; \
	exit $$rc

# Netlist, cell and macro models. A missing file fails, and so does any
# initial value, because the reset check needs every flop to start unknown.
$(GL_DIR)/models.f: FORCE
	@test -n "$(PDK_ROOT)" || { echo "FAIL PDK_ROOT is not set"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "FAIL no netlist $(GL_NETLIST), run make synth-min"; exit 1; }
	@mkdir -p $(GL_DIR)
	@macros=$$(grep -o 'RM_IHPSG13_[0-9A-Za-z_]*' $(GL_NETLIST) | sort -u); \
	files="$(GL_MODELS) $$(for m in $$macros; do printf '%s ' $(GL_SRAM)/$$m.v; done)"; \
	for f in $$files; do test -f $$f || { echo "FAIL missing model $$f"; exit 1; }; done; \
	if grep -qE '\<initial\>|\(\* *init *=' $(GL_CELLS)/sg13g2_udp.v $(GL_NETLIST); then \
	  echo "FAIL an initial value in sg13g2_udp.v or the netlist"; exit 1; fi; \
	printf '%s\n' $(abspath $(GL_NETLIST)) $$files > $@.new; \
	if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi; \
	echo "netlist $(GL_NETLIST), macros:$$(printf ' %s' $$macros)"

FORCE:

# Icarus cannot take some specify paths of the cell models. They are not
# used with -gno-specify, so their notes are left out of the output.
# $(1) top module, $(2) harness sources
define gl_compile
	@echo "iverilog $(1) -> $@"
	@iverilog $(GL_IVFLAGS) -o $@ -s $(1) -f $(GL_DIR)/models.f $(2) > $@.log 2>&1; rc=$$?; \
	grep -v 'sorry: ifnone with an edge-sensitive path' $@.log; test $$rc -eq 0 || rm -f $@; exit $$rc
endef

$(GL_DIR)/frame.vvp: $(GL_DIR)/models.f $(wildcard $(GL_NETLIST)) $(GL_HARNESS)
	$(call gl_compile,ovf_gl_top,$(filter %.sv,$(GL_HARNESS)))

$(GL_DIR)/reset.vvp: $(GL_DIR)/models.f $(wildcard $(GL_NETLIST)) dv/gl/ovf_gl_types.svh \
	dv/gl/ovf_gl_reset.sv
	$(call gl_compile,ovf_gl_reset,dv/gl/ovf_gl_reset.sv)

gl-frame: $(GL_DIR)/frame.vvp
	$(PYTHON) dv/gl/run_gl.py --out $(GL_DIR)/frame --scene $(GL_SCENE) --timeout $(GL_TIMEOUT) \
	  --max-cycles $(GL_MAX_CYCLES) \
	  -- vvp -n $(GL_DIR)/frame.vvp

gl-reset: $(GL_DIR)/reset.vvp
	@start=$$(date +%s); \
	timeout $(GL_TIMEOUT) vvp -n $(GL_DIR)/reset.vvp > $(GL_DIR)/reset.out 2>&1; rc=$$?; \
	grep -v '^dv/gl' $(GL_DIR)/reset.out | grep -v '^ *Time:'; \
	echo "gl-reset: $$(( $$(date +%s) - start )) s, exit code $$rc"; \
	test $$rc -eq 0 && grep -q '^PASS reset from X' $(GL_DIR)/reset.out

# The same harness and scene on the RTL in Verilator, from random initial state
$(GL_DIR)/rtl/Vovf_gl_top: $(GL_HARNESS) $(wildcard rtl/*.sv rtl/*.f rtl/builds/*.sv)
	@mkdir -p $(GL_DIR)
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
	  --x-assign unique --timescale 1ns/1ps --top-module ovf_gl_top -Mdir $(GL_DIR)/rtl \
	  -j $(TB_JOBS) -Idv/gl -Idv/tb -f rtl/ovf_min.f $(filter %.sv,$(GL_HARNESS))

gl-rtl: $(GL_DIR)/rtl/Vovf_gl_top
	$(PYTHON) dv/gl/run_gl.py --out $(GL_DIR)/rtl-frame --scene $(GL_SCENE) \
	  --max-cycles $(GL_MAX_CYCLES) -- $(GL_DIR)/rtl/Vovf_gl_top +verilator+rand+reset+2 \
	  +verilator+seed+$(GL_RTL_SEED)
