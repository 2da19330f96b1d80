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

# Start the proofs of the rows listed as equivalent, and beside them the tests of every other
# row, the slowest tests first, so that the jobs end close together
slow_first="test-ptw test-sdn test-l1d test-csr test-rni test-pwc test-l2s test-axi test-common"
job() {
  case $1 in
    prove:*) bash dv/mutants/prove.sh "${1#prove:}" | sed 's/^/proof /' ;;
    *) bash dv/mutants/run_one.sh "$1" ;;
  esac
}
export -f job
echo "mutants: $(($(wc -l < "$table") - 1)) mutants, $jobs at a time"
listed_ids=" $(tail -n +2 "$equivalent" | cut -f1 | tr '\n' ' ')"
{
  tail -n +2 "$equivalent" | cut -f1 | sed 's/^/prove:/'
  tail -n +2 "$table" | awk -F'\t' -v order="$slow_first" -v listed="$listed_ids" '
    BEGIN { n = split(order, names, " "); for (i = 1; i <= n; i++) rank[names[i]] = i }
    index(listed, " " $1 " ") == 0 { print ($8 in rank ? rank[$8] : n + 1) "\t" NR "\t" $0 }' \
    | sort -t "$(printf '\t')" -k1,1n -k2,2n | cut -f3-
} | tr '\n' '\0' | xargs -0 -r -P "$jobs" -I{} bash -c 'job "$1"' _ {} | tee "$BUILD/mutants/first.txt"
sed -n 's/^proof //p' "$BUILD/mutants/first.txt" > "$BUILD/mutants/proofs.txt"
grep -v '^proof ' "$BUILD/mutants/first.txt" > "$BUILD/mutants/results.txt"

# Run the listed rows whose proof did not finish against their tests
tail -n +2 "$table" | awk -F'\t' -v listed="$listed_ids" 'index(listed, " " $1 " ") > 0' | tr '\n' '\0' \
  | xargs -0 -r -P "$jobs" -I{} bash dv/mutants/run_one.sh {} \
  | tee -a "$BUILD/mutants/results.txt"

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
