#!/usr/bin/env python3
# =============================================================================
# equiv_report.py
# Figures and completeness checks of an eqcheck report
# =============================================================================
"""Print the figures of an eqcheck report and fail unless it is a whole pass.

A pass must compare every output bit of the reference's top and every input
pin of every box below it (macros of the given libraries, and black-box stubs
of the given file), with no compare point or free variable one-sided, open,
broken or skipped, no register left unpaired and no instance dropped. With
--expect-difference the report must instead show a difference with its
counterexample, as a run on a planted fault does.
"""

import argparse
import json
import re
import sys

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(rf"^\s*module\s+({NAME})")
PORT = re.compile(rf"^\s*(input|output|inout)\s+(?:(?:wire|reg)\s+)?(?:\[(\d+):(\d+)\]\s*)?"
                  rf"({NAME}\s*(?:,\s*{NAME}\s*)*);\s*$")
DIRECTION = re.compile(r"^\s*(input|output|inout)\b")
INSTANCE = re.compile(rf"^\s*({NAME})\s+(?:#\s*\(.*?\)\s*)?({NAME})\s*\(")


class Design:
    """Port bits and instance types of each module of a Verilog file."""

    def __init__(self, paths):
        self.ports = {}
        self.instances = {}
        for path in paths:
            self.read(path)

    def read(self, path):
        module = None
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                match = MODULE.match(line)
                if match:
                    module = match.group(1)
                    self.ports[module] = {"input": 0, "output": 0, "inout": 0}
                    self.instances[module] = {}
                    continue
                if module is None:
                    continue
                if re.match(r"^\s*endmodule\b", line):
                    module = None
                    continue
                if DIRECTION.match(line):
                    match = PORT.match(line)
                    if not match:
                        sys.exit(f"FAIL  {path}:{number}: unparsed port line: {line.strip()[:80]}")
                    width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
                    names = len(match.group(4).split(","))
                    self.ports[module][match.group(1)] += width * names
                    continue
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "inout", "wire", "assign"):
                    cell = match.group(1)
                    self.instances[module][cell] = self.instances[module].get(cell, 0) + 1

    def count_below(self, top, cells):
        """Instances of each of the given cells under top, through the module tree."""
        counts = dict.fromkeys(cells, 0)

        def walk(module, factor, depth):
            if depth > 100:
                sys.exit(f"FAIL  module {module} lies under itself")
            for cell, number in self.instances.get(module, {}).items():
                if cell in counts:
                    counts[cell] += factor * number
                elif cell in self.instances and cell != module:
                    walk(cell, factor * number, depth + 1)

        walk(top, 1, 0)
        return counts


def macro_input_pins(liberty):
    """Input pins of each cell of a macro library, buses counted by bits."""
    with open(liberty, encoding="utf-8") as handle:
        text = handle.read()
    widths = {name: int(width) for name, width in
              re.findall(r"type\s*\(\s*(\w+)\s*\)\s*\{[^}]*?bit_width\s*:\s*(\d+)", text)}

    cells = {}
    for cell_match in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)", text):
        cell = cell_match.group(1)
        following = re.search(r"\bcell\s*\(", text[cell_match.end():])
        body = text[cell_match.end():cell_match.end() + following.start()] if following else text[cell_match.end():]
        declarations = list(re.finditer(r"\b(pin|bus)\s*\(\s*\"?([\w\[\]]+)\"?\s*\)", body))
        count = 0
        for index, declaration in enumerate(declarations):
            end = declarations[index + 1].start() if index + 1 < len(declarations) else len(body)
            block = body[declaration.end():end]
            direction = re.search(r"direction\s*:\s*(\w+)", block)
            if not direction or direction.group(1) != "input":
                continue
            if declaration.group(1) == "pin":
                count += 1
                continue
            bus_type = re.search(r"bus_type\s*:\s*\"?(\w+)", block)
            if not bus_type or bus_type.group(1) not in widths:
                sys.exit(f"FAIL  {liberty}: no width for bus {declaration.group(2)} of {cell}")
            count += widths[bus_type.group(1)]
        if count == 0:
            sys.exit(f"FAIL  {liberty}: no input pins of {cell}")
        cells[cell] = count
    if not cells:
        sys.exit(f"FAIL  {liberty}: no cells")
    return cells


def field(report, *keys):
    value = report
    for key in keys:
        if not isinstance(value, dict) or key not in value:
            sys.exit(f"FAIL  report lacks {'.'.join(keys)}")
        value = value[key]
    return value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report")
    parser.add_argument("--reference", required=True, action="append",
                        help="golden file holding the top (repeat for each file)")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--stubs", help="file of black-box stubs compared at their pins")
    parser.add_argument("--expect-macros", action="store_true", help="fail unless a macro is compared")
    parser.add_argument("--mode", help="strictness the run must report, such as strict")
    parser.add_argument("--exit", type=int, help="exit code of the run, checked against the report")
    parser.add_argument("--expect-difference", action="store_true",
                        help="pass only on a difference shown by a counterexample")
    args = parser.parse_args()

    try:
        with open(args.report, encoding="utf-8") as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        sys.exit(f"FAIL  no readable report: {error}")
    if not isinstance(report, dict):
        sys.exit("FAIL  the report is not an object")

    verdict = field(report, "verdict")
    exit_code = field(report, "exit_code")
    outputs = field(report, "counted", "outputs_compared")
    pins = field(report, "counted", "box_pins_compared")
    resources = field(report, "resources")
    designs = field(report, "designs")
    comparison = field(report, "comparison")
    strictness = field(report, "mode", "strictness")

    # Expected figures from the reference
    design = Design(args.reference + ([args.stubs] if args.stubs else []))
    if args.top not in design.ports:
        sys.exit(f"FAIL  no module {args.top} in {' '.join(args.reference)}")
    expected_outputs = design.ports[args.top]["output"] + design.ports[args.top]["inout"]
    pins_per_cell = {}
    for liberty in args.macro_lib:
        pins_per_cell.update(macro_input_pins(liberty))
    stub_names = list(Design([args.stubs]).ports) if args.stubs else []
    for stub in stub_names:
        if design.instances[stub]:
            sys.exit(f"FAIL  stub {stub} holds instances")
        pins_per_cell[stub] = design.ports[stub]["input"] + design.ports[stub]["inout"]
    instances = design.count_below(args.top, pins_per_cell)
    expected_pins = sum(instances[cell] * pins_per_cell[cell] for cell in instances)
    macros = {cell: count for cell, count in instances.items() if cell not in stub_names}
    stubs = sum(instances[cell] for cell in stub_names)

    print(f"verdict              {verdict}")
    print(f"output bits          {outputs} of {expected_outputs}")
    print(f"box pins             {pins} of {expected_pins} "
          f"({', '.join(f'{count} {cell}' for cell, count in macros.items()) or 'no macro'}"
          f"{f', {stubs} stubs' if args.stubs else ''})")
    print(f"CPU, wall            {resources.get('cpu_s', 0):.0f} s, {resources.get('wall_s', 0):.0f} s")

    problems = []
    if args.exit is not None and args.exit != exit_code:
        problems.append(f"the run exited {args.exit}, the report gives {exit_code}")
    if args.mode and strictness != args.mode:
        problems.append(f"mode {strictness}, expected {args.mode}")
    if len(designs) != 2 or any(entry.get("top") != args.top for entry in designs):
        problems.append(f"the designs' tops are not both {args.top}")

    if args.expect_difference:
        differences = comparison.get("differences") or []
        shown = [entry for entry in differences if entry.get("witness_complete") and entry.get("witness")]
        if verdict != "NOT-EQUIVALENT" or exit_code != 1:
            problems.append(f"verdict {verdict}, exit {exit_code}, expected a difference")
        elif not shown:
            problems.append("a difference without a complete counterexample")
        else:
            first = shown[0]
            print(f"difference           {first.get('golden')} in frame {first.get('frames')}, "
                  f"counterexample {json.dumps(first.get('witness'))[:200]}")
    else:
        if verdict != "EQUIVALENT" or exit_code != 0:
            problems.append(f"verdict {verdict}, exit {exit_code}")
        if comparison.get("differences_found"):
            problems.append(f"{comparison['differences_found']} differences")

    # Completeness, judged on a difference too, so that the fault is shown on
    # the whole design
    if expected_outputs == 0 or outputs != expected_outputs:
        problems.append(f"{outputs} output bits compared, the reference has {expected_outputs}")
    if args.expect_macros and not any(macros.values()):
        problems.append("no macro instance in the reference")
    if args.stubs and stubs == 0:
        problems.append("no stub instance in the reference")
    if pins != expected_pins:
        problems.append(f"{pins} box pins compared, the reference has {expected_pins}")

    # Compare points and free variables left out on either side
    for entry in designs:
        points = entry.get("compare_points", {})
        variables = entry.get("free_variables", {})
        left_out = {f"compare points {key}": points.get(key, 0)
                    for key in ("one_sided", "agreed_open", "open", "broken", "cell_mismatch",
                                "sink_only_pins_ignored")}
        left_out.update({f"compare points skipped as {key}": value
                         for key, value in points.get("skipped", {}).items()})
        left_out["free variables one_sided"] = variables.get("one_sided", 0)
        for key, value in left_out.items():
            if value:
                problems.append(f"{entry.get('role')}: {value} {key}")

    counted = report["counted"]
    if any(counted.get("instances_dropped", [])):
        problems.append(f"instances dropped {counted['instances_dropped']}")
    if counted.get("sinks_let_off"):
        problems.append(f"{counted['sinks_let_off']} cells that only load a net let off")
    if any(counted.get("no_source_let_off", [])):
        problems.append("nets without a source let off")
    registers = report.get("registers")
    if registers is not None and any(registers.get("unpaired", [])):
        problems.append(f"unpaired registers {registers['unpaired']}")
    if strictness == "strict" and registers is None and not args.expect_difference:
        problems.append("a strict run without its register pairing")

    for problem in problems:
        print(f"FAIL  {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
