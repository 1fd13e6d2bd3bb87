#!/usr/bin/env python3
"""Run the test list and print one summary line."""
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def run_one(row, args):
    name, status, command = row
    command = command.replace("{build}", args.build)
    if args.coverage:
        command += f" +verilator+coverage+file+{args.coverage}/{name}.dat"
    start = time.time()
    try:
        result = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=args.timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\nwall-clock time-out after {args.timeout} s"
        code = -1
    with open(f"{args.build}/{name}.log", "w") as log:
        log.write(output)
    return name, status, code, output, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default="")
    parser.add_argument("--skip", default="", help="leave out tests whose name contains this")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--coverage", default="",
                        help="folder for one coverage file per test")
    parser.add_argument("listing")
    args = parser.parse_args()

    with open(args.listing) as listing:
        rows = [tuple(field.strip() for field in line.split("|")) for line in listing
                if line.strip() and not line.lstrip().startswith("#")]
    rows = [row for row in rows if not args.only or args.only in row[0]]
    rows = [row for row in rows if not args.skip or args.skip not in row[0]]

    passed = failed = known = 0
    unexpected = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, status, code, output, elapsed in pool.map(lambda row: run_one(row, args), rows):
            if code == 0:
                passed += 1
                verdict = "PASS (listed as a known issue)" if status == "known" else "PASS"
            elif status == "known":
                known += 1
                verdict = "FAIL (known issue)"
            else:
                failed += 1
                verdict = "FAIL"
                unexpected.append(name)
            print(f"{verdict:32s} {name} ({elapsed:.1f} s)", flush=True)
            if code != 0:
                print("\n".join("    " + line for line in output.splitlines()[-15:]))
    print(f"known issues failing: {known}")
    if unexpected:
        print("unexpected failures: " + ", ".join(unexpected))
    if passed + failed + known == 0:
        print("no test ran")
        return 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
