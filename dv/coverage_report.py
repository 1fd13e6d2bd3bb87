#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the cover bins against their known misses."""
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


def waived_bins(path):
    """Cover bins named as known misses, by name, with their reasons."""
    waived = {}
    with open(path) as misses:
        for number, line in enumerate(misses, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if fields[0] != "cover":
                raise SystemExit(f"{path}:{number}: unknown target {fields[0]}, a miss names its cover bin")
            if len(fields) != 3 or not fields[1] or not fields[2]:
                raise SystemExit(f"{path}:{number}: expected 'cover | bin | reason'")
            if fields[1] in waived:
                raise SystemExit(f"{path}:{number}: {fields[1]} is named twice")
            waived[fields[1]] = fields[2]
    return waived


def main():
    info, exclusions = sys.argv[1], sys.argv[2]
    waived = waived_bins(sys.argv[3]) if len(sys.argv) > 3 else {}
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
        counted = {name: hits for name, hits in points.items() if f"cover:{name}" not in excluded}
        missed = sorted(name for name, hits in counted.items() if not hits)
        hit = len(counted) - len(missed)
        print(f"cover bins: {hit}/{len(counted)} hit ({len(points) - len(counted)} excluded)")
        for name in missed:
            reason = waived.get(name)
            print(f"  not hit: {name}" + (f" (known: {reason})" if reason else " (not named in the known misses)"))
        unnamed = [name for name in missed if name not in waived]
        hit_but_named = sorted(name for name in waived if counted.get(name))
        unknown = sorted(name for name in waived if name not in counted)
        for name in hit_but_named:
            print(f"  named as a known miss but hit: {name}")
        for name in unknown:
            print(f"  named as a known miss but not a cover bin: {name}")
        covers_met = bool(points) and not unnamed and not hit_but_named and not unknown
        if not points:
            print("cover points: none in the coverage data, which counts as a miss")
    elif waived:
        print("cover bins: no coverage data given, so the known misses cannot be checked")
        covers_met = False
    return 0 if line_percent >= TARGET and branch_percent >= TARGET and covers_met else 1


if __name__ == "__main__":
    sys.exit(main())
