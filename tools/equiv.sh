#!/bin/sh
# Equivalence of a netlist and its RTL
set -e

top=$1
netlist=$2
stages=$3
work=$4
lists=$5
params=$6
libs=$7

# Gather inputs one folder below the working folder, which the checker requires
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
rm -rf "$work/in/stages"
cp -r "$stages" "$work/in/stages"

# Write the reference from the RTL, macros as black boxes
echo "equiv: writing the reference of $top"
options=""
for list in $lists; do options="$options -f $list"; done
for param in $params; do options="$options -G $param"; done
for lib in $libs; do options="$options --lib $lib"; done
gatesyn ref --top "$top" $options --findings "$work/in/ref.found" -o "$work/in/ref.v"

# Let an x of the RTL take any value, where the reference has one
golden_x=free
if grep -q '^x ' "$work/in/ref.found"; then
  golden_x=dont_care
  echo "equiv: the RTL holds x values, so they are compared as don't care"
fi

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for lib in $libs; do printf "%s'%s'" "$separator" "$lib"; separator=", "; done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIV_WALL_S:-3600}"
  echo "report_json: 'report.json'"
  echo "log_file: 'equiv.log'"
} > "$work/job.yaml"

# Prove the netlist, passing on exit 0 alone
echo "equiv: proving $netlist"
cd "$work"
status=0
eqcheck --config job.yaml || status=$?
if [ "$status" -ne 0 ]; then
  echo "equiv: FAIL, not proved (eqcheck exit $status, see $work/equiv.log)"
  exit 1
fi
echo "equiv: proved"
