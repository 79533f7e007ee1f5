#!/usr/bin/env bash
# Run mutants from the table, each on its own copy of the tree
#
# Usage: scripts/mutants_run.sh [UNIT...]
# With no unit, every row runs. A mutant is killed when its test fails,
# the testbench's cycle watchdog included. A copy that does not compile
# is a build error and a wall-clock time-out is no kill; both are
# reported and make the run fail, as does a survivor.
set -uo pipefail

table=dv/mutants/mutants.tsv
work=build/mutants
limit=${MUTANT_TIMEOUT:-900}
units=" $* "
mkdir -p "$work"
killed=0
other=0

while IFS=$'\t' read -r id unit file line class old new test; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  [[ "$units" == "  " || "$units" == *" $unit "* ]] || continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  current=$(sed -n "${line}p" "$copy/$file")
  if [[ "$current" != "$old" ]]; then
    echo "$id gone: $file:$line no longer holds the drawn text"
    other=$((other + 1))
    continue
  fi
  LINE=$line NEW=$new awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
  if ! (cd "$copy" && slang -q -f "rtl/$unit.f" > mutant_build.log 2>&1); then
    echo "$id build error: $file:$line"
    other=$((other + 1))
    continue
  fi
  timeout "$limit" make -s -C "$copy" "$test" > "$copy/mutant_test.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "$id time-out after ${limit}s: $file:$line"
    other=$((other + 1))
  elif [[ $status -ne 0 ]]; then
    echo "$id killed by $test"
    killed=$((killed + 1))
    rm -rf "$copy"
  else
    echo "$id SURVIVED $test: $file:$line"
    other=$((other + 1))
  fi
done < "$table"

echo "$killed passed, $other failed"
[[ $other -eq 0 ]]
