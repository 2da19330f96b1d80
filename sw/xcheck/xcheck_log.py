#!/usr/bin/env python3
# Parse the cross-check program's UART log

import re
import sys

PATTERNS = {
    "START": re.compile(r"^START xcheck$"),
    "ROOT": re.compile(r"^ROOT (sv39|sv48) 0x([0-9a-f]{16})$"),
    "LOAD": re.compile(r"^LOAD (sv39|sv48) 0x([0-9a-f]{16}) 0x([0-9a-f]{16})$"),
    "TABLES": re.compile(r"^TABLES (\d+) words sum 0x([0-9a-f]{16})$"),
    "DONE": re.compile(r"^DONE (\d+) loads$"),
}


def read_image(path):
    roots = {}
    words = None
    total = None
    loads = None
    with open(path) as image:
        for line in image:
            fields = line.split()
            if not fields or fields[0] == "#":
                continue
            if fields[0] == "root":
                roots[fields[1]] = int(fields[2], 16)
            elif fields[0] == "sum":
                words, total = int(fields[1]), int(fields[2], 16)
            elif fields[0] == "loads":
                loads = int(fields[1])
    if len(roots) != 2 or total is None or loads is None:
        sys.exit(f"xcheck: {path} lacks its roots, sum or load count")
    return roots, words, total, loads


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: xcheck_log.py UART_LOG IMAGE LOADS_OUT")
    log_path, image_path, out_path = sys.argv[1:]
    roots, words, total, expected_loads = read_image(image_path)
    errors = []
    loads = []
    seen = set()
    done = None

    # Match every line, an unparsed one is an error
    with open(log_path, errors="replace") as log:
        for number, raw in enumerate(log, 1):
            line = raw.rstrip("\r\n")
            kind = next((k for k, p in PATTERNS.items() if p.match(line)), None)
            if kind is None:
                errors.append(f"line {number} not parsed: {line!r}")
                continue
            fields = PATTERNS[kind].match(line).groups()
            seen.add(kind)
            if kind == "ROOT" and int(fields[1], 16) != roots[fields[0]]:
                errors.append(f"line {number}: {fields[0]} root differs from the image's {roots[fields[0]]:x}")
            elif kind == "LOAD":
                loads.append((fields[0], int(fields[1], 16), int(fields[2], 16)))
            elif kind == "TABLES" and (int(fields[0]), int(fields[1], 16)) != (words, total):
                errors.append(f"line {number}: tables in the machine differ from the image")
            elif kind == "DONE":
                done = int(fields[0])

    # Check that the run finished with every load
    for kind in PATTERNS:
        if kind not in seen:
            errors.append(f"no {kind} line")
    if done is not None and done != len(loads):
        errors.append(f"DONE reports {done} loads, the log has {len(loads)}")
    if len(loads) != expected_loads:
        errors.append(f"{len(loads)} loads in the log, the image expects {expected_loads}")

    for error in errors:
        print(f"xcheck: {error}")
    if errors:
        return 1
    with open(out_path, "w") as out:
        out.write("# Loads made by the cross-check program, written by xcheck_log.py\n")
        for scheme, va, value in loads:
            out.write(f"load {scheme} {va:x} {value:x}\n")
    print(f"xcheck: {len(loads)} loads parsed, tables match the image")
    return 0


if __name__ == "__main__":
    sys.exit(main())
