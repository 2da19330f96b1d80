#!/usr/bin/env bash
# Run every mutant of the table against its test
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
known=dv/mutants/known_survivors.tsv
jobs=${MUTANT_JOBS:-4}
[ -f "$table" ] || { echo "mutants: no table"; exit 1; }
export BUILD=${BUILD:-build}
mkdir -p "$BUILD/mutants"

echo "mutants: $(($(wc -l < "$table") - 1)) mutants, $jobs at a time"
tail -n +2 "$table" | tr '\n' '\0' \
  | xargs -0 -P "$jobs" -I{} bash dv/mutants/run_one.sh {} \
  | tee "$BUILD/mutants/results.txt"

# Prove the survivors listed as equivalent, all at once
: > "$BUILD/mutants/proofs.txt"
if [ -f "$equivalent" ]; then
  while read -r id outcome rest; do
    [ "$outcome" = SURVIVED ] || continue
    grep "^$id"$'\t' "$equivalent" || true
  done < "$BUILD/mutants/results.txt" | tr '\t' ' ' \
    | xargs -r -P "$jobs" -L 1 bash dv/mutants/prove.sh | tee "$BUILD/mutants/proofs.txt"
fi

# Count outcomes, a waived survivor needs a reason in the waiver list
killed=$(grep -c ' KILLED ' "$BUILD/mutants/results.txt")
failed=0
while read -r id outcome rest; do
  [ "$outcome" = KILLED ] && continue
  if [ "$outcome" = SURVIVED ] && grep -q "^$id PROVED" "$BUILD/mutants/proofs.txt"; then
    echo "mutants: $id proved equivalent"
    continue
  fi
  if [ "$outcome" = SURVIVED ] && [ -f "$waived" ] && grep -q "^$id"$'\t' "$waived"; then
    echo "mutants: $id survived, waived: $(grep "^$id"$'\t' "$waived" | cut -f2)"
    continue
  fi
  if [ "$outcome" = SURVIVED ] && [ -f "$known" ] && grep -q "^$id"$'\t' "$known"; then
    echo "mutants: $id KNOWN-SURVIVOR: $(grep "^$id"$'\t' "$known" | cut -f2)"
    continue
  fi
  echo "mutants: $id $outcome"
  failed=$((failed + 1))
done < "$BUILD/mutants/results.txt"
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
