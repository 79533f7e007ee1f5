#!/usr/bin/env bash
# Run one proof and report its result
#
# Usage: run_proof.sh SBY_FILE TASK BUILD_DIR
# Only a pass exits 0. A failed, undecided or timed-out proof, a missing
# tool or an unreadable status exits 1.

set -u

sby_file=$1
task=$2
build_dir=$3

name=$(basename "$sby_file" .sby)
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)
work="$build_dir/${name}_${task}"
log="$build_dir/${name}_${task}.log"

# Check the tools
for tool in sby yosys yosys-abc; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal $name $task: FAIL (missing $tool)"
    exit 1
  fi
done

# Read the mode, depth and engine from the task's lines of the file
field() {
  awk -v section="$1" -v key="$2" -v task="$task" '
    /^\[/ { in_section = ($0 == "[" section "]"); next }
    in_section {
      line = $0
      if (line ~ /^[a-z0-9_]+:/) {
        split(line, parts, ":")
        if (parts[1] != task) next
        sub(/^[a-z0-9_]+: */, "", line)
      }
      if (key == "" ) { print line; exit }
      split(line, words, " ")
      if (words[1] == key) { print words[2]; exit }
    }' "$sby_file"
}

mode=$(field options mode)
depth=$(field options depth)
engine=$(field engines "")
if [ "$mode" = prove ] && [ "$engine" = "abc pdr" ]; then
  depth_text="unbounded"
elif [ "$mode" = prove ]; then
  depth_text="induction depth ${depth:-20}"
else
  depth_text="depth ${depth:-20}"
fi

# Run
echo "formal $name $task: running ($mode, $engine)"
start=$(date +%s)
# Paths in the sby file are relative to its folder
(cd "$(dirname "$sby_file")" && TMPDIR=/tmp sby -f "$(basename "$sby_file")" -d "$work" "$task") > "$log" 2>&1
status_code=$?
seconds=$(( $(date +%s) - start ))

# Report only what the status file says
result=$(awk 'NR == 1 { print $1 }' "$work/status" 2>/dev/null)
if [ "$status_code" -eq 0 ] && [ "$result" = PASS ]; then
  echo "formal $name $task: PASS ($mode, $depth_text, $engine, ${seconds} s)"
  exit 0
fi
echo "formal $name $task: FAIL (status ${result:-none}, sby exit $status_code, ${seconds} s, log $log)"
grep -E "failed assertion|Assert|ERROR|TIMEOUT|UNKNOWN" "$log" | head -5
exit 1
