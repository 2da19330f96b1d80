#!/usr/bin/env bash
# Routed design verdict

set -u

run_dir=$1
design=$2
log_dir=$run_dir/logs/asap7/$design/base
report_dir=$run_dir/reports/asap7/$design/base
summary=$run_dir/summary.txt
figures=$run_dir/figures.txt
failures=0

fail() {
  echo "pnr: FAIL $*"
  failures=$((failures + 1))
}

# Read one figure of the check summary
figure() {
  awk -v key="$1" '$1 == key { print $2; found = 1 } END { if (!found) exit 1 }' "$summary"
}

[ -s "$summary" ] || { echo "pnr: FAIL no check summary in $summary"; exit 1; }
: > "$figures"

# Require every net routed
unrouted=$(figure unrouted_nets) || fail "no unrouted net count in $summary"
nets=$(figure nets) || fail "no net count in $summary"
if [ -n "${unrouted:-}" ]; then
  echo "pnr: $unrouted of ${nets:-?} nets unrouted"
  [ "$unrouted" -eq 0 ] || fail "$unrouted nets unrouted"
fi

# Take the router's last violation count
route_log=$log_dir/5_2_route.log
drc=""
if [ -s "$route_log" ]; then
  drc=$(grep -o 'Number of violations = [0-9]*' "$route_log" | tail -n 1 | awk '{ print $NF }')
fi
if [ -z "$drc" ]; then
  fail "no violation count in $route_log"
else
  echo "pnr: router reports $drc DRC violations"
  [ "$drc" -eq 0 ] || fail "$drc DRC violations"
fi
drc_report=$report_dir/5_route_drc.rpt
if [ -s "$drc_report" ]; then
  listed=$(grep -c 'violation type' "$drc_report")
  echo "pnr: $listed violations listed in $drc_report"
  [ "$listed" -eq 0 ] || fail "$listed violations listed in the DRC report"
fi

# Require non-negative slack at both corners
for key in setup_wc_ps hold_wc_ps setup_bc_ps hold_bc_ps; do
  slack=$(figure "$key") || { fail "no $key in $summary"; continue; }
  echo "pnr: $key $slack"
  echo "$key $slack" >> "$figures"
  awk -v s="$slack" 'BEGIN { exit !(s + 0 >= 0) }' || fail "$key is negative ($slack)"
done

# Collect the size, wire length, run time and memory
wirelength=""
[ -s "$route_log" ] && wirelength=$(grep -o 'Total wire length = [0-9.]*' "$route_log" | tail -n 1 | awk '{ print $NF }')
[ -n "$wirelength" ] || fail "no wire length in $route_log"
peak_kb=$(cat "$log_dir"/*.log 2>/dev/null | grep -o 'Peak memory: [0-9]*KB' | awk '{ value = substr($3, 1, length($3) - 2) + 0; if (value > peak) peak = value } END { print peak + 0 }')
[ "$peak_kb" -gt 0 ] || fail "no peak memory in $log_dir"
for key in cells macros area_um2 core_um2 utilization_pct clock_min_bc_ps clock_max_bc_ps; do
  value=$(figure "$key") || { fail "no $key in $summary"; continue; }
  echo "$key $value" >> "$figures"
done
{
  echo "drc_violations ${drc:-unknown}"
  echo "unrouted_nets ${unrouted:-unknown}"
  echo "wirelength_um ${wirelength:-unknown}"
  echo "peak_memory_mb $((peak_kb / 1024))"
  [ -s "$run_dir/run_seconds.txt" ] && echo "flow_seconds $(cat "$run_dir/run_seconds.txt")"
} >> "$figures"
echo "pnr: figures"
sed 's/^/pnr:   /' "$figures"

if [ "$failures" -ne 0 ]; then
  echo "pnr: $failures checks failed"
  exit 1
fi
echo "pnr: routed design passes"
