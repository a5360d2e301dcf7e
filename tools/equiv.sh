#!/bin/bash
# eqcheck of one unit netlist, routed or synthesized, against its RTL
# Usage: tools/equiv.sh UNIT SYN_DIR NETLIST OUT_DIR "CELL_LIBS" "MACRO_LIBS" BUDGET_S [GOLDEN_X]
# SYN_DIR holds the unit's synthesis run with its stages. GOLDEN_X is free
# (the default) or dont_care.
set -u
unit=$1
syn=$(realpath "$2")
netlist=$3
out=$4
cell_libs=$5
macro_libs=$6
budget=$7
golden_x=${8:-free}
root=$(pwd -P)

for need in "$syn/netlist.v" "$syn/stages" "$netlist"; do
  if [ ! -e "$need" ]; then
    echo "$unit: $need is missing"
    exit 1
  fi
done

# eqcheck refuses links and inputs in its own folder, so the inputs go one
# folder below a real one
netlist=$(realpath "$netlist")
rm -rf "$out" && mkdir -p "$out/in"
out=$(realpath "$out")
cd "$out" || exit 1
cp "$netlist" in/net.v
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
  echo "golden_x: $golden_x"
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
