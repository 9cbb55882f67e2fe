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

CODE_TYPES = {"line", "branch"}
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
CODE_KINDS = BRANCH_ARMS | {"block"}
SCOPE_FOLDERS = ("rtl/core/", "rtl/ram/")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


class CheckError(Exception):
    pass


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def strip_comment(raw):
    return raw.split("#", 1)[0].strip()


def read_scope(root, file_list):
    scope = []
    with open(os.path.join(root, file_list), encoding="utf-8") as handle:
        for raw in handle:
            name = strip_comment(raw)
            if name.startswith(SCOPE_FOLDERS):
                scope.append(name)
    if not scope:
        raise CheckError(f"{file_list} names no file under {', '.join(SCOPE_FOLDERS)}")
    return scope


def read_runs(build_dir):
    path = os.path.join(build_dir, "runs.txt")
    if not os.path.exists(path):
        raise CheckError(f"{path} is missing: run the coverage runs first")
    runs = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.split()
            if len(fields) != 5:
                raise CheckError(f"{path}:{number}: cannot parse '{raw.rstrip()}'")
            status, test, variant, seed, data = fields
            runs.append((status, test, variant, seed, os.path.join(build_dir, data)))
    if not runs:
        raise CheckError(f"{path} lists no run")
    return runs


def check_fresh(root, build_dir, scope):
    """Refuse data from a model built from other RTL than the files annotated."""
    path = os.path.join(build_dir, "sources.txt")
    if not os.path.exists(path):
        raise CheckError(f"{path} is missing: run the coverage runs first")
    built = {}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            value, _, name = raw.strip().partition(" ")
            built[name] = value
    changed = []
    for name in scope:
        with open(os.path.join(root, name), "rb") as handle:
            if built.get(name) != hashlib.sha256(handle.read()).hexdigest():
                changed.append(name)
    if changed:
        raise CheckError(f"{', '.join(changed)} changed after the coverage build: "
                         "rerun the coverage runs")


def read_exclusions(path, scope):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                raise CheckError(f"{path}:{number}: expected 'file where reason'")
            name, where, reason = fields
            if name not in scope:
                raise CheckError(f"{path}:{number}: {name} is not a covered RTL file")
            if re.fullmatch(r"/.+/", where):
                match = ("pattern", re.compile(where[1:-1]))
            elif re.fullmatch(r"\d+(-\d+)?", where):
                first, _, last = where.partition("-")
                match = ("range", (int(first), int(last or first)))
            else:
                raise CheckError(f"{path}:{number}: '{where}' is neither a line, a range "
                                 "nor a /pattern/")
            exclusions.append({"where": f"{path}:{number}", "file": name, "match": match,
                               "text": where, "reason": reason, "points": 0, "lines": set()})
    return exclusions


def read_cover_list(path):
    listed = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = strip_comment(raw)
            if not line:
                continue
            fields = line.split()
            if len(fields) != 2:
                raise CheckError(f"{path}:{number}: expected 'variants name'")
            for variant in fields[0].lower().split(","):
                if variant not in ("a", "b"):
                    raise CheckError(f"{path}:{number}: unknown variant '{variant}'")
                listed.append((variant, fields[1]))
    return listed


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def merge(inputs, output):
    missing = [path for path in inputs if not os.path.exists(path)]
    if missing:
        raise CheckError("coverage data missing: " + ", ".join(missing))
    result = subprocess.run(["verilator_coverage", "--write", output] + inputs,
                            capture_output=True, text=True, check=False)
    if result.returncode != 0 or not os.path.exists(output):
        raise CheckError(f"verilator_coverage could not merge into {output}:\n"
                         f"{result.stdout}{result.stderr}")


def cover_name(hierarchy):
    """Hierarchical name of a cover point, with every generate index as [*].

    Verilator sums the copies of a point made by a generate loop into one entry,
    so the copies cannot be told apart and the list names them together.
    """
    name = hierarchy.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    return re.sub(r"\[[^\]]*\]", "[*]", name)


def parse_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            found = POINT_LINE.match(line)
            if not found:
                raise CheckError(f"{path}:{number}: cannot parse '{line[:80]}'")
            fields = {}
            for item in found.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t", "o", "h"):
                if key not in fields:
                    raise CheckError(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(found.group(2))
            points.append(fields)
    if not points:
        raise CheckError(f"{path} holds no coverage point")
    return points


def collect_code(points, scope):
    """Sum each code point over instances and variants."""
    code = {}
    for point in points:
        if point["f"] not in scope:
            continue
        if point["t"] not in CODE_TYPES or point["o"] not in CODE_KINDS:
            raise CheckError(f"unexpected point kind {point['t']}/{point['o']} at "
                             f"{point['f']}:{point['l']}")
        key = (point["f"], int(point["l"]), int(point.get("n", 0)), point["o"])
        entry = code.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += point["count"]
        entry["lines"] |= parse_lines(point.get("S", ""))
    return code


def collect_user(points, variant, cover):
    for point in points:
        if point["t"] == "user":
            key = (variant, cover_name(point["h"]))
            cover[key] = cover.get(key, 0) + point["count"]


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def excluded_by(exclusion, name, number, source):
    if exclusion["file"] != name:
        return False
    kind, value = exclusion["match"]
    if kind == "range":
        return value[0] <= number <= value[1]
    return 0 < number <= len(source) and value.search(source[number - 1]) is not None


def figures(root, scope, code, exclusions):
    units = {}
    problems = []
    for name in scope:
        with open(os.path.join(root, name), encoding="utf-8") as handle:
            source = handle.read().splitlines()
        rules = [e for e in exclusions if e["file"] == name]
        arms = {key: entry for key, entry in code.items() if key[0] == name}

        # Arms, and the lines an excluded arm takes with it
        branch_hit = branch_total = 0
        dropped_lines = set()
        marks = collections.defaultdict(list)
        spans = []
        for (_, number, _, kind), entry in sorted(arms.items()):
            rule = next((r for r in rules if excluded_by(r, name, number, source)), None)
            if rule is None:
                rule = next((r for first, last, r in spans if first < number <= last), None)
            if rule:
                spans.append((number, max(entry["lines"] | {number}), rule))
                taken = {n for n in entry["lines"] if n >= number}
                rule["points"] += 1
                rule["lines"] |= {(name, n) for n in taken}
                dropped_lines |= taken
                if entry["count"]:
                    problems.append(f"{name}:{number}: excluded {kind} was hit "
                                    f"{entry['count']} times ({rule['where']})")
                marks[number].append(f"{kind} excluded")
                continue
            if kind in BRANCH_ARMS:
                branch_total += 1
                branch_hit += entry["count"] > 0
                marks[number].append(f"{kind} {entry['count']}")

        # Lines: a line counts as hit when any point that spans it was hit
        line_count = collections.defaultdict(int)
        spanned = set()
        for entry in arms.values():
            for line in entry["lines"]:
                spanned.add(line)
                line_count[line] = max(line_count[line], entry["count"])
        for rule in rules:
            for number in range(1, len(source) + 1):
                if number in spanned and excluded_by(rule, name, number, source):
                    rule["lines"].add((name, number))
                    dropped_lines.add(number)
                    if line_count[number]:
                        problems.append(f"{name}:{number}: excluded line was run "
                                        f"{line_count[number]} times ({rule['where']})")
        counted = spanned - dropped_lines
        line_hit = sum(1 for n in counted if line_count[n] > 0)

        units[name] = {
            "source": source,
            "counted": counted,
            "dropped": dropped_lines & spanned,
            "line_count": line_count,
            "marks": marks,
            "lines": (line_hit, len(counted)),
            "branches": (branch_hit, branch_total),
            "excluded": sum(r["points"] for r in rules),
        }

    for rule in exclusions:
        if rule["points"] == 0 and not rule["lines"]:
            problems.append(f"{rule['where']}: exclusion matches no coverage point or line")
    return units, problems


def percent(pair):
    hit, total = pair
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def write_annotation(build_dir, name, unit):
    folder = os.path.join(build_dir, "annotated")
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, os.path.basename(name) + ".txt")
    with open(path, "w", encoding="utf-8") as out:
        out.write(f"{name}: lines {unit['lines'][0]}/{unit['lines'][1]}, "
                  f"branches {unit['branches'][0]}/{unit['branches'][1]}\n")
        out.write("Marks: % line never run, ! an arm on the line never taken, "
                  "x excluded\n\n")
        for number, text in enumerate(unit["source"], 1):
            arms = unit["marks"].get(number, [])
            if number in unit["dropped"]:
                mark, count = "x", ""
            elif number in unit["counted"]:
                count = str(unit["line_count"][number])
                mark = "%" if unit["line_count"][number] == 0 else " "
                if any(a.endswith(" 0") for a in arms):
                    mark = "!"
            else:
                mark, count = " ", ""
            out.write(f"{mark} {count:>9} {number:5d}  {text}\n")
            if arms:
                out.write(f"{'':18}^ {', '.join(arms)}\n")
    return path


def shown(pair):
    return f"{percent(pair):6.1f}" if pair[1] else f"{'-':>6}"


def summary_table(units, total_lines, total_branches, goal_line, goal_branch):
    rows = [f"{'unit':<22} {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}  {'excl':>4}"]
    rows.append("-" * len(rows[0]))
    for name, unit in units.items():
        lines, branches = unit["lines"], unit["branches"]
        low = percent(lines) < goal_line or percent(branches) < goal_branch
        label = os.path.splitext(os.path.basename(name))[0]
        rows.append(f"{label:<22} {lines[0]:>5}/{lines[1]:<5} {shown(lines)}  "
                    f"{branches[0]:>5}/{branches[1]:<5} {shown(branches)}  "
                    f"{unit['excluded']:>4}{'  below goal' if low else ''}")
    rows.append("-" * len(rows[0]))
    rows.append(f"{'total':<22} {total_lines[0]:>5}/{total_lines[1]:<5} "
                f"{percent(total_lines):6.1f}  {total_branches[0]:>5}/{total_branches[1]:<5} "
                f"{percent(total_branches):6.1f}")
    return "\n".join(rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--rtl-list", default="rtl/mws_rtl.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build_dir = os.path.abspath(args.build)
    failures = []
    try:
        if shutil.which("verilator_coverage") is None:
            raise CheckError("verilator_coverage is not on the path")
        scope = read_scope(root, args.rtl_list)
        exclusions = read_exclusions(os.path.join(root, args.exclusions), scope)
        listed = read_cover_list(os.path.join(root, args.cover_points))
        runs = read_runs(build_dir)
        check_fresh(root, build_dir, scope)

        # Merge passing runs per variant, then both
        skipped = [r for r in runs if r[0] != "PASS"]
        merged = []
        code = {}
        cover = {}
        for variant in sorted({r[2] for r in runs}):
            inputs = [r[4] for r in runs if r[0] == "PASS" and r[2] == variant]
            if not inputs:
                raise CheckError(f"variant {variant.upper()} has no passing run")
            output = os.path.join(build_dir, f"merged_{variant}.dat")
            merge(inputs, output)
            merged.append(output)
            points = read_points(output)
            for key, entry in collect_code(points, scope).items():
                total = code.setdefault(key, {"count": 0, "lines": set()})
                total["count"] += entry["count"]
                total["lines"] |= entry["lines"]
            collect_user(points, variant, cover)
        merge(merged, os.path.join(build_dir, "merged.dat"))

        units, problems = figures(root, scope, code, exclusions)
        failures += problems
    except CheckError as error:
        print(f"coverage check cannot run: {error}")
        return 1

    # Line and branch figures
    total_lines = tuple(sum(u["lines"][i] for u in units.values()) for i in (0, 1))
    total_branches = tuple(sum(u["branches"][i] for u in units.values()) for i in (0, 1))
    for name, unit in units.items():
        write_annotation(build_dir, name, unit)
    table = summary_table(units, total_lines, total_branches, args.line_goal, args.branch_goal)
    if percent(total_lines) < args.line_goal:
        failures.append(f"line coverage {percent(total_lines):.1f}% is below "
                        f"{args.line_goal:.0f}%")
    if percent(total_branches) < args.branch_goal:
        failures.append(f"branch coverage {percent(total_branches):.1f}% is below "
                        f"{args.branch_goal:.0f}%")

    # Cover points of the test plan
    cover_rows = []
    for variant, name in listed:
        if (variant, name) not in cover:
            failures.append(f"cover point {name} (variant {variant.upper()}) is not in the "
                            "coverage data")
            cover_rows.append(f"{'missing':>9}  {variant.upper()}  {name}")
            continue
        count = cover[(variant, name)]
        cover_rows.append(f"{count:>9}  {variant.upper()}  {name}")
        if count == 0:
            failures.append(f"cover point {name} (variant {variant.upper()}) was never hit")
    unlisted = [f"{cover[k]:>9}  {k[0].upper()}  {k[1]}" for k in sorted(set(cover) - set(listed))]

    # Summary, printed and kept
    lines = [table, "", "Cover points (hits, variant, name):"] + cover_rows
    if unlisted:
        lines += ["", "Cover points outside the test plan list:"] + unlisted
    if skipped:
        lines += ["", "Runs left out of the figures because they failed:"]
        lines += [f"  {r[1]} variant {r[2].upper()} seed {r[3]}" for r in skipped]
    if exclusions:
        lines += ["", "Exclusions:"]
        lines += [f"  {e['file']} {e['text']} ({e['points']} points, {len(e['lines'])} lines): "
                  f"{e['reason']}" for e in exclusions]
    lines += [""] + (["FAIL " + f for f in failures] if failures else ["coverage goals met"])
    report = "\n".join(lines)
    with open(os.path.join(build_dir, "coverage_summary.txt"), "w", encoding="utf-8") as out:
        out.write(report + "\n")
    print(report)
    print(f"annotated sources in {os.path.join(build_dir, 'annotated')}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
