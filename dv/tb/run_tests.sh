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

# Known failures: an entry, an optional build label, then the reason
known_entries=" ${TB_KNOWN_FAIL:-} "
if [ -f "$known_file" ]; then
  while read -r entry scope _; do
    case "$entry" in ''|'#'*) continue ;; esac
    if [ -z "${scope:-}" ] || [ "$scope" = "$label" ] || [[ "$scope" != tb* ]]; then
      known_entries+="$entry "
    fi
  done < "$known_file"
fi

is_known() {
  [[ "$known_entries" == *" $1 "* ]] || [[ "$known_entries" == *" ${1%%:*} "* ]]
}

# Run one test and leave its verdict beside its log
run_one() {
  local entry=$1 name=${1%%:*} seed=1 log rc
  [[ $1 == *:* ]] && seed=${1#*:}
  log=$build/$name.$seed.log
  # Name the coverage file of each test in a coverage build
  local coverage=
  [ -n "${TB_COVERAGE_DIR:-}" ] && coverage=+verilator+coverage+file+$TB_COVERAGE_DIR/$name.$seed.dat
  timeout "$limit" "$bin" +test="$name" +seed="$seed" +verilator+seed+"$seed" $plusargs $coverage > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^1 passed, 0 failed$' "$log"; then
    echo pass > "$log.verdict"
  elif [ $rc -eq 124 ]; then
    echo "timeout after ${limit} s" > "$log.verdict"
  else
    echo "fail, exit $rc" > "$log.verdict"
  fi
}

if [ $# -eq 0 ]; then
  echo "$label: no tests given"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "$label: running $# tests, $jobs at a time"
for entry in "$@"; do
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
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    if is_known "$entry"; then
      echo "$label: PASS       $entry (listed as a known failure, remove it from the list)"
    else
      echo "$label: PASS       $entry"
    fi
  else
    failed=$((failed + 1))
    first=$(grep -m 1 -E 'MISMATCH|TARGET .*FAIL|Error|watchdog' "$log" 2>/dev/null | cut -c 1-200)
    if is_known "$entry"; then
      known=$((known + 1))
      echo "$label: KNOWN-FAIL $entry ($verdict) $first"
    else
      echo "$label: FAIL       $entry ($verdict) $first"
    fi
    echo "$label:   log $log"
  fi
done

echo "$label: $passed passed, $failed failed, of which $known are known failures"
echo "$passed passed, $((failed - known)) failed"
[ $((failed - known)) -eq 0 ]
