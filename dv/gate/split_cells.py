#!/usr/bin/env python3
"""Usage: split_cells.py <netlist> <out-netlist> <out-models> <group> <model.v>...

Verilator 5.052 counts the instances of a module once for every instance when it
decides what to inline, which is quadratic in the instances of one cell type and
does not finish on the reduced build's netlist. Every group of <group> instances
of a cell type therefore gets its own copy of the cell model, renamed with the
group number, and so do the primitives that the copy uses. The model text is
otherwise unchanged.
"""
import re
import sys

netlist, out_netlist, out_models, group = sys.argv[1:5]
group = int(group)
model_files = sys.argv[5:]

module_re = re.compile(r"^(module|primitive)\s+(\w+)")
instance_re = re.compile(r"^(\s+)(\w+_ASAP7_75t_R)(\s)")

# module and primitive bodies, the first definition of each name
bodies = {}
for path in model_files:
    name = None
    lines = []
    with open(path) as f:
        for line in f:
            match = module_re.match(line)
            if match:
                name = match.group(2)
                lines = []
            if name is not None:
                lines.append(line)
            if name is not None and re.match(r"^end(module|primitive)\b", line):
                bodies.setdefault(name, "".join(lines))
                name = None
primitives = {n for n, b in bodies.items() if b.startswith("primitive")}

# instances renamed by group
count = {}
used = set()
with open(netlist) as src, open(out_netlist, "w") as dst:
    for line in src:
        match = instance_re.match(line)
        if match and match.group(2) in bodies:
            cell = match.group(2)
            index = count.get(cell, 0)
            count[cell] = index + 1
            copy = f"{cell}__g{index // group}"
            used.add((cell, index // group))
            line = match.group(1) + copy + line[match.end(2):]
        dst.write(line)

missing = sorted(
    {m.group(2) for m in map(instance_re.match, open(netlist)) if m} - set(bodies))
if missing:
    sys.exit("no model for " + ", ".join(missing))


def renamed(text, suffix, names):
    for n in names:
        text = re.sub(r"\b%s\b" % re.escape(n), n + suffix, text)
    return text


with open(out_models, "w") as dst:
    dst.write("`timescale 1ns/10ps\n")
    for cell, number in sorted(used):
        suffix = f"__g{number}"
        body = bodies[cell]
        called = [p for p in primitives if re.search(r"\b%s\b" % re.escape(p), body)]
        dst.write(renamed(body, suffix, [cell] + called))
        for p in called:
            dst.write(renamed(bodies[p], suffix, [p]))

print(f"{sum(count.values())} instances of {len(count)} cell types in {len(used)} model copies")
