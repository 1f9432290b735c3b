#!/usr/bin/env bash
# Elaborate one build with Yosys and run the structural checks. The SRAM
# macros enter as black boxes cut from the port declarations of the PDK's
# models, whose behavioural bodies are not shipped. Each run cuts its own
# stubs, since make elab runs the builds side by side.
# Usage: scripts/elab.sh <top> <file list> <log>
set -euo pipefail
top=$1 list=$2 log=$3
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
stubs=$(dirname "$log")/stubs_$(basename "$log" .log)
mkdir -p "$stubs"
macros=$(sed -n 's/.*OVF_SRAM_[12]P_MACRO(\(RM_[A-Za-z0-9_]*\)).*/\1/p' rtl/ovf_sram_1p.sv rtl/ovf_sram_2p.sv | sort -u)
args=""
for macro in $macros; do
  { echo "(* blackbox *)"
    sed -n '/^module/,/);/p' "$sram/$macro.v"
    grep -E '^\s*(input|output)\b' "$sram/$macro.v"
    echo "endmodule"; } > "$stubs/$macro.v"
  args="$args $stubs/$macro.v"
done
yosys -q -l "$log" -p "read_slang --top $top -f $list $args; tcl scripts/elab_check.tcl"
