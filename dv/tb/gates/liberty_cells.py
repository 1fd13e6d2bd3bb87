#!/usr/bin/env python3
"""Gate-level netlist with every ASAP7 cell written out as its Liberty function."""

import argparse
import gzip
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)")
FF = re.compile(r"^\s*ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
UNSUPPORTED = ("latch", "statetable", "clock_gating_integrated_cell")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+\s|\w+)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
CONSTANT = re.compile(r"^\d*'[bdh]\w+$")
TOKEN = re.compile(r"\w+|\S")
OPERATORS = {"!": "~", "*": "&", "+": "|"}


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def parse_cells(text):
    cells = []
    cell = None
    group = None
    depth = 0
    group_depth = 0
    for line in text.splitlines():
        match = CELL.match(line)
        if match and cell is None:
            cell = {"name": match.group(1), "inputs": [], "outputs": {}, "ff": None,
                    "unsupported": False}
            cells.append(cell)
            depth = 0
        if cell is not None:
            if group is None:
                pin = PIN.match(line)
                ff = FF.match(line)
                if pin:
                    group = {"kind": "pin", "name": pin.group(1)}
                    group_depth = depth
                elif ff:
                    group = {"kind": "ff", "state": ff.group(1), "inverse": ff.group(2)}
                    group_depth = depth
                elif any(re.match(rf"^\s*{word}\b", line) for word in UNSUPPORTED):
                    cell["unsupported"] = True
            elif group_depth + 1 == depth:
                attribute = ATTRIBUTE.match(line)
                if attribute:
                    group[attribute.group(1)] = attribute.group(2).strip()
            depth += line.count("{") - line.count("}")
            if group is not None and depth <= group_depth:
                if group["kind"] == "pin":
                    if group.get("direction") == "input":
                        cell["inputs"].append(group["name"])
                    elif group.get("direction") == "output":
                        cell["outputs"][group["name"]] = group.get("function")
                else:
                    cell["ff"] = group
                group = None
            if depth <= 0 and "}" in line:
                cell = None
    return cells


def substitute(function, values):
    words = []
    for token in TOKEN.findall(function):
        if token in values:
            words.append(f"({values[token]})")
        elif token in ("0", "1"):
            words.append("1'b" + token)
        else:
            words.append(OPERATORS.get(token, token))
    return " ".join(words)


def edge(function, values):
    pin = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", function)
    if not pin or pin.group(2) not in values:
        raise ValueError(f"no edge for the function {function}")
    net = values[pin.group(2)]
    if CONSTANT.match(net.strip()):
        return None
    return ("negedge " if pin.group(1) else "posedge ") + net


def write_flop(cell, name, values, out):
    ff = cell["ff"]
    stored = "\\" + name.lstrip("\\").strip() + ".stored "
    # The event list names the nets themselves, so that every flop on one
    # reset net shares a single trigger in Verilator
    events = [edge(ff[signal], values) for signal in ("clocked_on", "clear", "preset")
              if signal in ff]
    out.write(f"  reg {stored};\n")
    out.write(f"  always @({' or '.join(event for event in events if event)})\n")

    # Clear wins when both are asserted, because clear_preset_var1 is L
    branch = "    "
    if "clear" in ff:
        out.write(f"{branch}if ({substitute(ff['clear'], values)}) {stored} <= 1'b0;\n")
        branch = "    else "
    if "preset" in ff:
        out.write(f"{branch}if ({substitute(ff['preset'], values)}) {stored} <= 1'b1;\n")
        branch = "    else "
    out.write(f"{branch}{stored} <= {substitute(ff['next_state'], values)};\n")

    # A clear or preset asserted from time zero has no edge, so the state
    # follows it directly as well
    state = stored
    if "preset" in ff:
        state = f"{substitute(ff['preset'], values)} ? 1'b1 : {state}"
    if "clear" in ff:
        state = f"{substitute(ff['clear'], values)} ? 1'b0 : {state}"
    values[ff["state"]] = state
    values[ff["inverse"]] = f"~({state})"


def write_instance(cell, name, values, out):
    if cell["ff"]:
        write_flop(cell, name, values, out)
    for pin, function in cell["outputs"].items():
        if values.get(pin, "").strip():
            out.write(f"  assign {values[pin]} = {substitute(function, values)};\n")


def rewrite(netlist, cells, out):
    lines = iter(netlist)
    for line in lines:
        text = line.strip()
        if text.startswith("(*") and text.endswith("*)"):
            continue
        instance = INSTANCE.match(line)
        if not instance or instance.group(1) not in cells:
            out.write(line)
            continue
        values = {}
        for line in lines:
            if line.strip() == ");":
                break
            connection = CONNECTION.match(line)
            if not connection:
                raise ValueError(f"cannot read the connection {line.strip()}")
            values[connection.group(1)] = connection.group(2)
        write_instance(cells[instance.group(1)], instance.group(2), values, out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("libraries", nargs="+")
    args = parser.parse_args()

    cells = {}
    for path in args.libraries:
        for cell in parse_cells(read_text(path)):
            if cell["unsupported"] or cell["name"] in cells:
                continue
            if any(function is None for function in cell["outputs"].values()):
                continue
            if cell["ff"] and cell["ff"].get("clear_preset_var1", "L") != "L":
                continue
            cells[cell["name"]] = cell

    # Cells left out above stay instances, and Verilator then stops on them
    out = sys.stdout
    out.write("// Generated by dv/tb/gates/liberty_cells.py from a netlist and the ASAP7 "
              "Liberty files\n")
    with open(args.netlist) as netlist:
        rewrite(netlist, cells, out)


if __name__ == "__main__":
    main()
