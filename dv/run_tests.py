#!/usr/bin/env python3
"""Run the test list and print one summary line."""
import argparse
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default="")
    parser.add_argument("--coverage", default="",
                        help="folder for one coverage file per test")
    parser.add_argument("listing")
    args = parser.parse_args()

    passed = failed = known = 0
    unexpected = []
    with open(args.listing) as listing:
        rows = [line.split("|") for line in listing
                if line.strip() and not line.lstrip().startswith("#")]
    for row in rows:
        name, status, command = (field.strip() for field in row)
        if args.only and args.only not in name:
            continue
        command = command.replace("{build}", args.build)
        if args.coverage:
            command += f" +verilator+coverage+file+{args.coverage}/{name}.dat"
        start = time.time()
        result = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        elapsed = time.time() - start
        ok = result.returncode == 0
        with open(f"{args.build}/{name}.log", "w") as log:
            log.write(result.stdout)
        if ok:
            passed += 1
            verdict = "PASS"
            if status == "known":
                verdict = "PASS (listed as a known issue)"
        elif status == "known":
            known += 1
            verdict = "FAIL (known issue)"
        else:
            failed += 1
            verdict = "FAIL"
            unexpected.append(name)
        print(f"{verdict:32s} {name} ({elapsed:.1f} s)")
        if not ok:
            print("\n".join("    " + line for line in result.stdout.splitlines()[-15:]))
    print(f"known issues failing: {known}")
    if unexpected:
        print("unexpected failures: " + ", ".join(unexpected))
    print(f"{passed} passed, {failed} failed")
    if passed + failed + known == 0:
        print("no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
