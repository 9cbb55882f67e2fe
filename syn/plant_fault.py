#!/usr/bin/env python3
# =============================================================================
# plant_fault.py
# Deliberate gate fault in a netlist copy
# =============================================================================
"""Write a copy of a block's netlist with one AND gate turned into an OR gate.

This plants a deliberate test fault, for a run that shows that the equivalence
proof of a unit or of the glue can fail. The copy is written to a file of its
own and the netlist it comes from is left as it is. The gate is the first
two-input AND cell of the top module, or the instance given.
"""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--instance", help="instance name of the AND gate")
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as handle:
        text = handle.read()
    start = re.search(rf"^module\s+{re.escape(args.top)}\s*[(;]", text, re.M)
    if not start:
        sys.exit(f"no module {args.top} in {args.netlist}")
    end = text.find("endmodule", start.end())

    # First matching AND cell of the top module
    name = re.escape(args.instance) if args.instance else r"(?:\\\S+|[\w$]+)"
    pattern = re.compile(rf"^([ \t]*)AND2x(\d+)_ASAP7_75t_R(\s+)({name})(\s*\()", re.M)
    match = pattern.search(text, start.end(), end)
    if not match:
        sys.exit(f"no AND2 cell{' ' + args.instance if args.instance else ''} in {args.top}")
    strength = match.group(2)
    planted = (text[:match.start()] + f"{match.group(1)}OR2x{strength}_ASAP7_75t_R{match.group(3)}"
               f"{match.group(4)}{match.group(5)}" + text[match.end():])

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"// Test copy of {args.netlist} with a planted fault: {match.group(4).strip()} "
                     f"of {args.top} is OR2x{strength} in place of AND2x{strength}\n")
        handle.write(planted)
    line = text.count("\n", 0, match.start()) + 1
    print(f"planted: {args.top} instance {match.group(4).strip()} AND2x{strength} -> OR2x{strength} "
          f"(line {line} of the source)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
