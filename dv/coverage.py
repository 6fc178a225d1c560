#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator info file, with exclusions."""

import re
import sys

TARGET = 90.0


def load_exclusions(path):
    excluded = {}
    for raw in open(path, encoding="ascii"):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where, reason = line.split(None, 1)
        if not reason.strip():
            sys.exit(f"exclusion without a reason: {line}")
        name, span = where.split(":")
        first, _, last = span.partition("-")
        excluded.setdefault(name, []).append((int(first), int(last or first)))
    return excluded


def is_excluded(excluded, name, number):
    return any(first <= number <= last for first, last in excluded.get(name, []))


def main():
    info, exclusions, known_miss = sys.argv[1], sys.argv[2], sys.argv[3] == "1"
    dat_files = sys.argv[4:]
    excluded = load_exclusions(exclusions)
    lines = {}
    branches = {}
    name = None
    for raw in open(info, encoding="utf-8"):
        raw = raw.strip()
        if raw.startswith("SF:"):
            path = raw[3:]
            name = path[path.find("rtl/"):] if "rtl/" in path else None
        elif name and raw.startswith("DA:"):
            number, count = map(int, raw[3:].split(",")[:2])
            if not is_excluded(excluded, name, number):
                key = (name, number)
                lines[key] = lines.get(key, 0) + count
        elif name and raw.startswith("BRDA:"):
            number, block, branch, count = raw[5:].split(",")
            if not is_excluded(excluded, name, int(number)):
                key = (name, int(number), block, branch)
                branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
    if not lines or not branches:
        sys.exit("coverage: no RTL coverage data")

    line_pct = 100.0 * sum(1 for c in lines.values() if c) / len(lines)
    branch_pct = 100.0 * sum(1 for c in branches.values() if c) / len(branches)

    points = {}
    for dat in dat_files:
        for raw in open(dat, encoding="utf-8", errors="replace"):
            match = re.match(r"C '(.*)' (\d+)", raw)
            if match and "v_user" in match.group(1):
                fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", match.group(1)))
                key = (fields.get("f", "?"), fields.get("l", "?"), fields.get("o", ""))
                points[key] = points.get(key, 0) + int(match.group(2))
    if not points:
        sys.exit("coverage: no cover points found")
    missed = sorted(k for k, v in points.items() if v == 0)

    print(f"RESULT line coverage {line_pct:.1f} % of {len(lines)} lines (target {TARGET} %)")
    print(f"RESULT branch coverage {branch_pct:.1f} % of {len(branches)} branches (target {TARGET} %)")
    print(f"RESULT cover points hit {len(points) - len(missed)} of {len(points)}")
    for file, line, text in missed:
        print(f"  cover point never hit: {file}:{line} {text}")
    met = line_pct >= TARGET and branch_pct >= TARGET and not missed
    if met:
        print("coverage target met")
        return
    print("coverage target missed" + (", listed in the known issues" if known_miss else ""))
    if not known_miss:
        sys.exit(1)


if __name__ == "__main__":
    main()
