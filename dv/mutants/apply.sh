#!/usr/bin/env bash
# Apply one mutant row to a copy of the RTL
set -uo pipefail
cd "$(dirname "$0")/../.."
IFS=$'\t' read -r id unit class file line old new test <<< "$1"
work=$2

# Copy the RTL
rm -rf "$work/rtl"
mkdir -p "$work"
cp -r rtl "$work/rtl"
target="$work/$file"
[ -f "$target" ] || { echo "apply: $id has no file $file"; exit 2; }

# Find the line by its old text, since other teams move lines. A text that repeats in
# its file is told apart by the next line's text in anchors.tsv, then by the listed number.
next=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/anchors.tsv 2>/dev/null)
found=$(OLD="$old" NEXT="$next" LINE="$line" perl -e '
  @text = map { s/^\s+//; s/\s+$//; $_ } <>;
  for $i (0 .. $#text) {
    next unless $text[$i] eq $ENV{OLD};
    $j = $i + 1;
    $j++ while $j <= $#text && $text[$j] eq "";
    push @all, $i + 1;
    push @anchored, $i + 1 if $ENV{NEXT} ne "" && $j <= $#text && $text[$j] eq $ENV{NEXT};
  }
  @pick = @anchored ? @anchored : @all;
  if (!@pick) { print "gone"; exit }
  @pick = sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @pick;
  if (@pick > 1 && abs($pick[0] - $ENV{LINE}) == abs($pick[1] - $ENV{LINE})) { print "tie"; exit }
  print $pick[0]' "$target")
case "$found" in
  gone)
    echo "apply: $id line gone from $file"
    exit 2
    ;;
  tie)
    echo "apply: $id text found at two lines equally near $file:$line"
    exit 3
    ;;
esac
[ "$found" = "$line" ] || echo "apply: $id moved from $file:$line to $found"

# Replace the line, keeping its indent
indent=$(sed -n "${found}p" "$target" | sed 's/[^[:space:]].*//')
NEWLINE="$indent$new" LINE="$found" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEWLINE}\n" }' "$target"
echo "$found" > "$work/line"
