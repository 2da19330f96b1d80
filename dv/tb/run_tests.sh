#!/usr/bin/env bash
# Run cluster tests and tally them

set -u
build=$1
label=$2
plusargs=$3
known_file=$4
shift 4
bin=$build/Vtb_top
jobs=${TB_JOBS:-$(nproc)}
limit=${TB_TIMEOUT:-1200}

if [ ! -x "$bin" ]; then
  echo "$label: $bin is missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# Read the known failures: a test or test:seed, an optional build label, the failing check in
# double quotes, then the reason. The check is a shell pattern matched within a CHECK FAIL line.
declare -A known_checks
entry_re='^([^[:space:]#]+)[[:space:]]+((tb[0-9]+)[[:space:]]+)?"([^"]+)"[[:space:]]+[^[:space:]]'
if [ -f "$known_file" ]; then
  while IFS= read -r line; do
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ ! $line =~ $entry_re ]]; then
      echo "$label: FAIL unparsed line in $known_file: $line"
      echo "0 passed, 1 failed"
      exit 1
    fi
    scope=${BASH_REMATCH[3]}
    [ -z "$scope" ] || [ "$scope" = "$label" ] || continue
    known_checks[${BASH_REMATCH[1]}]+="${BASH_REMATCH[4]}"$'\n'
  done < "$known_file"
fi

# Run one test and leave its verdict beside its log
run_one() {
  local entry=$1 name=${1%%:*} seed=1 log rc
  [[ $1 == *:* ]] && seed=${1#*:}
  log=$build/$name.$seed.log
  # Name the coverage file of each test in a coverage build
  local coverage=
  [ -n "${TB_COVERAGE_DIR:-}" ] && coverage=+verilator+coverage+file+$TB_COVERAGE_DIR/$name.$seed.dat
  local start=$SECONDS
  timeout "$limit" "$bin" +test="$name" +seed="$seed" +verilator+seed+"$seed" $plusargs $coverage > "$log" 2>&1
  rc=$?
  echo $((SECONDS - start)) > "$log.seconds"
  if [ $rc -eq 0 ] && grep -q '^1 passed, 0 failed$' "$log"; then
    echo pass > "$log.verdict"
  elif [ $rc -eq 124 ]; then
    echo "timeout after ${limit} s" > "$log.verdict"
  else
    echo "fail, exit $rc" > "$log.verdict"
  fi
  echo "$label: done  $entry in $(cat "$log.seconds") s, $(cat "$log.verdict")"
}

# Print each failed check of a failed run as known or unexpected. A run is known only when it
# ended at its own verdict with no simulator error, and every check matches its entries.
judge() {
  local entry=$1 log=$2 verdict=$3 patterns check pattern found status=0
  patterns=${known_checks[$entry]:-}${known_checks[${entry%%:*}]:-}
  [ -n "$patterns" ] || status=1
  if [[ $verdict == timeout* ]]; then
    echo "$label:   unexpected: $verdict"
    return 1
  fi
  if ! grep -q "^TEST ${entry%%:*} tiles [0-9]* seed [0-9]*: FAIL$" "$log"; then
    echo "$label:   unexpected: no verdict line, last line: $(tail -n 1 "$log" | cut -c 1-200)"
    status=1
  fi
  while IFS= read -r check; do
    echo "$label:   unexpected: $(cut -c 1-240 <<< "$check")"
    status=1
  done < <(sed '/^TEST .*: FAIL$/q' "$log" | grep -E '%Error|%Fatal' | head -n 3)
  while IFS= read -r check; do
    found=0
    while IFS= read -r pattern; do
      # A watchdog expiry matches only an entry that names the watchdog itself
      [ -n "$pattern" ] && [[ $check == *$pattern* ]] && { [[ $check != watchdog:* ]] || [[ $pattern == watchdog:* ]]; } &&
        found=1
    done <<< "$patterns"
    [ $found -eq 1 ] || status=1
    echo "$label:   $([ $found -eq 1 ] && echo known || echo unexpected): $check"
  done < <(sed -n 's/^\[[0-9]*\] CHECK FAIL //p' "$log")
  grep -q '^\[[0-9]*\] CHECK FAIL ' "$log" || { echo "$label:   unexpected: no CHECK FAIL line"; status=1; }
  return $status
}

if [ $# -eq 0 ]; then
  echo "$label: no tests given"
  echo "0 passed, 1 failed"
  exit 1
fi

# Start the tests named in TB_FIRST before the others and in its order, so that the longest
# ones do not end last
first=" ${TB_FIRST:-} "
order=()
for name in ${TB_FIRST:-}; do
  for entry in "$@"; do
    [ "${entry%%:*}" = "$name" ] && order+=("$entry")
  done
done
for entry in "$@"; do
  [[ $first == *" ${entry%%:*} "* ]] || order+=("$entry")
done

echo "$label: running $# tests, $jobs at a time"
run_start=$SECONDS
for entry in "${order[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "$label: start $entry"
  run_one "$entry" &
done
wait

passed=0
failed=0
known=0
for entry in "$@"; do
  name=${entry%%:*}
  seed=1
  [[ $entry == *:* ]] && seed=${entry#*:}
  log=$build/$name.$seed.log
  verdict=$(cat "$log.verdict" 2>/dev/null || echo "no verdict")
  listed=${known_checks[$entry]:-}${known_checks[$name]:-}
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    echo "$label: PASS       $entry${listed:+ (listed as a known failure, remove it from the list)}"
    continue
  fi
  failed=$((failed + 1))
  report=$(judge "$entry" "$log" "$verdict")
  if [ $? -eq 0 ]; then
    known=$((known + 1))
    echo "known failure" > "$log.verdict"
    echo "$label: KNOWN-FAIL $entry ($verdict)"
  else
    echo "$label: FAIL       $entry ($verdict)"
  fi
  echo "$report"
  echo "$label:   log $log"
done

# List the slowest tests, so that a test that grows is seen
echo "$label: slowest tests, wall-clock seconds of each, $((SECONDS - run_start)) s for all $# at $jobs at a time"
for entry in "$@"; do
  name=${entry%%:*}
  seed=1
  [[ $entry == *:* ]] && seed=${entry#*:}
  echo "$(cat "$build/$name.$seed.log.seconds" 2>/dev/null || echo 0) $entry"
done | sort -rn | head -n "${TB_SLOWEST:-15}" | while read -r seconds entry; do
  printf '%s:   %5d s  %s\n' "$label" "$seconds" "$entry"
done

echo "$label: $passed passed, $failed failed, of which $known are known failures"
echo "$passed passed, $((failed - known)) failed"
[ $((failed - known)) -eq 0 ]
