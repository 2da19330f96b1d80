#!/usr/bin/env python3
# Coverage report per RTL unit

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--dat", required=True, help="merged coverage data file")
parser.add_argument("--exclusions", required=True)
parser.add_argument("--rtl", required=True, help="RTL tree, whose .f lists name the files")
parser.add_argument("--min", type=float, required=True, help="lowest total percentage")
parser.add_argument("--holes", required=True, help="file for the full list of uncovered blocks")
parser.add_argument("--tests", required=True, help="list of the cluster tests beside their data")
args = parser.parse_args()

failures = []

# Name the cluster tests whose data is missing, which make coverage has already judged
tests = Path(args.tests)
if tests.exists():
    entries = tests.read_text().split()
    lacking = []
    for entry in entries:
        name, _, seed = entry.partition(":")
        if not (tests.parent / f"{name}.{seed or 1}.dat").exists():
            lacking.append(entry)
    print(f"coverage: data of {len(entries) - len(lacking)} of {len(entries)} cluster tests"
          f" in {tests.parent}")
    if lacking:
        print(f"coverage: without the data of {', '.join(lacking)}")
    if not entries:
        failures.append(f"{tests} names no test")
else:
    failures.append(f"{tests} is missing, so no cluster test data was read")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def unit_of(path):
    parts = Path(path).parts
    return parts[1] if len(parts) > 2 else Path(path).stem


# Read the shipped file list from the .f files
rtl = Path(args.rtl)
shipped = set()
for flist in rtl.glob("*.f"):
    for line in flist.read_text().split():
        if line.endswith(".sv"):
            shipped.add(str(rtl / line))
if not shipped:
    failures.append(f"no RTL files listed in {rtl}/*.f")

# Read the exclusions, each a file, a line range and a reason
exclusions = []
for number, line in enumerate(Path(args.exclusions).read_text().splitlines(), 1):
    if not line.strip() or line.startswith("#"):
        continue
    match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(.*\S)?\s*$", line)
    if not match or not match.group(4):
        failures.append(f"exclusion on line {number} has no file, lines or reason")
        continue
    path, first, last, reason = match.groups()
    if path not in shipped:
        failures.append(f"exclusion on line {number} names {path}, which is not shipped")
    exclusions.append([path, int(first), int(last or first), reason, 0])


def excluded(path, line):
    for entry in exclusions:
        if entry[0] == path and entry[1] <= line <= entry[2]:
            entry[4] += 1
            return True
    return False


# Read the merged data file, one point for each source position and kind, summed over
# every instance and build, because parameter copies of a module carry points of their own
points = []
for line in Path(args.dat).read_text(errors="replace").splitlines():
    match = re.match(r"C '(.*)' (\d+)$", line)
    if match:
        keys = dict(
            field.split("\x02", 1) for field in match.group(1).split("\x01") if "\x02" in field)
        points.append((keys, int(match.group(2))))

lines = defaultdict(dict)
branch_counts = defaultdict(lambda: defaultdict(int))
for keys, count in points:
    path = keys.get("f", "")
    if path not in shipped:
        continue
    if keys.get("t") == "line":
        numbers = set()
        for span in keys.get("S", keys.get("l", "")).split(","):
            first, _, last = span.partition("-")
            if first:
                numbers.update(range(int(first), int(last or first) + 1))
        for number in numbers:
            if not excluded(path, number):
                lines[path][number] = lines[path].get(number, 0) + count
    elif keys.get("t") == "branch":
        number = int(keys["l"])
        if not excluded(path, number):
            branch_counts[path][(number, keys.get("n"), keys.get("o"))] += count
branches = {path: [(key[0], count) for key, count in counts.items()]
            for path, counts in branch_counts.items()}
branches = defaultdict(list, branches)
seen = set(lines) | set(branches)
for path in sorted(shipped - seen):
    if not Path(path).exists():
        failures.append(f"{path} is listed but missing")

# Report each unit
print("coverage: lines and branches of each RTL unit")
units = defaultdict(lambda: [0, 0, 0, 0])
for path in sorted(shipped):
    unit = units[unit_of(path)]
    unit[0] += sum(1 for count in lines[path].values() if count)
    unit[1] += len(lines[path])
    unit[2] += sum(1 for _, count in branches[path] if count)
    unit[3] += len(branches[path])

print(f"  {'unit':<9} {'lines':>17} {'branches':>17}")
for name in sorted(units):
    lh, lt, bh, bt = units[name]
    if lt + bt == 0:
        print(f"  {name:<9} no line or branch points")
        continue
    low = " below" if (lt and percent(lh, lt) < args.min) or (bt and percent(bh, bt) < args.min) else ""
    print(f"  {name:<9} {lh:>5}/{lt:<5} {percent(lh, lt):5.1f}% {bh:>5}/{bt:<5} {percent(bh, bt):5.1f}%{low}")

line_hit = sum(unit[0] for unit in units.values())
line_total = sum(unit[1] for unit in units.values())
branch_hit = sum(unit[2] for unit in units.values())
branch_total = sum(unit[3] for unit in units.values())
print(f"  {'total':<9} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
      f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
if line_total == 0 or branch_total == 0:
    failures.append("no line or branch points were read")
if percent(line_hit, line_total) < args.min:
    failures.append(f"line coverage {percent(line_hit, line_total):.1f}% is under {args.min}%")
if percent(branch_hit, branch_total) < args.min:
    failures.append(f"branch coverage {percent(branch_hit, branch_total):.1f}% is under {args.min}%")

# Report the exclusions
print(f"coverage: {len(exclusions)} exclusions")
for path, first, last, reason, count in exclusions:
    print(f"  {path}:{first}-{last} ({count} points) {reason}")
    if count == 0:
        failures.append(f"exclusion {path}:{first}-{last} matches no point")

# Find the uncovered blocks, runs of missed points with no hit point between them
blocks = []
for path in sorted(shipped):
    file_points = sorted(list(lines[path].items()) + branches[path])
    source = Path(path).read_text().splitlines() if Path(path).exists() else []
    run = []
    for number, count in file_points + [(None, 1)]:
        if count == 0:
            run.append(number)
        elif run:
            text = source[run[0] - 1].strip() if run[0] <= len(source) else ""
            blocks.append((len(run), path, run[0], run[-1], text))
            run = []
blocks.sort(key=lambda block: (-block[0], block[1], block[2]))
with open(args.holes, "w") as holes:
    for size, path, first, last, text in blocks:
        holes.write(f"{path}:{first}-{last} {size} points: {text}\n")
print(f"coverage: {len(blocks)} uncovered blocks, the largest 20 (all in {args.holes})")
for size, path, first, last, text in blocks[:20]:
    print(f"  {path}:{first}-{last} {size} points: {text[:70]}")

# Report the cover points of the test plan
cover = {}
for keys, count in points:
    if keys.get("t") == "user":
        name = re.sub(r"__BRA__\*__KET__|__DOT__", ".", keys.get("h", "")).replace("..", ".")
        name = re.sub(r"^tb_top\.", "", name)
    elif keys.get("t") == "covergroup":
        name = keys.get("h", "")
    else:
        continue
    cover[name] = cover.get(name, 0) + count

missed = sorted(name for name, count in cover.items() if count == 0)
print(f"coverage: {len(cover) - len(missed)} of {len(cover)} cover points hit")
for name in sorted(cover):
    print(f"  {'hit ' if cover[name] else 'MISS'} {cover[name]:>9} {name}")
if not cover:
    failures.append("no cover points were read")
if missed:
    failures.append(f"{len(missed)} cover points were never hit")

if failures:
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    sys.exit(1)
print("coverage: report passed")
