#!/usr/bin/env python3
"""Cell counts, area and slack from the flow's reports of one or more work folders."""
import argparse
import re
import sys
from pathlib import Path

MACRO = re.compile(r"^fake(ram|regfile)")
BIT = re.compile(r"\[\d+\]")
FLOP = re.compile(r"\$_\w+?_/")


class Missing(Exception):
    pass


def fail(message):
    raise Missing(message)


def design_folders(work):
    folders = sorted(Path(work).glob("reports/asap7/*/base"))
    if not folders:
        fail(f"no reports under {work}")
    return folders


def read_stat(folder):
    path = folder / "synth_stat.txt"
    if not path.exists():
        fail(f"missing {path}")
    cells = area = None
    macros = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        # A hierarchical run lists every module and then the totals
        if "design hierarchy" in line:
            macros = {}
        if len(fields) == 3 and fields[2] == "cells":
            cells = int(fields[0])
        elif len(fields) == 3 and MACRO.match(fields[2]):
            macros[fields[2]] = macros.get(fields[2], 0) + int(fields[0])
        match = re.match(r"\s*Chip area for (?:top )?module '\\?(\S+)': ([\d.]+)", line)
        if match:
            area = float(match.group(2))
    if cells is None or area is None:
        fail(f"no cell count or area in {path}")
    return cells, area, macros


def read_timing(folder):
    path = folder / "synth_timing.txt"
    if not path.exists():
        fail(f"missing {path}")
    paths = []
    worst = tns = None
    in_summary = False
    for line in path.read_text().splitlines():
        if line.startswith("Startpoint ") and "Slack" in line:
            in_summary = True
            continue
        if in_summary:
            if line.startswith("---"):
                continue
            if not line.strip():
                in_summary = False
                continue
            match = re.match(r"(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?[\d.]+)", line)
            if not match:
                fail(f"unparsed line in {path}: {line!r}")
            paths.append((float(match.group(5)), match.group(1), match.group(3)))
        match = re.match(r"worst slack max (-?[\d.]+|INF)", line)
        if match:
            worst = float(match.group(1)) if match.group(1) != "INF" else None
        match = re.match(r"tns max (-?[\d.]+)", line)
        if match:
            tns = float(match.group(1))
    if worst is None or tns is None or not paths:
        fail(f"no slack figures in {path}")
    return worst, tns, paths


def worst_end_slacks(path):
    """Worst slack of each check of a report_checks -format end report. Checks
    at the reset pins (path group asynchronous) are recovery and removal."""
    worst = {}
    check = None
    for line in path.read_text().splitlines():
        header = re.match(r"(max_delay/setup|min_delay/hold) group (\S+)", line)
        if header:
            late = header.group(1).startswith("max")
            if header.group(2) == "asynchronous":
                check = "recovery" if late else "removal"
            else:
                check = "setup" if late else "hold"
        match = re.match(r"\S+ \(.*\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((MET|VIOLATED)\)", line)
        if match and check:
            slack = float(match.group(1))
            worst[check] = min(worst.get(check, slack), slack)
    return worst


# The synchronizer's only asynchronous input is the block's reset port, which
# is false-pathed as in mtc_top, so its layout has no recovery or removal check
NO_RESET_CHECKS = {"mtc_rst_sync"}


def read_layout(folder):
    slacks = {}
    checks = ["hold", "recovery", "removal", "setup"]
    if folder.parent.name in NO_RESET_CHECKS:
        checks = ["hold", "setup"]
    for path in sorted(folder.glob("pnr_timing_*.txt")):
        corner = path.stem.split("_")[-1]
        worst = worst_end_slacks(path)
        if sorted(worst) != checks:
            fail(f"no {', '.join(checks)} figures in {path}")
        slacks[corner] = worst
    if sorted(slacks) != ["BC", "WC"]:
        fail(f"corner reports missing in {folder}")
    drc = folder / "5_route_drc.rpt"
    if not drc.exists():
        fail(f"missing {drc}")
    violations = drc.read_text().count("violation type")
    routed = folder / "pnr_routed.txt"
    if not routed.exists():
        fail(f"missing {routed}")
    match = re.search(r"routed ([01])", routed.read_text())
    if not match:
        fail(f"unparsed {routed}")
    unrouted = match.group(1) == "0"
    return slacks, violations, unrouted


def read_placed(folder):
    figures = []
    for corner, check in (("WC", "setup"), ("BC", "hold"), ("WC", "recovery"), ("BC", "removal")):
        path = folder / f"cts_timing_{corner}.txt"
        if not path.exists():
            fail(f"missing {path}")
        worst = worst_end_slacks(path)
        if check not in worst:
            fail(f"no {check} slack in {path}")
        figures.append(worst[check])
    return tuple(figures)


def port_bits(netlist, design):
    text = netlist.read_text()
    match = re.search(rf"^module {re.escape(design)}\b.*?^endmodule", text, re.S | re.M)
    if not match:
        fail(f"no module {design} in {netlist}")
    bits = []
    for direction, high, low, name in re.findall(
            r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?);", match.group(0), re.M):
        name = name.lstrip("\\")
        if high:
            step = 1 if int(high) >= int(low) else -1
            bits += [f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step)]
        else:
            bits.append(name)
    return bits


def unbudgeted_ports(folder, design):
    """Port bits without both a minimum and a maximum delay in the written SDC."""
    results = folder.parents[3] / "results" / folder.parents[1].name / design / "base"
    sdc = results / "6_final.sdc"
    netlist = results / "6_final.v"
    for path in (sdc, netlist):
        if not path.exists():
            fail(f"missing {path}")
    text = sdc.read_text().replace("\\\n", " ")
    clocks = set()
    for names in re.findall(r"create_clock .*?\[get_ports \{([^}]*)\}\]", text):
        clocks.update(names.split())
    seen = {}
    for command, bound, names in re.findall(
            r"set_(input|output)_delay .*?-(min|max) .*?\[get_ports \{([^}]*)\}\]", text):
        for name in names.split():
            seen.setdefault(name, set()).add(bound)
    return [bit for bit in port_bits(netlist, design)
            if bit not in clocks and seen.get(bit) != {"min", "max"}]


def grouped(paths):
    groups = {}
    for slack, start, end in paths:
        key = tuple(FLOP.sub("/", BIT.sub("[*]", point)) for point in (start, end))
        worst, count = groups.get(key, (slack, 0))
        groups[key] = (min(worst, slack), count + 1)
    return sorted(groups.items(), key=lambda item: item[1][0])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", nargs="+")
    parser.add_argument("--layout", action="store_true",
                        help="report the routed design instead of the synthesized one")
    parser.add_argument("--placed", action="store_true",
                        help="report the design after clock tree synthesis")
    parser.add_argument("--paths", type=int, default=10,
                        help="worst path groups listed per design")
    args = parser.parse_args()

    if args.layout:
        bad = False
        for work in args.work:
            try:
                folders = design_folders(work)
            except Missing as error:
                print(f"{Path(work).name}: not laid out, {error}")
                bad = True
                continue
            for folder in folders:
                try:
                    slacks, violations, unrouted = read_layout(folder)
                    unbudgeted = unbudgeted_ports(folder, folder.parent.name)
                except Missing as error:
                    print(f"{folder.parent.name}: not laid out, {error}")
                    bad = True
                    continue
                if unbudgeted:
                    print(f"{folder.parent.name}: {len(unbudgeted)} port bits lack a minimum or"
                          f" maximum delay, first {unbudgeted[0]}")
                bad |= bool(unbudgeted)
                figures = "  ".join(
                    f"{corner} " + " ".join(f"{check} {worst[check]:.1f}" for check in
                                            ("setup", "hold", "recovery", "removal")
                                            if check in worst)
                    for corner, worst in sorted(slacks.items()))
                state = "nets left unrouted" if unrouted else "every net routed"
                print(f"{folder.parent.name}: {figures}  DRC {violations}  {state}")
                bad |= violations > 0 or unrouted
                bad |= any(min(worst.values()) < 0 for worst in slacks.values())
        sys.exit(1 if bad else 0)

    if args.placed:
        bad = False
        for work in args.work:
            for folder in design_folders(work):
                setup, hold, recovery, removal = read_placed(folder)
                print(f"{folder.parent.name}: after CTS, WC setup {setup:.1f} BC hold {hold:.1f}"
                      f" WC recovery {recovery:.1f} BC removal {removal:.1f}")
                bad |= min(setup, hold, recovery, removal) < 0
        sys.exit(1 if bad else 0)

    rows = []
    for work in args.work:
        for folder in design_folders(work):
            design = folder.parent.name
            cells, area, macros = read_stat(folder)
            worst, tns, paths = read_timing(folder)
            rows.append((design, cells, area, macros, worst, tns, paths))

    print(f"{'design':<16} {'cells':>8} {'area um2':>10} {'WNS ps':>8} {'TNS ps':>10} failing")
    for design, cells, area, macros, worst, tns, paths in rows:
        failing = sum(1 for slack, _, _ in paths if slack < 0)
        print(f"{design:<16} {cells:>8} {area:>10.1f} {worst:>8.1f} {tns:>10.1f} {failing}")
    for design, cells, area, macros, worst, tns, paths in rows:
        if macros:
            listed = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items()))
            print(f"{design} macros: {listed}")

    for design, cells, area, macros, worst, tns, paths in rows:
        print(f"\n{design}: worst path groups at the slow corner")
        for (start, end), (slack, count) in grouped(paths)[:args.paths]:
            print(f"  {slack:>8.1f}  {start} -> {end}  ({count} endpoints)")

    if any(worst < 0 for _, _, _, _, worst, _, _ in rows):
        print("\nreport: negative setup slack", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    try:
        main()
    except Missing as error:
        print(f"report: {error}", file=sys.stderr)
        sys.exit(1)
