#!/usr/bin/env python3
# =============================================================================
# unit_netlist.py
# One unit taken out of the synthesized netlist
# =============================================================================
"""Write the module of one unit, and the modules below it, to a file of its own.

Synthesis keeps each unit as a module of the netlist and may name it after its
parameters (mws_fetch__1a2b) or as a variant (mws_fetch$1). Exactly one module
of the unit must be found. It is written under the unit's own name, so that
layout and the equivalence proof of a unit take the same text.

The unit name mws_glue (mws_lsu_glue for Malvasia-LSU) stands for the cells
that the top module holds outside the units. They are written as a module of
their own, with a port for each net bit that links them to a unit or to a port
of the top, and the clock. With --proof the files of the glue's equivalence
proof are written as well: the top module as it stands, black-box stubs of the
units it instantiates, and a top module of the same name that holds the units
and one instance of the glue, wired by the glue's port names.
"""

import argparse
import glob
import os
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*[(;]", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|\w+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|\w+)\s*\(", re.M)
NAME = r"(?:\\\S+\s|[A-Za-z_][\w$]*)"
DECLARATION = re.compile(rf"^\s*(input|output|inout|wire)\s*(?:\[(\d+):(\d+)\])?\s*({NAME}(?:\s*,\s*{NAME})*)\s*;",
                         re.M)
CELL = re.compile(rf"^\s*({NAME})\s*({NAME})\s*\((.*?)\n\s*\);", re.M | re.S)
PIN = re.compile(rf"\.({NAME})\s*\((.*?)\)\s*(?:,|$)", re.S)
CONSTANT = re.compile(r"^\d*'[bdhBDH][0-9a-fA-FxXzZ_]+$")
GLUE_NAMES = ("mws_glue", "mws_lsu_glue")


def modules_of(text):
    """Module name to module text, in file order."""
    found = {}
    starts = [match for match in MODULE.finditer(text)]
    for match in starts:
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"module {match.group(1)} has no endmodule")
        found[match.group(1)] = text[match.start():end + len("endmodule")]
    return found


def plain(name):
    return name[1:] if name.startswith("\\") else name


def unit_module(modules, unit):
    pattern = re.compile(rf"^{re.escape(unit)}(\$\w+|__\w+)?$")
    matches = [name for name in modules if pattern.match(plain(name))]
    if len(matches) != 1:
        sys.exit(f"expected one module of {unit}, found {len(matches)}: {' '.join(matches)}")
    return matches[0]


def below(modules, name, seen):
    """Modules instantiated under name, depth first, each once."""
    for match in INSTANCE.finditer(modules[name]):
        child = match.group(1)
        if child in modules and child not in seen:
            seen.append(child)
            below(modules, child, seen)
    return seen


def declarations(text):
    """Name to (direction, width) of a module's ports and wires."""
    found = {}
    for kind, high, low, names in DECLARATION.findall(text):
        width = abs(int(high) - int(low)) + 1 if high else 0
        for name in re.findall(NAME, names):
            found[name.strip()] = (kind, width, int(low) if low else 0)
    return found


def bits(expression, declared):
    """Net bits of a connection as (name, index) pairs, constants left out."""
    expression = expression.strip()
    if expression.startswith("{"):
        items = [item for item in expression.strip("{} ").split(",")]
        return [bit for item in items for bit in bits(item, declared)]
    if not expression or CONSTANT.match(expression):
        return []
    match = re.match(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?$", expression)
    if not match:
        sys.exit(f"unparsed connection: {expression}")
    name = match.group(1).strip()
    if match.group(2) is not None:
        high = int(match.group(2))
        low = int(match.group(3)) if match.group(3) is not None else high
        step = -1 if high >= low else 1
        return [(name, index) for index in range(high, low + step, step)]
    _, width, low = declared.get(name, ("wire", 0, 0))
    if width == 0:
        return [(name, None)]
    return [(name, index) for index in range(low + width - 1, low - 1, -1)]


def label(bit):
    """Text of a net bit as the port names of the glue are made from it."""
    name, index = bit
    return name if index is None else f"{name}[{index}]"


def verilog(bit):
    """A net bit as a Verilog expression."""
    name, index = bit
    if name.startswith("\\"):
        return f"{name} " if index is None else f"{name} [{index}]"
    return name if index is None else f"{name}[{index}]"


def cell_outputs(lef_paths):
    """Output pins of each cell of the LEF files."""
    outputs = {}
    for path in lef_paths:
        cell = pin = None
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) >= 2 and words[0] == "MACRO":
                    cell = words[1]
                    outputs.setdefault(cell, set())
                elif len(words) >= 2 and words[0] == "PIN":
                    pin = words[1]
                elif len(words) >= 2 and words[0] == "DIRECTION" and words[1] == "OUTPUT":
                    outputs[cell].add(pin)
    return outputs


def glue(modules, lef_paths, glue_name):
    """The cells of the top module outside the units, as a module of their own."""
    children = {child for name in modules for child in below(modules, name, [])}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        sys.exit(f"expected one top module, found {' '.join(tops)}")
    text = modules[tops[0]]
    declared = declarations(text)
    outputs = cell_outputs(lef_paths)

    touched, driven, outside = set(), set(), set()
    cells, spans, units = [], [], []
    header_end = text.index(";") + 1
    for match in CELL.finditer(text, header_end):
        cell, instance, body = match.group(1).strip(), match.group(2).strip(), match.group(3)
        pins = [(pin.strip(), expression) for pin, expression in PIN.findall(body)]
        if cell in modules:
            units.append(cell)
            for pin, expression in pins:
                for bit in bits(expression, declared):
                    outside.add(bit)
            continue
        if cell not in outputs:
            sys.exit(f"no LEF view of cell {cell}")
        connections = []
        for pin, expression in pins:
            net = bits(expression, declared)
            if len(net) > 1:
                sys.exit(f"{instance}.{pin} takes {len(net)} bits")
            if net:
                touched.add(net[0])
                if pin in outputs[cell]:
                    driven.add(net[0])
            connections.append((pin, net[0] if net else expression.strip()))
        cells.append((cell, instance, connections))
        spans.append((match.start(), match.end()))
    if not cells:
        sys.exit("no cell outside the units")
    if re.search(r"^\s*assign\b", text, re.M):
        sys.exit("the top module holds an assign, which is not taken over")

    for name, (kind, width, low) in declared.items():
        if kind in ("input", "output"):
            outside.update(bits(name, declared))

    undriven = sorted(label(bit) for bit in touched - driven - outside)
    if undriven:
        sys.exit(f"{len(undriven)} nets of the glue have no driver, such as {undriven[0]}")

    # Port and wire names of the glue. An escaped scalar can read like a bit
    # of a vector (\a[3] and \a [3]), and the two must not share a name.
    labels = {}
    for bit in touched:
        labels.setdefault(label(bit), []).append(bit)
    alike = [text for text, found in labels.items() if len(found) > 1]
    if alike:
        sys.exit(f"{len(alike)} nets of the glue read alike, such as {alike[0]}")
    ordered = sorted(touched, key=label)
    clock = ("clk", None)
    names, used = {}, set()
    for bit in ordered:
        plain_name = re.sub(r"\W", "_", label(bit).strip("\\ "))
        while plain_name in used:
            plain_name += "_"
        used.add(plain_name)
        names[bit] = plain_name
    if clock not in names:
        names[clock] = "clk"

    ports = [("input", clock)]
    for bit in ordered:
        if bit == clock or bit not in outside:
            continue
        ports.append(("output" if bit in driven else "input", bit))
    lines = [f"module {glue_name}({', '.join(names[bit] for _, bit in ports)});"]
    lines += [f"  {kind} {names[bit]};" for kind, bit in ports]
    port_bits = {bit for _, bit in ports}
    lines += [f"  wire {names[bit]};" for bit in ordered if bit not in port_bits]
    for cell, instance, connections in cells:
        pins = ",\n".join(f"    .{pin}({names[net] if isinstance(net, tuple) else net})"
                          for pin, net in connections)
        lines.append(f"  {cell} {instance} (\n{pins}\n  );")
    lines.append("endmodule")
    summary = f"{len(cells)} cells, {len(ports)} ports"

    # Top module again, with the glue cells replaced by one glue instance
    kept, last = [], 0
    for begin, end in spans:
        kept.append(text[last:begin])
        last = end
    kept.append(text[last:])
    wrapper = "".join(kept)
    tail = wrapper.rindex("endmodule")
    connections = ",\n".join(f"    .{names[bit]}({verilog(bit)})" for _, bit in ports)
    instance = f"  {glue_name} u_glue (\n{connections}\n  );\n"
    wrapper = re.sub(r"\n\s*\n", "\n", wrapper[:tail]) + instance + wrapper[tail:]

    # A cell left in the wrapper would pass the proof and be missing from the
    # glue, so only units may stay beside it.
    left = sorted({match.group(1) for match in INSTANCE.finditer(wrapper)
                   if match.group(1) not in modules and match.group(1) not in ("module", glue_name)})
    if left:
        sys.exit(f"cells of the top module not taken into the glue: {' '.join(left[:5])}")

    proof = {"top": tops[0], "units": sorted(set(units)), "wrapper": wrapper + "\n"}
    return "\n".join(lines) + "\n", summary, proof


def stub(name, text):
    """A black-box module with the ports of a module."""
    header = text[:text.index(";") + 1]
    listed = re.search(r"\((.*)\)\s*;$", header, re.S)
    listed = [word.strip() for word in listed.group(1).split(",")] if listed else []
    lines, declared = [], []
    for line in text[len(header):].splitlines():
        if re.match(r"^\s*(input|output|inout)\b", line):
            match = DECLARATION.match(line)
            if not match:
                sys.exit(f"unparsed port of {name}: {line.strip()}")
            declared += [word.strip() for word in re.findall(NAME, match.group(4))]
            lines.append(line)
    if sorted(declared) != sorted(listed):
        sys.exit(f"the ports of {name} differ from its port list")
    return "(* blackbox *)\n" + header + "\n" + "\n".join(lines) + "\nendmodule\n"


def write_proof(folder, modules, netlist, proof):
    """Golden and candidate files of the glue proof, beside the glue module."""
    os.makedirs(folder, exist_ok=True)
    files = {
        "stubs.v": "".join(stub(unit, modules[unit]) + "\n" for unit in proof["units"]),
        "top.v": modules[proof["top"]] + "\n",
        "wrapper.v": proof["wrapper"],
    }
    notes = {
        "stubs.v": "units of the top module, as black boxes",
        "top.v": "top module",
        "wrapper.v": "top module with its cells outside the units in one instance of the glue",
    }
    for name, text in files.items():
        with open(os.path.join(folder, name), "w", encoding="utf-8") as handle:
            handle.write(f"// {notes[name]}, written by unit_netlist.py from {netlist}\n")
            handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--out", help="the unit's netlist")
    parser.add_argument("--lef", action="append", default=[], help="cell LEF, for the glue")
    parser.add_argument("--proof", help="folder for the files of the glue proof")
    args = parser.parse_args()
    if not args.out and not args.proof:
        sys.exit("nothing to write: give --out, or --proof with the glue")

    with open(args.netlist, encoding="utf-8") as handle:
        modules = modules_of(handle.read())
    if not modules:
        sys.exit(f"no module in {args.netlist}")

    if args.unit in GLUE_NAMES:
        lefs = [path for pattern in args.lef for path in glob.glob(pattern)]
        if not lefs:
            sys.exit("the glue needs the cell LEF files (--lef)")
        text, summary, proof = glue(modules, lefs, args.unit)
        if args.out:
            with open(args.out, "w", encoding="utf-8") as handle:
                handle.write(f"// {args.unit}: cells of the top module of {args.netlist} outside the units\n")
                handle.write(text)
        if args.proof:
            write_proof(args.proof, modules, args.netlist, proof)
        print(f"{args.unit}: {summary}, {len(proof['units'])} unit modules")
        return 0
    if args.proof or not args.out:
        sys.exit("--proof goes with the glue alone, and a unit needs --out")

    name = unit_module(modules, args.unit)
    children = below(modules, name, [])
    if name in children:
        sys.exit(f"{name} instantiates itself")

    # Rename the unit module
    text = re.sub(rf"^module\s+{re.escape(name)}(\s*[(;])", rf"module {args.unit}\1",
                  modules[name], count=1, flags=re.M)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"// {args.unit}: module {plain(name)} of {args.netlist}\n")
        for child in reversed(children):
            handle.write(modules[child] + "\n\n")
        handle.write(text + "\n")
    print(f"{args.unit}: module {plain(name)}, {len(children)} modules below")
    return 0


if __name__ == "__main__":
    sys.exit(main())
