#!/usr/bin/env bash
# Run every mutant of the table against its test
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
known=dv/mutants/known_survivors.tsv
jobs=${MUTANT_JOBS:-2}
max_waived=2
[ -f "$table" ] || { echo "mutants: no table"; exit 1; }
export BUILD=${BUILD:-build}
mkdir -p "$BUILD/mutants"
start=$(date +%s)

# Look up a row of a list and give its reason
listed() {
  [ -f "$2" ] && awk -F'\t' -v id="$1" '$1 == id && $NF != "" { print $NF; found = 1 } END { exit !found }' "$2"
}

# Prove the rows listed as equivalent first, since their tests cannot kill them
echo "mutants: $(($(wc -l < "$table") - 1)) mutants, $jobs at a time"
tail -n +2 "$equivalent" | cut -f1 \
  | xargs -r -P "$jobs" -n 1 bash dv/mutants/prove.sh | tee "$BUILD/mutants/proofs.txt"

# Run every mutant without a finished proof against its test
tail -n +2 "$table" | tr '\n' '\0' \
  | xargs -0 -P "$jobs" -I{} bash dv/mutants/run_one.sh {} \
  | tee "$BUILD/mutants/results.txt"

# Count outcomes, a survivor passes only with a waiver
killed=0
proved=0
waived_count=0
known_count=0
failed=0
while read -r id outcome rest; do
  if [ "$outcome" = KILLED ]; then
    killed=$((killed + 1))
    continue
  fi
  if [ "$outcome" = PROVED ]; then
    proved=$((proved + 1))
    continue
  fi
  if [ "$outcome" = SURVIVED ] && reason=$(listed "$id" "$waived"); then
    echo "mutants: $id survived, waived: $reason"
    waived_count=$((waived_count + 1))
    continue
  fi
  if [ "$outcome" = SURVIVED ] && reason=$(listed "$id" "$known"); then
    echo "mutants: $id KNOWN-SURVIVOR, not accepted: $reason"
    known_count=$((known_count + 1))
  else
    echo "mutants: $id $outcome"
  fi
  failed=$((failed + 1))
done < "$BUILD/mutants/results.txt"

# Every row must report a result
total=$(($(wc -l < "$table") - 1))
reported=$(grep -c . "$BUILD/mutants/results.txt")
if [ "$reported" -ne "$total" ]; then
  echo "mutants: $reported results for $total rows"
  failed=$((failed + 1))
fi

# Hold the waivers to their limit
rows=0
[ -f "$waived" ] && rows=$(tail -n +2 "$waived" | grep -c .)
if [ "$rows" -gt "$max_waived" ]; then
  echo "mutants: $rows waived rows, at most $max_waived are allowed"
  failed=$((failed + 1))
fi

echo "mutants: $killed killed, $proved proved equivalent, $waived_count waived, $known_count known survivors, $failed failed"
echo "mutants: finished in $(($(date +%s) - start)) s"
echo "$((killed + proved)) passed, $failed failed"
[ "$failed" -eq 0 ]
