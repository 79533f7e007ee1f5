#!/usr/bin/env bash
# Equivalence of one netlist against another
#
# Usage: equiv_netlists.sh TOP GOLDEN CANDIDATE OUT_DIR "CLOCKS" "LIBS" BUDGET_S [THREADS]
# Only an equivalent verdict exits 0. The check is one way, as that of a
# netlist against its RTL: each power-up of the candidate must act as one
# of the golden, so a pass chains with a pass of the golden against the RTL.

set -u
top=$1
golden=$2
candidate=$3
out_dir=$4
clocks=$5
libs=$6
budget=$7
threads=${8:-2}

fail() {
  echo "equivalence $top netlists: FAIL ($1)"
  echo "FAIL $1" > "$out_dir/result.txt"
  exit 1
}

# Check the tools and inputs
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
out_dir=$(cd "$out_dir" && pwd -P)
command -v eqcheck > /dev/null || fail "missing eqcheck"
for path in "$golden" "$candidate" $libs; do
  [ -f "$path" ] || fail "missing input $path"
done
cp "$golden" "$out_dir/in/golden.v"
cp "$candidate" "$out_dir/in/net.v"

# Write the job
clock_list=$(for c in $clocks; do printf "'%s', " "$c"; done | sed 's/, $//')
lib_list=$(for l in $libs; do printf "'%s', " "$l"; done | sed 's/, $//')
{
  echo "input_paths: ['in/golden.v', 'in/net.v']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$lib_list]"
  echo "mode: replace"
  echo "clock: [$clock_list]"
  if [ "$(echo $clocks | wc -w)" -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
} > "$out_dir/job.yaml"

# Run in the real folder, inputs one folder below
echo "equivalence $top netlists: $(basename "$candidate") against $(basename "$golden") (clocks $clocks, budget $budget s, $threads threads)"
start=$(date +%s)
(cd "$out_dir" && nice -n 10 eqcheck --config job.yaml > eq.log 2>&1)
status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -o "Verdict: [A-Z_-]*" "$out_dir/eq.log" | tail -1 | sed 's/Verdict: //')
if [ "$status" -eq 0 ] && [ "$verdict" = EQUIVALENT ]; then
  echo "equivalence $top netlists: PASS (equivalent, ${seconds} s)"
  echo "PASS equivalent ${seconds} s" > "$out_dir/result.txt"
  exit 0
fi
fail "verdict ${verdict:-none}, exit $status, ${seconds} s, see $out_dir/eq.log"
