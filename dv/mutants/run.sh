#!/usr/bin/env bash
# Run every mutant of the table against its test
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
jobs=${MUTANT_JOBS:-4}
[ -f "$table" ] || { echo "mutants: no table"; exit 1; }
export BUILD=${BUILD:-build}
mkdir -p "$BUILD/mutants"

echo "mutants: $(($(wc -l < "$table") - 1)) mutants, $jobs at a time"
tail -n +2 "$table" | tr '\n' '\0' \
  | xargs -0 -P "$jobs" -I{} bash dv/mutants/run_one.sh {} \
  | tee "$BUILD/mutants/results.txt"

# Count outcomes, a waived survivor needs a reason in the waiver list
killed=$(grep -c ' KILLED ' "$BUILD/mutants/results.txt")
failed=0
while read -r id outcome rest; do
  [ "$outcome" = KILLED ] && continue
  if [ "$outcome" = SURVIVED ] && [ -f "$equivalent" ] && grep -q "^$id"$'\t' "$equivalent"; then
    top=$(grep "^$id"$'\t' "$equivalent" | cut -f2)
    proof=$(bash dv/mutants/prove.sh "$id" "$top")
    echo "mutants: $proof"
    [[ "$proof" == *PROVED* ]] && continue
  fi
  if [ "$outcome" = SURVIVED ] && [ -f "$waived" ] && grep -q "^$id"$'\t' "$waived"; then
    echo "mutants: $id survived, waived: $(grep "^$id"$'\t' "$waived" | cut -f2)"
    continue
  fi
  echo "mutants: $id $outcome"
  failed=$((failed + 1))
done < "$BUILD/mutants/results.txt"
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
