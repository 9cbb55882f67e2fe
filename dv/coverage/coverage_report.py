#!/usr/bin/env python3
# =============================================================================
# coverage_report.py
# Merged line, branch and cover point figures
# =============================================================================

import argparse
import collections
import hashlib
import os
import re
import shutil
import subprocess
import sys

ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
SCOPE = ("rtl/core/", "rtl/ram/")
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from testbench import read_rows  # noqa: E402
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SOURCE = re.compile(r"^([ ~%])(\d*) ")
POINT = re.compile(r"^[+-](\d+)  point: type=(\w+) comment=\S* hier=(\S+)$")


class CheckError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage tool
# -----------------------------------------------------------------------------
def tool(*arguments):
    result = subprocess.run(["verilator_coverage", *arguments], capture_output=True, text=True,
                            check=False, cwd=ROOT)
    if result.returncode:
        raise CheckError(f"verilator_coverage {' '.join(arguments)} failed:\n"
                         f"{result.stdout}{result.stderr}")


def annotate(data, folder):
    """Lines of each annotated file: [count or None, [(type, hier, count) of its points]]."""
    shutil.rmtree(folder, ignore_errors=True)
    tool("--annotate", folder, "--annotate-all", "--annotate-points", data)
    files = {}
    for name in os.listdir(folder):
        with open(os.path.join(folder, name), encoding="utf-8", errors="replace") as handle:
            text = handle.read().splitlines()
        if not text or "verilator_coverage annotation" not in text[0]:
            raise CheckError(f"{folder}/{name} does not start with the annotation header")
        lines = files[name] = []
        for number, raw in enumerate(text[1:], 2):
            point, source = POINT.match(raw), SOURCE.match(raw)
            if point and lines:
                lines[-1][1].append((point.group(2), point.group(3), int(point.group(1))))
            elif source and (source.group(2) or source.group(1) == " "):
                lines.append([int(source.group(2)) if source.group(2) else None, []])
            else:
                raise CheckError(f"{folder}/{name}:{number}: cannot parse '{raw[:60]}'")
    return files


# Arms come from the merged data, not from the annotation, because the
# annotation names neither an arm's column nor its first line, so one arm
# listed on two lines cannot be told from two arms with the same count.
def arms(path, scope):
    """Sum of each arm and block over instances and variants: (file, line, column, kind)."""
    found = collections.defaultdict(lambda: [0, set()])
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            record = RECORD.match(raw.rstrip("\n"))
            if not record and raw.strip() and not raw.startswith("#"):
                raise CheckError(f"{path}:{number}: cannot parse '{raw[:60]}'")
            fields = dict(item.split("\x02", 1) for item in record.group(1).split("\x01")
                          if item) if record else {}
            if fields.get("f") not in scope:
                continue
            if fields.get("t") not in ("line", "branch") or fields.get("o") not in ARMS | {"block"} \
                    or "l" not in fields:
                raise CheckError(f"{path}:{number}: unexpected point {fields.get('t')}/"
                                 f"{fields.get('o')} at {fields['f']}:{fields.get('l')}")
            entry = found[(fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["o"])]
            entry[0] += int(record.group(2))
            for part in filter(None, fields.get("S", "").split(",")):
                first, _, last = part.partition("-")
                entry[1].update(range(int(first), int(last or first) + 1))
    if not found:
        raise CheckError(f"{path} holds no point of the covered RTL files")
    return found


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def figures(name, source, annotated, found, rules):
    """Lines and branches of one file after its exclusions, and what they found."""
    problems, dropped, spans = [], set(), []
    branches = [0, 0]

    def matches(rule, number):
        return rule["first"] <= number <= rule["last"] or rule["pattern"] and \
            number <= len(source) and rule["pattern"].search(source[number - 1])

    # An excluded point takes the points nested in it along, and its lines
    for (_, line, _, kind), (count, lines) in sorted(i for i in found.items() if i[0][0] == name):
        rule = next((r for r in rules if matches(r, line)), None) or \
            next((r for first, last, r in spans if first < line <= last), None)
        if rule:
            spans.append((line, max(lines | {line}), rule))
            rule["points"] += 1
            rule["lines"] |= {n for n in lines if n >= line}
            dropped |= {n for n in lines if n >= line}
            if count:
                problems.append(f"{name}:{line}: excluded {kind} was hit {count} times "
                                f"({rule['where']})")
        elif kind in ARMS:
            branches[0] += count > 0
            branches[1] += 1

    # A line counts as run when any point on it was hit
    counts = {n: entry[0] for n, entry in enumerate(annotated, 1) if entry[0] is not None}
    for rule in rules:
        for number, count in counts.items():
            if matches(rule, number):
                rule["lines"].add(number)
                dropped.add(number)
                if count:
                    problems.append(f"{name}:{number}: excluded line was run {count} times "
                                    f"({rule['where']})")
    counted = [count for number, count in counts.items() if number not in dropped]
    return (sum(c > 0 for c in counted), len(counted)), tuple(branches), problems


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def row(label, lines, branches, excluded=""):
    def shown(pair):
        return f"{percent(pair):6.1f}" if pair[1] else f"{'-':>6}"
    return (f"{label:<22} {lines[0]:>5}/{lines[1]:<5} {shown(lines)}  "
            f"{branches[0]:>5}/{branches[1]:<5} {shown(branches)}  {excluded:>4}").rstrip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--rtl-list", default="rtl/mws_rtl.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    args = parser.parse_args()
    root = ROOT
    build = os.path.abspath(args.build)
    failures, units = [], {}
    try:
        if shutil.which("verilator_coverage") is None:
            raise CheckError("verilator_coverage is not on the path")

        # Inputs, and data only from a build of the RTL as it is now
        scope = [fields[0] for _, fields in read_rows(os.path.join(root, args.rtl_list), 1, "file")
                 if fields[0].startswith(SCOPE)]
        if not scope:
            raise CheckError(f"{args.rtl_list} names no file under {', '.join(SCOPE)}")
        if not os.path.exists(os.path.join(build, "runs.txt")):
            raise CheckError(f"{build} holds no coverage runs: run them first")
        built = dict(reversed(fields) for _, fields in read_rows(
            os.path.join(build, "sources.txt"), 2, "digest file"))
        for name in scope:
            with open(os.path.join(root, name), "rb") as handle:
                if built.get(name) != hashlib.sha256(handle.read()).hexdigest():
                    raise CheckError(f"{name} changed after the coverage build: rerun the runs")
        runs = [fields for _, fields in read_rows(os.path.join(build, "runs.txt"), 5,
                                                  "status test variant seed data")]
        if not runs or any(len(run) != 5 for run in runs):
            raise CheckError("runs.txt lists no run, or a line with other than five fields")
        rules = []
        path = os.path.join(root, args.exclusions)
        for number, (name, place, reason) in read_rows(path, 3, "file where reason", 2):
            where = f"{path}:{number}"
            span = re.fullmatch(r"(\d+)(?:-(\d+))?", place)
            if name not in scope:
                raise CheckError(f"{where}: {name} is not a covered RTL file")
            if not span and not re.fullmatch(r"/.+/", place):
                raise CheckError(f"{where}: '{place}' is neither a line, a range nor a /pattern/")
            rules.append({"where": where, "file": name, "text": place, "reason": reason.strip(),
                          "first": int(span.group(1)) if span else 0,
                          "last": int(span.group(2) or span.group(1)) if span else -1,
                          "pattern": None if span else re.compile(place[1:-1]),
                          "points": 0, "lines": set()})
        listed = []
        path = os.path.join(root, args.cover_points)
        for number, (variants, point, *extra) in read_rows(path, 2, "variants name"):
            where = f"{path}:{number}"
            if extra or set(variants.lower().split(",")) - {"a", "b"}:
                raise CheckError(f"{where}: expected 'variants name' with variants A and B")
            listed += [(variant, point) for variant in variants.lower().split(",")]

        # Passing runs merged per variant, then both, and annotated by the tool
        cover = collections.Counter()
        for variant in sorted({run[2] for run in runs}):
            inputs = [os.path.join(build, r[4]) for r in runs if r[0] == "PASS" and r[2] == variant]
            if not inputs or not all(os.path.exists(path) for path in inputs):
                raise CheckError(f"variant {variant.upper()} has no passing run or lacks data")
            tool("--write", os.path.join(build, f"merged_{variant}.dat"), *inputs)
            points = {(hier, count) for lines in annotate(os.path.join(
                build, f"merged_{variant}.dat"), os.path.join(build, f"annotated_{variant}"))
                .values() for line in lines for kind, hier, count in line[1] if kind == "user"}
            for hier, count in points:
                name = hier.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
                cover[(variant, re.sub(r"\[[^\]]*\]", "[*]", name))] += count
        merged = os.path.join(build, "merged.dat")
        tool("--write", merged, *[os.path.join(build, f"merged_{v}.dat")
                                  for v in sorted({run[2] for run in runs})])
        annotated = annotate(merged, os.path.join(build, "annotated"))
        found = arms(merged, scope)
        if len({os.path.basename(name) for name in scope}) != len(scope):
            raise CheckError("two covered RTL files share a name, so their annotations clash")

        for name in scope:
            with open(os.path.join(root, name), encoding="utf-8") as handle:
                source = handle.read().splitlines()
            lines = annotated.get(os.path.basename(name), [[None, []]] * len(source))
            if os.path.basename(name) not in annotated and any(k[0] == name for k in found):
                raise CheckError(f"{name} has coverage points but no annotation")
            # The annotation ends with one blank line of its own
            if lines[len(source):] == [[None, []]]:
                lines = lines[:-1]
            if len(lines) != len(source):
                raise CheckError(f"the annotation of {name} has {len(lines)} lines, "
                                 f"not {len(source)}")
            file_rules = [r for r in rules if r["file"] == name]
            units[name] = figures(name, source, lines, found, file_rules) + (
                sum(r["points"] for r in file_rules),)
            failures += units[name][2]
    except CheckError as error:
        print(f"coverage check cannot run: {error}")
        return 1
    failures += [f"{r['where']}: exclusion matches no coverage point or line"
                 for r in rules if not r["points"] and not r["lines"]]

    # Line and branch figures
    total = [tuple(sum(u[i][j] for u in units.values()) for j in (0, 1)) for i in (0, 1)]
    report = [f"{'unit':<22} {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}  {'excl':>4}"]
    report.append("-" * len(report[0]))
    for name, (lines, branches, _, excluded) in units.items():
        low = percent(lines) < args.line_goal or percent(branches) < args.branch_goal
        report.append(row(os.path.splitext(os.path.basename(name))[0], lines, branches,
                          str(excluded)) + ("  below goal" if low else ""))
    report += ["-" * len(report[0]), row("total", *total)]
    for figure, pair, goal in (("line", total[0], args.line_goal),
                               ("branch", total[1], args.branch_goal)):
        if percent(pair) < goal:
            failures.append(f"{figure} coverage {percent(pair):.1f}% is below {goal:.0f}%")

    # Cover points of the test plan
    report += ["", "Cover points (hits, variant, name):"]
    for variant, name in listed:
        count = cover.get((variant, name))
        report.append(f"{'missing' if count is None else count:>9}  {variant.upper()}  {name}")
        if not count:
            failures.append(f"cover point {name} (variant {variant.upper()}) "
                            f"{'is not in the coverage data' if count is None else 'was never hit'}")
    unlisted = sorted(set(cover) - set(listed))
    if unlisted:
        report += ["", "Cover points outside the test plan list:"]
        report += [f"{cover[key]:>9}  {key[0].upper()}  {key[1]}" for key in unlisted]

    skipped = [run for run in runs if run[0] != "PASS"]
    if skipped:
        report += ["", "Runs left out of the figures because they failed:"]
        report += [f"  {run[1]} variant {run[2].upper()} seed {run[3]}" for run in skipped]
    if rules:
        report += ["", "Exclusions:"]
        report += [f"  {r['file']} {r['text']} ({r['points']} points, {len(r['lines'])} lines): "
                   f"{r['reason']}" for r in rules]
    report += [""] + (["FAIL " + f for f in failures] if failures else ["coverage goals met"])
    with open(os.path.join(build, "coverage_summary.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"annotated sources in {os.path.join(build, 'annotated')}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
