#!/usr/bin/env bash
# Run mutants from the table, each on its own copy of the tree
#
# Usage: scripts/mutants_run.sh [UNIT...]
# With no unit, every row runs. The committed tree is copied, and each
# unit's test must first pass on an unmutated copy. A mutant is killed
# when its test reports failed checks, a fatal error or an assertion, the
# testbench's cycle watchdog included. A copy that does not compile is a
# build error, and a wall-clock time-out or a test that stops without a
# failed check is no kill; each is reported and makes the run fail, as
# does a survivor. A survivor listed in dv/mutants/waivers.tsv is
# reported as waived, and one listed in dv/tb/known_issues.txt as
# mutant-ID is reported as a known issue and does not fail the run.
set -uo pipefail

table=dv/mutants/mutants.tsv
work=build/mutants
limit=${MUTANT_TIMEOUT:-900}
units=" $* "
waivers=dv/mutants/waivers.tsv
known_list=dv/tb/known_issues.txt
known=0
mkdir -p "$work"
killed=0
other=0
baselines=" "

# Copy the committed tree
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  git archive HEAD | tar -C "$1" -xf -
}

# A failed check, a fatal error or an assertion in the test's output or
# in the logs it kept in the copy's build folder
caught() {
  grep -q -r -E '^[0-9]+ passed, [1-9][0-9]* failed|FATAL|[Ff]atal|[Aa]ssert|watchdog|^ERROR|%Error' "$1" "$2"
}

while IFS=$'\t' read -r id unit file line class old new test; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  [[ "$units" == "  " || "$units" == *" $unit "* ]] || continue
  if [[ "$baselines" != *" $unit "* ]]; then
    base=$work/base_$unit
    make_copy "$base"
    if ! timeout "$limit" make -s -C "$base" "$test" > "$base/baseline.log" 2>&1; then
      echo "baseline of $unit fails on the unmutated tree, see $base/baseline.log"
      exit 1
    fi
    baselines="$baselines$unit "
  fi
  copy=$work/$id
  make_copy "$copy"
  current=$(sed -n "${line}p" "$copy/$file")
  mkdir -p "$copy/build"
  if [[ "$current" != "$old" ]]; then
    echo "$id gone: $file:$line no longer holds the drawn text"
    other=$((other + 1))
    continue
  fi
  LINE=$line NEW=$new awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
  if ! (cd "$copy" && slang -q --allow-toplevel-iface-ports -f rtl/common.f -f "rtl/$unit.f" \
    > mutant_build.log 2>&1); then
    echo "$id build error: $file:$line"
    other=$((other + 1))
    continue
  fi
  timeout "$limit" make -s -C "$copy" "$test" > "$copy/mutant_test.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "$id time-out after ${limit}s: $file:$line"
    other=$((other + 1))
  elif [[ $status -ne 0 ]] && caught "$copy/mutant_test.log" "$copy/build"; then
    echo "$id killed by $test"
    killed=$((killed + 1))
    rm -rf "$copy"
  elif [[ $status -ne 0 ]]; then
    echo "$id test stopped without a failed check (no kill): see $copy/mutant_test.log"
    other=$((other + 1))
  elif [[ -f "$waivers" ]] && grep -q "^$id	" "$waivers"; then
    echo "$id survived, waived: $(grep "^$id	" "$waivers" | cut -f2)"
    killed=$((killed + 1))
  elif [[ -f "$known_list" ]] && grep -q "^mutant-$id	" "$known_list"; then
    echo "$id SURVIVED, KNOWN ISSUE: $(grep "^mutant-$id	" "$known_list" | cut -f2)"
    known=$((known + 1))
  else
    echo "$id SURVIVED $test: $file:$line"
    other=$((other + 1))
  fi
done < "$table"

[[ $known -gt 0 ]] && echo "$known survivors listed as known issues"
echo "$killed passed, $other failed"
[[ $other -eq 0 ]]
