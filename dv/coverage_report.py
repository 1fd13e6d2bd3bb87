#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged lcov file."""
import sys
from collections import defaultdict

TARGET = 90.0


def cover_points(path):
    """Hit counts of the cover properties in a merged Verilator coverage file."""
    points = {}
    with open(path, encoding="latin-1") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
            if fields.get("t") == "covergroup":
                name = fields["h"]
            elif fields.get("t") == "user" and ".u_cover." in fields.get("h", ""):
                name = fields["h"].split(".u_cover.", 1)[1]
            else:
                continue
            points[name] = points.get(name, 0) + int(count)
    return points


def main():
    info, exclusions = sys.argv[1], sys.argv[2]
    known_miss = False
    if len(sys.argv) > 3:
        with open(sys.argv[3]) as misses:
            known_miss = any(line.split("|")[0].strip() == "coverage" for line in misses
                             if line.strip() and not line.startswith("#"))
    excluded = set()
    with open(exclusions) as listing:
        for line in listing:
            if line.strip() and not line.startswith("#"):
                excluded.add(line.split("|")[0].strip())
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    with open(info) as report:
        for row in report:
            row = row.strip()
            if row.startswith("SF:"):
                current = row[3:]
                marker = current.find("rtl/")
                current = current[marker:] if marker >= 0 else None
            elif current and row.startswith("DA:"):
                number, hits = row[3:].split(",")[:2]
                if f"{current}:{number}" not in excluded:
                    lines[current][number] = max(lines[current].get(number, 0), int(hits))
            elif current and row.startswith("BRDA:"):
                number, block, branch, hits = row[5:].split(",")
                if f"{current}:{number}" not in excluded:
                    key = (number, block, branch)
                    taken = 0 if hits == "-" else int(hits)
                    branches[current][key] = max(branches[current].get(key, 0), taken)
    if not lines:
        print("coverage: no RTL lines in the report")
        return 1
    line_total = sum(len(found) for found in lines.values())
    line_hit = sum(1 for found in lines.values() for hits in found.values() if hits)
    branch_total = sum(len(found) for found in branches.values())
    branch_hit = sum(1 for found in branches.values() for hits in found.values() if hits)
    for path in sorted(lines):
        found = lines[path]
        hit = sum(1 for hits in found.values() if hits)
        print(f"{path:45s} lines {hit:5d}/{len(found):5d} {100.0 * hit / len(found):6.1f}%")
    line_percent = 100.0 * line_hit / line_total
    print(f"lines: {line_hit}/{line_total} = {line_percent:.1f}% (target {TARGET}%)")
    if branch_total:
        branch_percent = 100.0 * branch_hit / branch_total
        print(f"branches: {branch_hit}/{branch_total} = {branch_percent:.1f}% (target {TARGET}%)")
    else:
        branch_percent = 0.0
        print("branches: none reported, which counts as a miss")
    covers_met = True
    if len(sys.argv) > 4:
        points = cover_points(sys.argv[4])
        missed = sorted(name for name, hits in points.items()
                        if not hits and f"cover:{name}" not in excluded)
        print(f"cover points: {len(points) - len(missed)}/{len(points)} hit or excluded")
        for name in missed:
            print(f"  not hit: {name}")
        covers_met = bool(points) and not missed
        if not points:
            print("cover points: none in the coverage data, which counts as a miss")
    if line_percent >= TARGET and branch_percent >= TARGET and covers_met:
        return 0
    if known_miss:
        print("coverage below target: listed as a missed target in dv/known_misses.txt")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
