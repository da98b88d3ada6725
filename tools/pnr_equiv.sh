#!/bin/bash
# usage, from the repository root: tools/pnr_equiv.sh PNR_DIR NUM_ANT N_MAX IN_W UNIT..
# proves each unit of the synthesized netlist equal to its RTL, then the top
# with the units as boxes compared at their pins; exit.txt holds 0 only if
# every proof passed, else the first other exit
set -u
pnr_dir=$(cd "$1" && pwd) || exit 1
num_ant=$2
n_max=$3
in_w=$4
shift 4
units=("$@")
cores=${PNR_CORES:-3}
budget=${PNR_EQUIV_WALL_S:-3600}
pdk=$PDK_ROOT/ihp-sg13g2/libs.ref
dir=$pnr_dir/equiv
net=$pnr_dir/synth/lgn_build.v

rm -rf "$dir"
mkdir -p "$dir"
: > "$dir/summary.txt"

libs=(--lib "$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_c2_bm_bist_slow_1p08V_125C.lib; do
  libs+=(--lib "$lib")
done

if ! gatesyn tools/pnr_elab.tcl "$dir/elab.v" "$num_ant" "$n_max" "$in_w" > "$dir/elab.log" 2>&1; then
  echo "elaboration failed" >> "$dir/summary.txt"
  echo 5 > "$dir/exit.txt"
  tail -n 20 "$dir/elab.log"
  exit 1
fi

# one proof: name, top, options of the reference, module to take from the netlist
prove() {
  local name=$1 top=$2 take=$3
  shift 3
  local work=$dir/$name
  mkdir -p "$work/in"
  if ! gatesyn ref --top "$top" --ignore-assertions "$@" "${libs[@]}" \
    --findings "$work/in/findings.txt" -o "$work/in/ref.v" "$dir/elab.v" > "$work/ref.log" 2>&1; then
    echo "$name reference failed" >> "$dir/summary.txt"
    return 4
  fi
  # an x of the reference (a read past the end of an array that is not a power
  # of two deep) may take any value, as the netlist may give any
  local golden_x=free
  grep -q "^x " "$work/in/findings.txt" && golden_x=dont_care
  awk -v m="$take" '$1=="module" && index($2, m"(")==1 {p=1} p {print} p && /^endmodule/ {p=0}' \
    "$net" > "$work/in/net.v"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ['%s'" "$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
    for lib in "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_c2_bm_bist_slow_1p08V_125C.lib; do
      printf ", '%s'" "$lib"
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "threads: $cores"
    echo "budget_wall_s: $budget"
    echo "report_json: 'report.json'"
  } > "$work/job.yaml"
  local start status
  start=$(date +%s)
  (cd "$work" && eqcheck --config job.yaml > equiv.log 2>&1)
  status=$?
  echo "$name exit $status seconds $(( $(date +%s) - start )) golden_x $golden_x" >> "$dir/summary.txt"
  return $status
}

first=0
boxes=()
for unit in "${units[@]}"; do
  prove "$unit" "$unit" "$unit"
  status=$?
  [ "$first" -eq 0 ] && [ "$status" -ne 0 ] && first=$status
  boxes+=(--blackbox "$unit")
done

prove top lgn_build lgn_build "${boxes[@]}"
status=$?
[ "$first" -eq 0 ] && [ "$status" -ne 0 ] && first=$status

echo "$first" > "$dir/exit.txt"
cat "$dir/summary.txt"
