#!/usr/bin/env bash
# Apply one mutant to a copy and run its test
set -uo pipefail
IFS=$'\t' read -r id unit class file line old new test <<< "$1"
build=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-3600}
work="$build/$id"

# Skip the test of a mutant that is proved equivalent
if grep -q "^$id PROVED" "$build/proofs.txt" 2>/dev/null; then
  echo "$id PROVED $unit $file:$line $test not run"
  exit 0
fi
rm -rf "$work"
mkdir -p "$work"

# Apply the mutant where its old text now stands
bash dv/mutants/apply.sh "$1" "$work" > "$work/apply.log" 2>&1
case $? in
  0) ;;
  3)
    echo "$id AMBIGUOUS $unit $file:$line"
    exit 0
    ;;
  *)
    echo "$id GONE $unit $file:$line"
    exit 0
    ;;
esac
at=$(cat "$work/line")
moved=""
[ "$at" = "$line" ] || moved=" moved from $line"

# Run the test on the copy
start=$(date +%s)
timeout "$limit" make --no-print-directory "$test" RTL="$work/rtl" BUILD="$work/build" >"$work/log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
if [ $status -eq 124 ]; then
  outcome=TIMEOUT
elif grep -q '%Error: Exiting due to' "$work/log"; then
  outcome=NOBUILD
elif [ $status -ne 0 ]; then
  outcome=KILLED
else
  outcome=SURVIVED
fi
echo "$id $outcome $unit $file:$at $test ${seconds} s$moved"
