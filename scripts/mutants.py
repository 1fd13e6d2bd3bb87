#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants.tsv"
OPEN = "dv/mutants_open.txt"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?!=)", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"(?<![!~])!(?!=)", ""),
    (r"\bif \((.*)\)", r"if (!(\1))"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|grant|lock|busy|pending|done|abort|retry|full|empty")
SKIP = re.compile(
    r"^\s*(//|`|module|endmodule|import|input|output|logic|localparam|parameter|typedef|"
    r"end|begin|default|assign\s+\w+\s*=\s*'0;|\)|\(|$)")


def candidate_lines(files):
    for path in files:
        with open(path) as source:
            in_assert = False
            for number, text in enumerate(source, 1):
                stripped = text.strip()
                if stripped.startswith("`MTC_"):
                    in_assert = not stripped.endswith(")")
                    continue
                if in_assert:
                    in_assert = not stripped.endswith(")")
                    continue
                if SKIP.match(text) or "always_ff" in text or "always_comb" in text:
                    continue
                if mutate(text) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                yield path, number, kind, text.rstrip("\n")


# A nonblocking assignment's arrow is not a comparison
ASSIGNMENT = re.compile(r"^(\s*[A-Za-z_][\w.\[\]:+\-' ]*)<=")


def mutate(text):
    protected = 0
    match = ASSIGNMENT.match(text)
    if match:
        protected = match.end()
    for pattern, replacement in OPERATORS:
        for found in re.finditer(pattern, text):
            if found.start() < protected:
                continue
            new = text[:found.start()] + found.expand(replacement) + text[found.end():]
            if new != text:
                return new
    return None


def unit_files(unit):
    folder = os.path.join("rtl", unit)
    return sorted(os.path.join(folder, name) for name in os.listdir(folder) if name.endswith(".sv"))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as table:
        return list(csv.DictReader((row for row in table if not row.startswith("#")), delimiter="\t"))


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        pool = [c for c in candidate_lines(unit_files(args.unit))
                if c[2] == kind and (c[0], str(c[1])) not in taken]
        listing = "\n".join(f"{path}:{number}" for path, number, _, _ in pool)
        seed = subprocess.run(["bash", "-c", f"yes mtc-{args.unit}-{kind} | head -c 65536"],
                              capture_output=True).stdout
        seed_path = f"/tmp/mtc-mutant-seed-{args.unit}-{kind}"
        with open(seed_path, "wb") as seed_file:
            seed_file.write(seed)
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_path}"],
                                input=listing, capture_output=True, text=True).stdout.split()
        lookup = {f"{path}:{number}": (path, number, text) for path, number, _, text in pool}
        for key in picked:
            path, number, text = lookup[key]
            new = mutate(text)
            row = {"id": str(next_id), "unit": args.unit, "kind": kind, "file": path,
                   "line": str(number), "old": text.strip(), "new": new.strip(), "test": args.test}
            added.append(row)
            next_id += 1
    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as table:
        if write_header:
            table.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to\n")
            table.write("# the product, and the named test must fail on that copy.\n")
            table.write("\t".join(FIELDS) + "\n")
        for row in added:
            table.write("\t".join(row[field] for field in FIELDS) + "\n")
    for row in added:
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['old']}  ->  {row['new']}")


def run_one(row, args):
    work = os.path.join(args.build, f"mutant{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    shutil.copytree("dv", os.path.join(work, "dv"))
    shutil.copytree("sw", os.path.join(work, "sw"))
    shutil.copytree("syn", os.path.join(work, "syn"))
    shutil.copy("Makefile", work)
    target = os.path.join(work, row["file"])
    with open(target) as source:
        lines = source.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(target, "w") as source:
        source.writelines(lines)
    command = next(
        line.split("|")[2].strip() for line in open("dv/tests.list")
        if line.strip() and not line.startswith("#") and line.split("|")[0].strip() == row["test"])
    bench = command.split()[0].replace("{build}/", "").split("/")[0]
    build = subprocess.run(["make", "-C", work, f"bench-{bench}", "BUILD=build", f"JOBS={args.build_jobs}"],
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row, "does not build"
    try:
        result = subprocess.run(command.replace("{build}", "build"), shell=True, cwd=work,
                                capture_output=True, text=True, timeout=args.timeout)
        verdict = "killed" if result.returncode != 0 else "SURVIVED"
        with open(os.path.join(args.build, f"mutant{row['id']}.log"), "w") as log:
            log.write(result.stdout + result.stderr)
    except subprocess.TimeoutExpired:
        verdict = "wall-clock time-out (no kill)"
    shutil.rmtree(work, ignore_errors=True)
    return row, verdict


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    rows = [row for row in read_table() if not args.only or row["id"] in args.only.split(",")]
    if not rows:
        print("no mutant rows")
        return 1
    counts = {}
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda row: run_one(row, args), rows):
            results.append((row, verdict))
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"mutant {row['id']} ({row['unit']}, {row['kind']}) {row['file']}:{row['line']}: "
                  f"{verdict} by {row['test']}", flush=True)
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    listed = {}
    if os.path.exists(OPEN):
        for line in open(OPEN):
            if line.strip() and not line.startswith("#"):
                ident, status, reason = (field.strip() for field in line.split("|", 2))
                listed[ident] = status
    waived = [ident for ident, status in listed.items() if status == "waived"]
    if len(waived) > 2:
        print(f"more than two waived mutants: {', '.join(waived)}")
        return 1
    unlisted = [row["id"] for row, verdict in results
                if verdict != "killed" and listed.get(row["id"]) not in ("waived", "proved")]
    for row, verdict in results:
        if verdict != "killed" and row["id"] in listed:
            print(f"mutant {row['id']}: {verdict}, {listed[row['id']]} in {OPEN}")
    if unlisted:
        print("mutants not killed and neither waived nor proved: " + ", ".join(unlisted))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("--control", type=int, default=1)
    draw_parser.add_argument("--data", type=int, default=1)
    draw_parser.add_argument("--test", required=True)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--build-jobs", type=int, default=2)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
