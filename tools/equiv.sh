#!/bin/bash
# eqcheck of one routed unit netlist against its RTL
# Usage: tools/equiv.sh UNIT SYN_DIR PNR_DIR OUT_DIR "CELL_LIBS" "MACRO_LIBS" BUDGET_S
# SYN_DIR holds the unit's synthesis run with its stages, PNR_DIR its layout.
set -u
unit=$1
syn=$(realpath "$2")
pnr=$(realpath "$3")
out=$4
cell_libs=$5
macro_libs=$6
budget=$7
root=$(pwd -P)

routed=$pnr/results/asap7/$unit/base/6_final.v
for need in "$syn/netlist.v" "$syn/stages" "$routed"; do
  if [ ! -e "$need" ]; then
    echo "$unit: $need is missing"
    exit 1
  fi
done

# eqcheck refuses links and inputs in its own folder, so the inputs go one
# folder below a real one
rm -rf "$out" && mkdir -p "$out/in"
out=$(realpath "$out")
cd "$out" || exit 1
cp "$routed" in/net.v
cp -r "$syn/stages" in/st

lib_options=()
lib_list=()
for lib in $cell_libs $macro_libs; do
  lib_options+=(--lib "$lib")
  lib_list+=("'$lib'")
done
gatesyn ref --top "$unit" "${lib_options[@]}" -o in/ref.v --findings in/findings.txt \
  --ignore-assertions -G L5_EN=1 -D CPG_RAM_MACROS -I "$root/rtl" -y "$root/rtl" +libext+.v \
  "$root/rtl/$unit.v" > ref.log 2>&1 || { echo "$unit: reference failed, see $out/ref.log"; exit 1; }

clocks="'clk'"
if grep -q "input fe_clk" in/net.v; then
  clocks="'clk', 'fe_clk'"
fi
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(IFS=,; echo "${lib_list[*]}")]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$clocks]"
  echo "control_rule: off"
  echo "hints: ['in/st']"
  echo "budget_wall_s: $budget"
} > job.yaml

start=$(date +%s)
eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
verdict=$(grep -o 'Verdict: [A-Z_]*' eqcheck.log | tail -1)
echo "$unit: eqcheck exit $status, ${verdict:-no verdict}, $(( $(date +%s) - start )) s, see $out/eqcheck.log"
exit $status
