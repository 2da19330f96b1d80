#!/usr/bin/env bash
# Apply one mutant to a copy and run its test
set -uo pipefail
IFS=$'\t' read -r id unit class file line old new test <<< "$1"
build=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-1200}
work="$build/$id"
rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/rtl"
target="$work/$file"

# Check that the line is still there
current=$(sed -n "${line}p" "$target" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
if [ "$current" != "$old" ]; then
  echo "$id GONE $unit $file:$line"
  exit 0
fi

# Replace the line, keeping its indent
indent=$(sed -n "${line}p" "$target" | sed 's/[^[:space:]].*//')
NEWLINE="$indent$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEWLINE}\n" }' "$target"

# Run the test on the copy
timeout "$limit" make --no-print-directory "$test" RTL="$work/rtl" BUILD="$work/build" >"$work/log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  echo "$id TIMEOUT $unit $file:$line $test"
elif grep -q '%Error: Exiting due to' "$work/log"; then
  echo "$id NOBUILD $unit $file:$line $test"
elif [ $status -ne 0 ]; then
  echo "$id KILLED $unit $file:$line $test"
else
  echo "$id SURVIVED $unit $file:$line $test"
fi
