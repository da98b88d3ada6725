#!/bin/bash
# usage, from the repository root: tools/pnr_block.sh BLOCK
# needs PNR_DIR (with synth/lgn_build.v) and FLOW_HOME; PNR_CORES is 3 unless set

set -u
block=$1
root=$PWD
pnr_dir=$(cd "$PNR_DIR" && pwd) || exit 1
dir=$pnr_dir/$block
cores=${PNR_CORES:-3}
layout_exe=$(command -v laypnr)
pdk=$PDK_ROOT/ihp-sg13g2/libs.ref

rm -rf "$dir"
mkdir -p "$dir/equiv/in"
result=$dir/result.txt
: > "$result"

# the block's module alone
awk -v m="$block" '$1=="module" && index($2, m"(")==1 {p=1} p {print} p && /^endmodule/ {p=0}' \
  "$pnr_dir/synth/lgn_build.v" > "$dir/$block.v"
if ! grep -q "^endmodule" "$dir/$block.v"; then
  echo "netlist has no module $block" >> "$result"
  exit 1
fi
cells=$(grep -c "^ *sg13g2_\|^ *RM_IHPSG13" "$dir/$block.v")
macros=$(grep -c "^ *RM_IHPSG13" "$dir/$block.v")
echo "cells $cells" >> "$result"
echo "macros $macros" >> "$result"
fixed_core=0
if [ "$cells" -lt 600 ]; then
  fixed_core=1
fi

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/layout/config.mk"
  LGN_BLOCK="$block" LGN_NETLIST="$dir/$block.v" LGN_LAYOUT_DIR="$root/syn/layout"
  LGN_FIXED_CORE=$fixed_core WORK_HOME="$dir" OPENROAD_EXE="$layout_exe" NUM_CORES="$cores")

# layout
start=$(date +%s)
if ! (cd "$dir" && "${flow[@]}" finish > layout.log 2>&1); then
  echo "layout failed" >> "$result"
  tail -n 30 "$dir/layout.log"
  exit 1
fi
echo "layout_minutes $(( ($(date +%s) - start + 59) / 60 ))" >> "$result"

# timing at both corners, routing and router violations
if ! (cd "$dir" && "${flow[@]}" RUN_SCRIPT="$root/syn/layout/signoff.tcl" run > signoff.log 2>&1); then
  echo "signoff failed" >> "$result"
  tail -n 30 "$dir/signoff.log"
  exit 1
fi
if ! cat "$dir/reports/ihp-sg13g2/$block/base/signoff.txt" >> "$result"; then
  echo "signoff wrote no report" >> "$result"
  exit 1
fi

# routed netlist against the synthesized block
cp "$dir/$block.v" "$dir/equiv/in/synthesized.v"
cp "$dir/results/ihp-sg13g2/$block/base/6_final.v" "$dir/equiv/in/routed.v"
{
  echo "input_paths: ['in/synthesized.v', 'in/routed.v']"
  echo "verilog_design1_top: '$block'"
  echo "verilog_design2_top: '$block'"
  printf "liberty_files: ['%s'" "$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
  for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_c2_bm_bist_slow_1p08V_125C.lib; do
    printf ", '%s'" "$lib"
  done
  echo "]"
  echo "clock: ['clk']"
  echo "threads: $cores"
  echo "budget_wall_s: 1800"
  echo "report_json: 'report.json'"
} > "$dir/equiv/job.yaml"
(cd "$dir/equiv" && eqcheck --config job.yaml > equiv.log 2>&1)
status=$?
echo "equivalence_exit $status" >> "$result"
grep -h "^eqcheck:" "$dir/equiv/equiv.log" | tail -n 2
cat "$result"
