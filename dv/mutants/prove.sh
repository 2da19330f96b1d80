#!/usr/bin/env bash
# Prove a surviving mutant equivalent with eqy
set -uo pipefail
id=$1
top=$2
build=${BUILD:-build}/mutants
work="$build/$id"
[ -d "$work/rtl" ] || { echo "$id NOPROOF no mutated copy"; exit 0; }
file=$(awk -F'\t' -v id="$id" '$1 == id { print $4 }' dv/mutants/mutants.tsv)
unit_f=$(grep -l "$(basename "$file")" rtl/*.f | grep -v tile.f | head -1)
work_abs=$(realpath "$work")

# Write the equivalence job for the unit's top
cat > "$work/equiv.eqy" <<JOB
[gold]
read_slang --ignore-assertions -F $PWD/rtl/common.f -F $PWD/$unit_f --top $top
prep -top $top
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -F $work_abs/rtl/common.f -F $work_abs/$unit_f --top $top
prep -top $top
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
JOB

if (cd "$work" && timeout "${PROOF_TIMEOUT:-1200}" eqy -f equiv.eqy > eqy.log 2>&1) \
    && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "$id PROVED $top"
else
  echo "$id NOPROOF $top"
fi
