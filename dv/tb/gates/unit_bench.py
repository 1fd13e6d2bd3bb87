#!/usr/bin/env python3
"""Write a reset-from-X gate bench for one unit netlist from the unit's RTL ports."""
import argparse
import re
import sys
from pathlib import Path

CONTROL = re.compile(r"(valid|ready)$")
STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
FIELD = re.compile(r"^\s*(\w+(?:::\w+)?)\s*((?:\[[^\]]+\]\s*)*)([\w\s,]+);", re.M)
PORT = re.compile(r"^\s*(input|output)\s+(\w+(?:::\w+)?)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*,?\s*$")
PARAMETER = re.compile(r"parameter\s+(?:int\s+unsigned|int|logic(?:\s*\[[^\]]+\])?)?\s*(\w+)\s*=\s*([^,\n]+)")


def fail(message):
    print(f"unit_bench: {message}", file=sys.stderr)
    sys.exit(1)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def rtl_files(root):
    listing = (root / "rtl/mtc.f").read_text().split()
    return [root / name for name in listing if not name.startswith("+")]


def read_structs(files):
    structs = {}
    for path in files:
        if not path.name.endswith("_pkg.sv"):
            continue
        for body, name in STRUCT.findall(strip_comments(path.read_text())):
            fields = []
            for kind, dims, names in FIELD.findall(body):
                for field in names.split(","):
                    fields.append((kind, dims.strip(), field.strip()))
            structs[name] = fields
    return structs


def package_files(files, imports):
    """The package files the bench needs, in file-list order."""
    sources = {}
    for path in files:
        match = re.search(r"^package\s+(\w+)\s*;(.*?)endpackage", strip_comments(path.read_text()),
                          re.S | re.M)
        if match:
            sources[match.group(1)] = (path, re.findall(r"import\s+(\w+)::", match.group(2)))
    needed = set()
    pending = list(imports)
    while pending:
        name = pending.pop()
        if name not in needed:
            needed.add(name)
            pending += sources[name][1]
    return [path for name, (path, _) in sources.items() if name in needed]


def read_module(files, unit):
    for path in files:
        text = strip_comments(path.read_text())
        match = re.search(rf"^module\s+{unit}\b(.*?)\);", text, re.S | re.M)
        if match:
            return match.group(1)
    fail(f"no module {unit} in the file list")


def control_terms(kind, dims, name, structs, path, port=True):
    """Plain logic output ports and every valid or ready field inside a struct port."""
    if dims:
        ranges = re.findall(r"\[([^\]:]+):([^\]]+)\]", dims)
        if kind in structs and len(ranges) == 1:
            if "[index]" in path:
                fail(f"nested struct arrays in {path} are not supported")
            high, low = ranges[0]
            inner = control_terms(kind, "", name, structs, f"{path}[index]", port)
            return [(term, ("index", high, low)) for term, _ in inner]
        if kind == "logic" and port:
            return [(path, None)]
        return []
    if kind in structs:
        terms = []
        for field_kind, field_dims, field in structs[kind]:
            terms += control_terms(field_kind, field_dims, field, structs, f"{path}.{field}",
                                   False)
        return terms
    if kind == "logic" and (port or CONTROL.search(name)):
        return [(path, None)]
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root", type=Path, help="repository root")
    parser.add_argument("unit")
    parser.add_argument("output", type=Path)
    parser.add_argument("packages", type=Path, help="file list of the packages to compile")
    args = parser.parse_args()

    files = rtl_files(args.root)
    structs = read_structs(files)
    header = read_module(files, args.unit)
    imports = re.findall(r"import\s+(\w+)::\*\s*;", header)
    parameters = PARAMETER.findall(header)

    ports = []
    for line in header.splitlines():
        match = PORT.match(line)
        if match:
            ports.append(match.groups())
    names = [port[3] for port in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        fail(f"{args.unit} has no clk_i or rst_ni")

    lines = [f"// Reset-from-X bench of the {args.unit} netlist, written by dv/tb/gates/unit_bench.py",
             "`timescale 1ns / 10ps", "module tb_gates_unit;"]
    lines += [f"  import {package}::*;" for package in imports]
    lines += [f"  localparam {name} = {value.strip()};" for name, value in parameters]
    lines += ["", "  logic clk = 1'b0;", "  logic rst_n = 1'b0;", "  int errors = 0;",
              "  int checks = 0;", "  int cycle = 0;", "",
              "  always #5 clk = ~clk;", "  always @(posedge clk) cycle <= cycle + 1;", ""]

    terms = []
    for direction, kind, dims, name in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        if direction == "input":
            lines.append(f"  {kind} {dims} {name} = '0;")
        else:
            lines.append(f"  {kind} {dims} {name};")
            terms += control_terms(kind, dims, name, structs, name)
    if not terms:
        fail(f"{args.unit} has no control output")

    lines += ["", f"  {args.unit} u_dut ("]
    connections = []
    for _, _, _, name in ports:
        signal = {"clk_i": "clk", "rst_ni": "rst_n"}.get(name, name)
        connections.append(f"    .{name}({signal})")
    lines += [",\n".join(connections), "  );", ""]

    # Each term is copied to a vector under a generate loop, because Icarus
    # misreads a struct field selected by a loop variable inside a task.
    checks = []
    for number, (term, loop) in enumerate(terms):
        signal = f"control_{number}"
        if loop:
            index, high, low = loop
            lines += [f"  logic [{high}:{low}] {signal};",
                      f"  for (genvar {index} = {low}; {index} <= {high}; {index}++) begin : g_{signal}",
                      f"    assign {signal}[{index}] = {term};", "  end"]
        else:
            lines.append(f"  wire [$bits({term})-1:0] {signal} = {term};")
        checks += ["    checks++;", f"    if ($isunknown({signal})) begin", "      errors++;",
                   f"      $display(\"FAIL cycle %0d: {term} is %b (reset %b)\", cycle, {signal}, rst_n);",
                   "    end"]
    lines += ["", "  task automatic check_controls;"] + checks + ["  endtask", ""]

    lines += ["  int unknown_cycles = 0;", "  int previous;", "", "  initial begin",
              "    if ($test$plusargs(\"reset_held_unknown\")) begin",
              "      rst_n = 1'bx;",
              "      repeat (12) begin", "        @(negedge clk);", "        #1;",
              "        previous = errors;", "        check_controls();",
              "        if (errors != previous) unknown_cycles++;", "      end",
              "      if (unknown_cycles > 0)",
              "        $display(\"PASS gates x-check: control outputs unknown in %0d of 12 cycles\",",
              "                 unknown_cycles);",
              "      else $display(\"FAIL gates x-check: every control output known with the reset at X\");",
              "      $finish;", "    end",
              "",
              "    repeat (8) begin", "      @(negedge clk);", "      #1;", "      check_controls();",
              "    end",
              "    rst_n = 1'b1;",
              "    repeat (16) begin", "      @(negedge clk);", "      #1;", "      check_controls();",
              "    end",
              f"    if (errors == 0) $display(\"PASS gates {args.unit}: {len(terms)} control terms,"
              " %0d checks\", checks);",
              f"    else $display(\"FAIL gates {args.unit}: %0d of %0d checks unknown\", errors, checks);",
              "    $finish;", "  end", "endmodule", ""]
    args.output.write_text("\n".join(lines))
    needed = package_files(files, imports)
    args.packages.write_text("".join(f"{path}\n" for path in needed))
    print(f"{args.unit}: {len(terms)} control terms")


if __name__ == "__main__":
    main()
