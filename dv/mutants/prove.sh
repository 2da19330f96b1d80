#!/usr/bin/env bash
# Prove a surviving mutant equivalent
set -uo pipefail
cd "$(dirname "$0")/../.."
id=$1
table=dv/mutants/mutants.tsv
build=${BUILD:-build}/mutants
work="$build/proof/$id"
limit=${MUTANT_PROOF_TIMEOUT:-1800}
proof_jobs=${PROOF_JOBS:-2}
list=${EQUIVALENT:-dv/mutants/equivalent.tsv}

# Read the proof settings, a dash for none
row=$(awk -F'\t' -v id="$id" '$1 == id' "$list")
[ -n "$row" ] || { echo "$id NOPROOF no row in $list"; exit 0; }
IFS=$'\t' read -r _ top params env method reason <<< "$row"
[ "$params" = - ] && params=""
[ "$env" = - ] && env=""
case "$method" in
  eqy | sby) ;;
  *)
    echo "$id NOPROOF $top unknown proof method '$method'"
    exit 0
    ;;
esac
[ "$method" = sby ] && [ -z "$env" ] && { echo "$id NOPROOF $top a reset proof needs an environment"; exit 0; }

# Apply the mutant to a copy of its own
mutant=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$mutant" ] || { echo "$id NOPROOF no row in mutants.tsv"; exit 0; }
rm -rf "$work"
mkdir -p "$work"
bash dv/mutants/apply.sh "$mutant" "$work/copy" > "$work/apply.log" 2>&1 \
  || { echo "$id NOPROOF $top mutant not applied"; exit 0; }
file=$(cut -f4 <<< "$mutant")
unit_f=$(grep -l "$(basename "$file")" rtl/*.f | grep -v tile.f | head -1)
[ -n "$unit_f" ] || { echo "$id NOPROOF $top no file list for $file"; exit 0; }
unit_f=${unit_f#rtl/}
gold_abs=$(realpath rtl)
gate_abs=$(realpath "$work/copy/rtl")
env_abs=""
[ -n "$env" ] && env_abs=$(realpath "$env")
G_args=""
for p in $params; do
  G_args="$G_args -G $p"
done

# Read one side flat
read_side() {
  cat <<YS
read_slang --ignore-assertions -F $1/common.f -F $1/$unit_f $env_abs --top $top$G_args
hierarchy -top $top
setattr -mod -unset keep_hierarchy
proc
flatten
memory_map
opt_clean
YS
}

# Write the eqy job, gold the design and gate the copy. Every register is cut into an
# input for its output and an output for its next value, reset included, and only ports
# keep their names, so eqy matches the registers by name and each partition is combinational.
write_eqy() {
  for side in gold gate; do
    src=$gold_abs
    [ $side = gate ] && src=$gate_abs
    echo "[$side]"
    read_side "$src"
    echo "expose -dff -cut"
    echo "rename -hide w:* i:* %d o:* %d"
    echo
  done
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 1"
}

# Write the sby job, a miter of both sides from the environment's reset
write_sby() {
  echo "[options]"
  echo "mode prove"
  echo
  echo "[engines]"
  echo "abc pdr"
  echo
  echo "[script]"
  for side in gold gate; do
    src=$gold_abs
    [ $side = gate ] && src=$gate_abs
    read_side "$src"
    echo "rename $top $side"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
}

# Run the proof, an unfinished one is no proof
start=$(date +%s)
if [ "$method" = eqy ]; then
  write_eqy > "$work/$id.eqy"
  (cd "$work" && timeout "$limit" eqy -j "$proof_jobs" -f "$id.eqy" > eqy.out 2>&1)
  status=$?
  log="$work/eqy.out"
  passed='DONE (PASS, rc=0)'
  failed='DONE (FAIL'
else
  write_sby > "$work/$id.sby"
  (cd "$work" && timeout "$limit" sby -f "$id.sby" > sby.out 2>&1)
  status=$?
  log="$work/sby.out"
  passed='DONE (PASS, rc=0)'
  failed='DONE (FAIL'
fi
seconds=$(($(date +%s) - start))
if [ $status -eq 0 ] && grep -qF "$passed" "$log"; then
  echo "$id PROVED $top by $method ${seconds} s"
elif [ $status -eq 124 ]; then
  echo "$id NOPROOF $top by $method timed out after $limit s"
elif grep -qF "$failed" "$log"; then
  echo "$id NOPROOF $top by $method ${seconds} s not proved"
else
  result=$(grep -o -m 1 -E 'ERROR.*' "$log")
  echo "$id NOPROOF $top by $method ${seconds} s ${result:-no result}"
fi
