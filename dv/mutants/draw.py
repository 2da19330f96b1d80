#!/usr/bin/env python3
# Draw mutant lines for one unit
import os
import random
import re
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"
ANCHORS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "anchors.tsv")
ANCHOR_HEADER = "id\tnext\n"

# Fixed operator list, tried in a random order per line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " + 2"),
    (" - 1", " + 1"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("!", ""),
    ("~", ""),
]

SKIP = re.compile(r"^\s*(//|$|module|endmodule|import|input|output|inout|parameter|localparam|typedef|"
                  r"logic|wire|genvar|function|endfunction|task|endtask|`|\)|\(|end\b|begin\b|else\s*$)")
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|state|grant|done|hit|match|stall|busy|full|empty|enable|_q\b")


def applies(op, text):
    old, _ = op
    if old == "!":
        return re.search(r"!(?!=)", text) is not None
    return old in text


def mutate(op, text):
    old, new = op
    if old == "!":
        return re.sub(r"!(?!=)", "", text, count=1)
    return text.replace(old, new, 1)


def candidates(files):
    rows = []
    for path in files:
        in_assert = False
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                text = raw.rstrip("\n")
                code = text.split("//")[0]
                if re.search(r"\bassert\b|\bproperty\b|\bcover\b|\bassume\b", code):
                    in_assert = True
                if in_assert:
                    if ";" in code:
                        in_assert = False
                    continue
                if SKIP.match(code) or "<=" not in code and "=" not in code and "if" not in code:
                    continue
                if not any(applies(op, code) for op in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path, number, text, kind))
    return rows


# Next non-blank line of a drawn line whose text repeats in its file
def next_line(path, number):
    with open(path) as handle:
        lines = [line.strip() for line in handle]
    text = lines[number - 1]
    if sum(1 for line in lines if line == text) < 2:
        return None
    for line in lines[number:]:
        if line:
            return line
    return None


def shuf(lines, count):
    if count <= 0 or not lines:
        return []
    out = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    args = sys.argv[1:]
    only = None
    if args[:1] == ["--class"]:
        only, args = args[1], args[2:]
    if len(args) < 4 or only not in (None, "control", "data"):
        sys.exit("usage: draw.py [--class control|data] UNIT TEST COUNT FILE...")
    unit, test, count = args[0], args[1], int(args[2])
    files = args[3:]
    rows = candidates(files)
    keys = [f"{path}:{number}" for path, number, _, _ in rows]
    by_key = dict(zip(keys, rows))
    control = [k for k in keys if by_key[k][3] == "control"]
    data = [k for k in keys if by_key[k][3] == "data"]
    if only == "control":
        picked = shuf(control, count)
    elif only == "data":
        picked = shuf(data, count)
    else:
        picked = shuf(control, (count + 1) // 2) + shuf(data, count // 2)

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = handle.readlines()[1:]
    next_id = max([int(row.split("\t")[0][1:]) for row in existing] or [0]) + 1
    with open(TABLE, "a" if existing else "w") as handle:
        if not existing:
            handle.write(HEADER)
        for key in picked:
            path, number, text, kind = by_key[key]
            code = text.split("//")[0]
            usable = [op for op in OPERATORS if applies(op, code)]
            op = random.choice(usable)
            new = mutate(op, code) + (text[len(code):] if "//" in text else "")
            rel = os.path.relpath(path)
            handle.write(f"M{next_id:02d}\t{unit}\t{kind}\t{rel}\t{number}\t{text.strip()}\t{new.strip()}\t{test}\n")
            anchor = next_line(path, number)
            if anchor is not None:
                fresh = not os.path.exists(ANCHORS)
                with open(ANCHORS, "a") as anchors:
                    if fresh:
                        anchors.write(ANCHOR_HEADER)
                    anchors.write(f"M{next_id:02d}\t{anchor}\n")
            print(f"draw: M{next_id:02d} {unit} {kind} {rel}:{number}")
            next_id += 1


if __name__ == "__main__":
    main()
