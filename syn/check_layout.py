#!/usr/bin/env python3
# =============================================================================
# check_layout.py
# Sign-off checks on finished layouts
# =============================================================================
"""Check the reports of one or more finished layouts.

Each layout is given as FOLDER:BLOCK:NETLIST, the flow's work folder, the
block name and the netlist it is laid out from. One line is printed for each
check. The run fails on a missing or stale report, a missing section or line,
a line that cannot be read, any violation, a gap in the constraints, final
constraints that differ from the source, a unit of the netlist left out, or a
layout whose netlist or settings have changed since it began.
"""

import argparse
import hashlib
import math
import os
import re
import sys

EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_clock_groups", "set_disable_timing", "set_case_analysis")
SECTIONS = ("timing", "constraints", "nets", "ports", "drc", "end")
GAPS = ("no_clock", "unconstrained_endpoints", "loops", "generated_clocks",
        "no_input_delay", "no_output_delay", "multiple_clock")
CORNERS = ("WC", "BC")
CLOCK_PERIOD = 3000.0
REGISTER = re.compile(r"^\s*(?:DFF|DHL|DLL|SDF|ICG|ASYNC_DFF)\w*_ASAP7_75t_\w+\s|^\s*fake(?:regfile|ram)\w*\s", re.M)


class Checker:
    def __init__(self):
        self.failures = 0

    def result(self, name, passed, detail):
        print(f"{'PASS' if passed else 'FAIL'}  {name}: {detail}")
        if not passed:
            self.failures += 1


def read_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def sdc_commands(text):
    """SDC commands with continuations joined, each with the comment above it."""
    commands = []
    comment = []
    pending = ""
    for line in text.splitlines():
        stripped = line.strip()
        if not pending and stripped.startswith("#"):
            comment.append(stripped)
            continue
        if not stripped and not pending:
            comment = []
            continue
        pending += " " + stripped.rstrip("\\")
        if stripped.endswith("\\"):
            continue
        commands.append((pending.strip(), comment))
        pending = ""
        comment = []
    return commands


def port_names(argument):
    """Port names of a get_ports argument, braced list or single name."""
    match = re.search(r"get_ports\s+(\{([^}]*)\}|(\S+?))\]", argument)
    if not match:
        return None
    words = match.group(2) if match.group(2) is not None else match.group(3)
    return [word.strip("{}") for word in words.split()]


def hold_budget(figures):
    """Hold slack that a wire from an input port to an output port is given.

    It is the minimum input delay plus the minimum output delay less the clock
    uncertainty. The same sum is the hold that the port delays of two blocks
    leave unchecked where one drives the other, because each block times its
    side against the other's figure.
    """
    if figures is None:
        return None
    return figures["input_delay_min"] + figures["output_delay_min"] - figures["uncertainty"]


def count_violations(report):
    """Violations listed in a router DRC report; an unparsed line counts as one."""
    count = 0
    for line in report.splitlines():
        if re.match(r"^\s*violation type", line, re.I):
            count += 1
        elif line.strip() and not re.match(r"^\s*(srcs|bbox|congestion information)", line, re.I):
            count += 1
    return count


def check_exceptions(check, source_sdc, final_sdc_text):
    source = sdc_commands(read_text(source_sdc))
    found = [(command, comment) for command, comment in source if command.split()[0] in EXCEPTIONS]
    unexplained = [command for command, comment in found
                   if not any(len(line.lstrip("#").strip().split()) >= 4 for line in comment)]
    check.result(f"{os.path.basename(source_sdc)} exceptions with a reason", not unexplained,
                 f"{len(found)} exceptions, {len(unexplained)} without a reason"
                 + (f" ({unexplained[0]})" if unexplained else ""))
    return len(found)


def check_hold_through(check, label, corner, worst, figures):
    """Hold of the paths through a block without registers.

    Every path of such a block runs from an input to an output, so its hold
    slack is the budget of the port delays plus its delay, and the slack alone
    cannot fail. The blocks on either side leave the budget unchecked between
    them, so the delay through this block must cover it.
    """
    budget = hold_budget(figures)
    name = f"{label} hold through the block at {corner}"
    if budget is None:
        check.result(name, False, "no minimum port delays or clock uncertainty in the constraints")
        return
    delay = worst - budget
    check.result(name, delay >= max(budget, 0.0),
                 f"no register, least delay from an input to an output {delay:.2f} ps, "
                 f"the port delays leave {budget:.2f} ps of hold between blocks")


def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for chunk in iter(lambda: handle.read(1 << 20), b""):
            digest.update(chunk)
    return digest.hexdigest()


def check_inputs(check, label, folder, netlist, settings):
    """The layout must come from the current netlist and layout settings.

    The layout target records the digest of each of them in the layout's
    folder when the layout begins.
    """
    name = f"{label} inputs"
    record = os.path.join(folder, "inputs.sha256")
    if not os.path.isfile(record):
        check.result(name, False, "no record of the netlist and settings of the layout")
        return
    recorded = {}
    overrides = None
    for line in read_text(record).splitlines():
        if line.startswith("settings "):
            overrides = line[len("settings "):]
            continue
        match = re.fullmatch(r"([0-9a-f]{64}) [ *](.+)", line)
        if not match:
            check.result(name, False, f"unparsed line in inputs.sha256: {line[:80]}")
            return
        recorded[match.group(2)] = match.group(1)
    expected = [netlist, *settings]
    stale = [f"{path} not recorded" for path in expected if path not in recorded]
    stale += [f"{path} no longer a setting" for path in recorded if path not in expected]
    for path in expected:
        if path not in recorded:
            continue
        if not os.path.isfile(path):
            stale.append(f"{path} missing")
        elif file_digest(path) != recorded[path]:
            stale.append(f"{path} changed")
    if overrides is None:
        stale.append("no record of the settings given outside syn/config.mk")
    elif overrides != "none":
        stale.append(f"laid out with settings outside syn/config.mk: {overrides[:120]}")
    check.result(name, not stale,
                 f"netlist and {len(settings)} layout settings as when the layout began, "
                 "no other settings" if not stale else "; ".join(stale[:3]))


def source_figures(source_sdc):
    """Port delays and clock uncertainty of the source constraints, or None."""
    text = read_text(source_sdc)
    figures = dict(re.findall(r"^set\s+((?:input|output)_delay_(?:min|max))\s+(\S+)", text, re.M))
    uncertainty = re.search(r"^set_clock_uncertainty\s+(\S+)", text, re.M)
    try:
        result = {name: float(figures[name]) for name in
                  ("input_delay_min", "input_delay_max", "output_delay_min", "output_delay_max")}
        result["uncertainty"] = float(uncertainty.group(1))
    except (KeyError, AttributeError, ValueError):
        return None
    return result


def same(value, figure):
    try:
        return abs(float(value) - figure) < 1e-3
    except ValueError:
        return False


def check_constraints(check, label, commands, ports, registers, figures):
    """The layout's final constraints against the requirement and the source.

    The clock must be clk on port clk at the clock of the requirements, every
    uncertainty and port delay must have the figure of the source constraints,
    with a minimum and a maximum on every port but the clock, the clock must
    be propagated where there is a tree, and no other kind of constraint may
    appear but the exceptions, which are judged on their own.
    """
    if figures is None:
        check.result(f"{label} constraints", False,
                     "no port delay or clock uncertainty figures in the source constraints")
        return
    allowed = ("current_design", "create_clock", "set_clock_uncertainty", "set_propagated_clock",
               "set_input_delay", "set_output_delay") + EXCEPTIONS
    others = sorted({command.split()[0] for command, _ in commands} - set(allowed))
    check.result(f"{label} constraint kinds", not others,
                 "clock, uncertainty and port delays only" if not others else
                 "not in the source: " + ", ".join(others))

    clocks = [command for command, _ in commands if command.split()[0] == "create_clock"]
    clock_ok = False
    if len(clocks) == 1:
        period = re.search(r"-period\s+(\S+)", clocks[0])
        # Rising edge at 0 and falling edge at half the period, as the timer
        # takes a clock without a waveform
        waveform = re.search(r"-waveform\s+\{([^}]*)\}", clocks[0])
        edges = waveform.group(1).split() if waveform else ["0", str(CLOCK_PERIOD / 2)]
        clock_ok = (re.search(r"-name clk\b", clocks[0]) is not None and period is not None
                    and same(period.group(1), CLOCK_PERIOD)
                    and len(edges) == 2 and same(edges[0], 0.0) and same(edges[1], CLOCK_PERIOD / 2)
                    and re.search(r"\[get_ports \{?clk\}?\]", clocks[0]) is not None)
    check.result(f"{label} clock", clock_ok,
                 f"clk on port clk at {CLOCK_PERIOD:.0f} ps" if clock_ok else
                 f"{len(clocks)} clocks, not one clk on port clk at {CLOCK_PERIOD:.0f} ps "
                 "with the usual waveform")

    margins = [command.split() for command, _ in commands
               if command.split()[0] == "set_clock_uncertainty"]
    margin_ok = bool(margins) and all(len(words) > 1 and same(words[1], figures["uncertainty"])
                                      for words in margins)
    check.result(f"{label} clock uncertainty", margin_ok,
                 f"{figures['uncertainty']:.1f} ps as in the source" if margin_ok else
                 "missing or not " + f"{figures['uncertainty']:.1f} ps: "
                 + "; ".join(" ".join(words[:2]) for words in margins[:2]))

    if registers:
        propagated = any(command.split()[0] == "set_propagated_clock" and "clk" in command
                         for command, _ in commands)
        check.result(f"{label} propagated clock", propagated,
                     "clk timed through its tree" if propagated else "clk left ideal")

    delays = {}
    unreadable = []
    wrong = []
    for command, _ in commands:
        words = command.split()
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        names = port_names(command)
        if names is None or len(words) < 2:
            unreadable.append(command)
            continue
        limits = [kind for kind in ("min", "max") if f"-{kind}" in words] or ["min", "max"]
        side = "input" if words[0] == "set_input_delay" else "output"
        if "-clock_fall" in words:
            wrong.append(f"{side} delay from the falling edge on {names[0]}")
        for kind in limits:
            if not same(words[1], figures[f"{side}_delay_{kind}"]):
                wrong.append(f"{side} {kind} {words[1]} on {names[0]}")
            for name in names:
                delays.setdefault((words[0], name), set()).add(kind)
    if unreadable:
        check.result(f"{label} port delays", False, f"unparsed line: {unreadable[0][:80]}")
        return
    lacking = []
    for direction, name in ports:
        if name == "clk":
            continue
        command = "set_input_delay" if direction == "input" else "set_output_delay"
        if delays.get((command, name), set()) != {"min", "max"}:
            lacking.append(name)
    check.result(f"{label} port delays", bool(ports) and not lacking and not wrong,
                 f"{len(ports) - 1 - len(lacking)} of {len(ports) - 1} ports with min and max"
                 + (f", first lacking {lacking[0]}" if lacking else "")
                 + (f", {len(wrong)} delays not of the source, first {wrong[0]}" if wrong else
                    ", each of the source's figure"))


def check_units(check, netlist, top, glue, blocks):
    """Every module of the synthesized netlist but its top must be laid out."""
    if not os.path.isfile(netlist):
        check.result("units", False, f"missing {netlist}")
        return
    modules = set(re.findall(r"^\s*module\s+(\S+?)\s*[(;#]", read_text(netlist), re.M))
    if top not in modules:
        check.result("units", False, f"no module {top} in {netlist}")
        return
    units = modules - {top}
    laid = set(blocks) - {glue}
    missing = sorted(units - laid)
    extra = sorted(laid - units)
    check.result("units", not missing and not extra and glue in blocks,
                 f"all {len(units)} units of {top} and the glue" if not missing and not extra
                 and glue in blocks else
                 "; ".join(filter(None, [
                     "not laid out: " + ", ".join(missing) if missing else "",
                     "not units of the netlist: " + ", ".join(extra) if extra else "",
                     "" if glue in blocks else f"no {glue}"])))


def check_layout(check, folder, block, figures, source_exceptions):
    label = block
    reports = os.path.join(folder, "reports", "asap7", block, "base")
    results = os.path.join(folder, "results", "asap7", block, "base")
    files = {
        "signoff": os.path.join(reports, "6_signoff.rpt"),
        "sdc": os.path.join(reports, "6_signoff.sdc"),
        "drc": os.path.join(reports, "5_route_drc.rpt"),
        "final_drc": os.path.join(reports, "6_drc.rpt"),
        "gaps": os.path.join(reports, "6_signoff_gaps.rpt"),
        "odb": os.path.join(results, "6_final.odb"),
        "netlist": os.path.join(results, "6_final.v"),
        "gds": os.path.join(results, "6_final.gds"),
    }
    missing = [name for name, path in files.items() if not os.path.isfile(path)]
    check.result(f"{label} reports", not missing,
                 "all present" if not missing else "missing " + ", ".join(missing))
    if missing:
        return
    # The sign-off report is written after the final layout, in the same step
    if os.path.getmtime(files["signoff"]) < os.path.getmtime(files["odb"]):
        check.result(f"{label} report order", False, "6_signoff.rpt is older than 6_final.odb")
        return

    # A block without registers is timed port to port alone
    registers = len(REGISTER.findall(read_text(files["netlist"])))

    # Report sections
    text = read_text(files["signoff"])
    sections = re.findall(r"^section (\w+)$", text, re.M)
    absent = [name for name in SECTIONS if name not in sections]
    check.result(f"{label} report sections", not absent,
                 ", ".join(SECTIONS[:-1]) if not absent else "missing " + ", ".join(absent))
    if absent:
        return

    # Timing at each corner
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            match = re.search(rf"^timing {corner} {kind} worst (\S+) total (\S+)$", text, re.M)
            if not match:
                check.result(f"{label} {kind} at {corner}", False, "no line in the report")
                continue
            try:
                worst, total = float(match.group(1)), float(match.group(2))
            except ValueError:
                check.result(f"{label} {kind} at {corner}", False, f"unreadable: {match.group(0)}")
                continue
            # A slack of INF means that no path was timed
            check.result(f"{label} {kind} at {corner}",
                         math.isfinite(worst) and math.isfinite(total) and worst >= 0 and total >= 0,
                         f"worst slack {worst:.2f} ps, total negative slack {total:.2f} ps")
            if kind == "hold" and not registers:
                check_hold_through(check, label, corner, worst, figures)

    # Endpoints that fail at any corner, as the timer counts them
    match = re.search(r"^violations setup (\d+) hold (\d+)$", text, re.M)
    check.result(f"{label} failing endpoints", match is not None
                 and match.group(1) == "0" and match.group(2) == "0",
                 "no line in the report" if match is None else
                 f"{match.group(1)} setup, {match.group(2)} hold")

    # Gaps in the constraints, each check of the timer giving 0 for none
    found = dict(re.findall(r"^gap (\w+) ([01])$", text, re.M))
    unread = [name for name in GAPS if name not in found]
    gaps = [name for name in GAPS if found.get(name) == "1"]
    listed = [line for line in read_text(files["gaps"]).splitlines() if line.strip()]
    check.result(f"{label} constraint gaps", not unread and not gaps and not listed,
                 f"none of {len(GAPS)} kinds" if not unread and not gaps and not listed else
                 (f"no line for {', '.join(unread)}" if unread else
                  f"found {', '.join(gaps)}" if gaps else
                  f"6_signoff_gaps.rpt lists: {listed[0][:80]}"))

    # Routed nets
    match = re.search(r"^nets signal (\d+) unrouted (\d+)$", text, re.M)
    if not match:
        check.result(f"{label} routed nets", False, "no line in the report")
    else:
        signal, unrouted = int(match.group(1)), int(match.group(2))
        routed = re.search(r"^routed design ([01])$", text, re.M)
        check.result(f"{label} routed nets", signal > 0 and unrouted == 0
                     and routed is not None and routed.group(1) == "1",
                     f"{signal - unrouted} of {signal} signal nets routed, "
                     + ("no line of the router's own test" if routed is None else
                        "every pin joined by the router's own test" if routed.group(1) == "1"
                        else "a pin left unjoined by the router's own test"))

    # Router DRC: the count of the final check, its report and the router's own
    # report must all give none. The router's report is empty when it ends clean,
    # so it does not pass on its own.
    match = re.search(r"^drc violations (\d+)$", text, re.M)
    listed = count_violations(read_text(files["final_drc"]))
    if not match:
        check.result(f"{label} final DRC", False, "no violation count in the sign-off report")
    else:
        counted = int(match.group(1))
        check.result(f"{label} final DRC", counted == 0 and listed == 0,
                     f"{counted} violations counted, {listed} in 6_drc.rpt")
    route_log = os.path.join(folder, "logs", "asap7", block, "base", "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", read_text(route_log)) \
        if os.path.isfile(route_log) else []
    check.result(f"{label} router DRC", bool(counts) and int(counts[-1]) == 0
                 and count_violations(read_text(files["drc"])) == 0,
                 (f"{counts[-1]} after the last iteration" if counts else
                  "no violation count in 5_2_route.log")
                 + f", {count_violations(read_text(files['drc']))} in 5_route_drc.rpt")

    # Clock, uncertainty and port delays as the source constraints give them
    ports = re.findall(r"^port (input|output|inout) (\S+)$", text, re.M)
    commands = sdc_commands(read_text(files["sdc"]))
    check_constraints(check, label, commands, ports, registers, figures)

    # No exception beyond those of the source constraints
    final = sum(1 for command, _ in commands if command.split()[0] in EXCEPTIONS)
    check.result(f"{label} exceptions in the layout", final <= source_exceptions,
                 f"{final} in the layout's constraints, {source_exceptions} in the source")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sdc", required=True, help="source constraints")
    parser.add_argument("--setting", action="append", required=True, dest="settings",
                        help="a layout setting recorded with each layout, once for each")
    parser.add_argument("--netlist", help="synthesized netlist whose every unit must be given")
    parser.add_argument("--top", help="its top module")
    parser.add_argument("--glue", help="the block of the cells of the top outside the units")
    parser.add_argument("layouts", nargs="+", help="FOLDER:BLOCK:NETLIST")
    args = parser.parse_args()

    check = Checker()
    if not os.path.isfile(args.sdc):
        check.result("constraints", False, f"missing {args.sdc}")
        return 1
    source_exceptions = check_exceptions(check, args.sdc, None)
    # Read once, and judged in each layout that uses them
    figures = source_figures(args.sdc)
    if args.netlist:
        check_units(check, args.netlist, args.top, args.glue,
                    [layout.split(":")[1] for layout in args.layouts if layout.count(":") == 2])
    for layout in args.layouts:
        fields = layout.split(":")
        if len(fields) != 3:
            sys.exit(f"expected FOLDER:BLOCK:NETLIST, got {layout}")
        folder, block, netlist = fields
        check_inputs(check, block, folder, netlist, args.settings)
        check_layout(check, folder, block, figures, source_exceptions)

    print(f"{'PASS' if check.failures == 0 else 'FAIL'}  layout sign-off: "
          f"{check.failures} failing checks")
    return 0 if check.failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
