#!/usr/bin/env python3
"""Write a monitor that lists the flops of a netlist whose output is unknown.

Usage: x_flops.py NETLIST OUTPUT.sv TESTBENCH_TOP
"""
import re
import sys

netlist, output, top = sys.argv[1], sys.argv[2], sys.argv[3]
cell = re.compile(r"^\s*(DFF\w+|ASYNC_DFF\w+|SDF\w+)\s+(\S+)\s*\(")
pin = re.compile(r"\.(QN?)\((.*)\)")

flops = []
with open(netlist) as text:
    current = None
    for line in text:
        start = cell.match(line)
        if start:
            current = start.group(2)
            continue
        if current:
            found = pin.search(line)
            if found:
                net = found.group(2).strip()
                flops.append((current, found.group(1), net))
            if line.strip() == ");":
                current = None


def group(instance, net):
    name = instance if not re.match(r"^_\d+_$", instance) else net
    name = re.sub(r"\$_\w+$", "", name.lstrip("\\").strip())
    return re.sub(r"\[\d+\]$", "", name)


groups = {}
for instance, port, net in flops:
    groups.setdefault(group(instance, net), []).append((instance, port))

with open(output, "w") as out:
    out.write("module oid_gls_x_flops;\n\n")
    out.write("  task automatic report(input string label);\n")
    out.write("    int unknown;\n    int total;\n    total = 0;\n")
    for name, members in sorted(groups.items()):
        out.write("    unknown = 0;\n")
        for instance, port in members:
            ref = instance if not instance.startswith("\\") else instance + " "
            out.write(f"    if ($isunknown({top}.dut.{ref}.{port})) unknown++;\n")
        label = name.replace("\\", "").replace('"', "")
        out.write(f'    if (unknown != 0) $display("%s: %0d of {len(members)} unknown in {label}", label, unknown);\n')
        out.write("    total += unknown;\n")
    out.write(f'    $display("%s: %0d of {len(flops)} flops unknown", label, total);\n')
    out.write("  endtask\n\n")
    out.write(f"  initial begin\n")
    out.write(f"    wait ({top}.phase == 2'd1);\n")
    out.write(f"    repeat (32) @(negedge {top}.clk);\n")
    out.write(f'    report("clearing");\n')
    out.write(f"    wait ({top}.phase == 2'd2);\n")
    out.write(f"    repeat (16) @(negedge {top}.clk);\n")
    out.write(f'    report("cleared");\n')
    out.write("  end\n\nendmodule\n")
print(f"{len(flops)} flops in {len(groups)} groups")
