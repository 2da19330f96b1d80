#!/usr/bin/env bash
# Prove a surviving mutant equivalent with yosys
set -uo pipefail
cd "$(dirname "$0")/../.."
id=$1
table=dv/mutants/mutants.tsv
build=${BUILD:-build}/mutants
work="$build/proof/$id"
limit=${PROOF_TIMEOUT:-900}

# Read the proof settings, a dash for none
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/equivalent.tsv)
[ -n "$row" ] || { echo "$id NOPROOF no row in equivalent.tsv"; exit 0; }
IFS=$'\t' read -r _ top params env reason <<< "$row"
[ "$params" = - ] && params=""
[ "$env" = - ] && env=""

# Apply the mutant to a copy of its own
mutant=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$mutant" ] || { echo "$id NOPROOF no row in mutants.tsv"; exit 0; }
rm -rf "$work"
mkdir -p "$work"
bash dv/mutants/apply.sh "$mutant" "$work" > "$work/apply.log" 2>&1 \
  || { echo "$id NOPROOF $top mutant not applied"; exit 0; }
file=$(cut -f4 <<< "$mutant")
unit_f=$(grep -l "$(basename "$file")" rtl/*.f | grep -v tile.f | head -1)
[ -n "$unit_f" ] || { echo "$id NOPROOF $top no file list for $file"; exit 0; }
unit_f=${unit_f#rtl/}

# Build each side flat, with every register output cut into an input of its own.
# The cut comes before async2sync, which would move the register off its named wire.
gold_abs=$(realpath rtl)
gate_abs=$(realpath "$work/rtl")
env_abs=""
[ -n "$env" ] && env_abs=$(realpath "$env")
G_args=""
for p in $params; do
  G_args="$G_args -G $p"
done
script="$work/equiv.ys"
: > "$script"
for side in gold gate; do
  src=$gold_abs
  [ $side = gate ] && src=$gate_abs
  cat >> "$script" <<YS
read_slang --ignore-assertions -F $src/common.f -F $src/$unit_f $env_abs --top $top$G_args
hierarchy -top $top
setattr -mod -unset keep_hierarchy
proc
flatten
memory_map
expose -dff -cut
async2sync
opt_clean
rename $top $side
design -stash $side
YS
done

# Share inputs and register state, then compare outputs and next state one cycle on
cat >> "$script" <<YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt
sat -verify -seq 2 -prove-skip 1 -prove-asserts miter
YS

# Run the proof, an unfinished one is no proof
start=$(date +%s)
timeout "$limit" yosys -q -l "$work/equiv.log" "$script" > "$work/equiv.out" 2>&1
status=$?
seconds=$(($(date +%s) - start))
if [ $status -eq 0 ] && grep -q 'no model found: SUCCESS!' "$work/equiv.log"; then
  echo "$id PROVED $top ${seconds} s"
elif [ $status -eq 124 ]; then
  echo "$id NOPROOF $top timed out after $limit s"
else
  result=$(grep -o -m 1 -E 'model found: FAIL!|ERROR:.*' "$work/equiv.log")
  echo "$id NOPROOF $top ${seconds} s ${result:-no result}"
fi
