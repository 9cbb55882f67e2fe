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

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from testbench import read_rows  # noqa: E402

ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
GOAL = 90.0

# Covered files, runs and lists of each block. A block with one variant has
# no variants column in its cover point list.
BLOCKS = {
    "ws": {"title": "Malvasia-WS", "files": "rtl/mws_rtl.f", "under": ("rtl/core/", "rtl/ram/"),
           "variants": ("a", "b"), "exclusions": "dv/coverage/exclusions.txt",
           "cover_points": "dv/coverage/cover_points.txt", "merged": "merged",
           "annotated": "annotated"},
    "lsu": {"title": "Malvasia-LSU", "files": "rtl/mws_lsu.f",
            "under": ("rtl/lsu/core/", "rtl/lsu/ram/"), "variants": ("lsu",),
            "exclusions": "dv/coverage/lsu_exclusions.txt",
            "cover_points": "dv/coverage/lsu_cover_points.txt", "merged": "merged_lsu",
            "annotated": "annotated_lsu"},
}


def stop(message):
    print(f"coverage check cannot run: {message}")
    sys.exit(1)


def tool(*arguments):
    result = subprocess.run(["verilator_coverage", *arguments], capture_output=True, text=True)
    if result.returncode:
        stop(f"verilator_coverage {' '.join(arguments)} failed:\n{result.stdout}{result.stderr}")


# A data file holds one point a line, an lcov file one key and value a line
def records(path):
    found = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle.read().split("\n"), 1):
            point, (key, _, value) = re.fullmatch(r"C '(.*)' (\d+)", line), line.partition(":")
            if point:
                found.append((dict(item.split("\x02", 1) for item in point[1].split("\x01")
                                   if item), int(point[2])))
            elif key in ("SF", "DA"):
                found.append((key, value))
            elif line.strip() and line[0] != "#" and key not in ("TN", "BRDA", "BRF", "BRH",
                                                                 "end_of_record"):
                stop(f"{path}:{number}: cannot parse '{line[:60]}'")
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(label, lines, branches, excluded="", mark=True):
    shown = [f"{percent(*pair):6.1f}" if pair[1] else f"{'-':>6}" for pair in (lines, branches)]
    low = mark and min(percent(*lines), percent(*branches)) < GOAL
    return (f"{label:<22} {lines[0]:>5}/{lines[1]:<5} {shown[0]}  {branches[0]:>5}/"
            f"{branches[1]:<5} {shown[1]}  {excluded:>4}").rstrip() + "  below goal" * low


def read_lists(block, scope):
    rules, listed = [], []
    for number, (name, place, reason) in read_rows(block["exclusions"], 3, "file where reason", 2):
        span = re.fullmatch(r"(\d+)(?:-(\d+))?", place)
        if name not in scope or not span and not re.fullmatch(r"/.+/", place):
            stop(f"{block['exclusions']}:{number}: expected a covered file and a line, a-b or "
                 f"/pattern/")
        rules.append({"where": f"{block['exclusions']}:{number}", "file": name, "text": place,
                      "reason": reason, "points": 0, "lines": set(),
                      "lines_of": range(int(span[1]), int(span[2] or span[1]) + 1) if span else (),
                      "pattern": None if span else re.compile(place[1:-1])})
    single = len(block["variants"]) == 1
    for number, fields in read_rows(block["cover_points"], 1 if single else 2,
                                    "name" if single else "variants name"):
        if single and len(fields) == 1:
            listed.append((block["variants"][0], fields[0]))
            continue
        variants = fields[0].lower().split(",")
        if single or len(fields) != 2 or set(variants) - set(block["variants"]):
            stop(f"{block['cover_points']}:{number}: expected " +
                 ("one name" if single else "'variants name' with variants A and B"))
        listed += [(variant, fields[1]) for variant in variants]
    return rules, listed


def report_block(block, runs, build):
    """Report lines and failures of one block."""
    scope = [f[0] for _, f in read_rows(block["files"], 1, "file")
             if f[0].startswith(block["under"])]
    if not scope:
        stop(f"no covered RTL file in {block['files']}")
    built = {f[1]: f[0] for _, f in read_rows(f"{build}/sources.txt", 2, "digest file")}
    for name in scope:
        with open(name, "rb") as handle:
            if built.get(name) != hashlib.sha256(handle.read()).hexdigest():
                stop(f"{name} changed after the coverage build: rerun the runs")
    rules, listed = read_lists(block, scope)

    # Passing runs merged per variant for the cover points, then across variants
    cover, merged = collections.Counter(), []
    for variant in block["variants"]:
        inputs = [f"{build}/{run[4]}" for run in runs if run[0] == "PASS" and run[2] == variant]
        if not inputs or not all(map(os.path.exists, inputs)):
            stop(f"variant {variant.upper()} has no passing run or lacks data")

        # The merge drops a line it cannot read, so every run's data is read here first
        for path in inputs:
            records(path)
        merged.append(f"{build}/merged_{variant}.dat")
        tool("--write", merged[-1], *inputs)
        for fields, count in records(merged[-1]):
            if fields.get("t") == "user":
                hier = fields["h"].replace("__BRA__", "[").replace("__KET__", "]")
                hier = re.sub(r"\[[^\]]*\]", "[*]", hier.replace("__DOT__", "."))
                cover[(variant, hier)] += count
    data, info = f"{build}/{block['merged']}.dat", f"{build}/{block['merged']}.info"
    if len(merged) > 1:
        tool("--write", data, *merged)
    tool("--write-info", info, data)
    shutil.rmtree(f"{build}/{block['annotated']}", ignore_errors=True)
    tool("--annotate", f"{build}/{block['annotated']}", "--annotate-all", "--annotate-points",
         "--annotate-min", "1", data)

    # Line counts of the tool, then points summed over instances and variants
    counts, name = collections.defaultdict(dict), None
    for key, value in records(info):
        name = value if key == "SF" else name
        if key == "DA":
            counts[name][int(value.split(",")[0])] = int(value.split(",")[1])
    points = collections.defaultdict(lambda: [0, set()])
    for fields, count in records(data):
        if fields.get("f") not in scope:
            continue
        if fields.get("t") not in ("line", "branch") or fields.get("o") not in ARMS | {"block"}:
            stop(f"unexpected point {fields.get('t')}/{fields.get('o')} at {fields['f']}:"
                 f"{fields.get('l')}")
        entry = points[(fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["o"])]
        entry[0] += count
        for first, _, last in [part.partition("-") for part in fields.get("S", "").split(",")]:
            entry[1].update(range(int(first), int(last or first) + 1) if first else ())
    if not points:
        stop("the coverage data holds no point of the covered RTL files")

    # An excluded point takes the points nested in it along, and its lines
    units, failures = {}, []
    for name in scope:
        with open(name, encoding="utf-8") as handle:
            source = [""] + handle.read().splitlines()
        if max(counts[name], default=0) >= len(source) or not counts[name] and any(
                key[0] == name for key in points):
            stop(f"the line counts of {name} do not fit the file")
        file_rules = [rule for rule in rules if rule["file"] == name]
        nested, dropped, branches = {}, set(), [0, 0]

        def matches(rule, line):
            return line in rule["lines_of"] or bool(rule["pattern"] and line < len(source) and
                                                    rule["pattern"].search(source[line]))

        for (_, line, _, kind), (count, lines) in sorted(item for item in points.items()
                                                         if item[0][0] == name):
            rule = next((r for r in file_rules if matches(r, line)), nested.get(line))
            if rule:
                for number in range(line + 1, max(lines | {line}) + 1):
                    nested.setdefault(number, rule)
                rule["points"] += 1
                rule["lines"] |= {n for n in lines if n >= line}
                dropped |= {n for n in lines if n >= line}
                failures += [f"{name}:{line}: excluded {kind} was hit {count} times "
                             f"({rule['where']})"] * bool(count)
            elif kind in ARMS:
                branches = [branches[0] + (count > 0), branches[1] + 1]
        for rule in file_rules:
            for number, count in counts[name].items():
                if matches(rule, number):
                    rule["lines"].add(number)
                    dropped.add(number)
                    failures += [f"{name}:{number}: excluded line was run {count} times "
                                 f"({rule['where']})"] * bool(count)
        counted = [count for number, count in counts[name].items() if number not in dropped]
        units[name] = ((sum(c > 0 for c in counted), len(counted)), tuple(branches),
                       sum(rule["points"] for rule in file_rules))
    failures += [f"{r['where']}: exclusion matches no coverage point or line"
                 for r in rules if not r["points"] and not r["lines"]]

    # Table, cover points and exclusions
    total = [tuple(sum(unit[i][j] for unit in units.values()) for j in (0, 1)) for i in (0, 1)]
    report = [f"{'unit':<22} {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}  {'excl':>4}"]
    report = [block["title"], "=" * len(block["title"]), ""] + report
    report += ["-" * len(report[-1])] + [row(os.path.basename(name)[:-3], lines, branches, str(
        excluded)) for name, (lines, branches, excluded) in units.items()]
    report += ["-" * len(report[3]), row("total", *total, mark=False), "",
               "Cover points (hits, variant, name):"]
    failures += [f"{block['title']} {figure} coverage {percent(*pair):.1f}% is below {GOAL:.0f}%"
                 for figure, pair in zip(("line", "branch"), total) if percent(*pair) < GOAL]
    for variant, name in listed:
        count = cover.get((variant, name))
        report.append(f"{'missing' if count is None else count:>9}  {variant.upper()}  {name}")
        failures += [f"cover point {name} (variant {variant.upper()}) " + (
            "is not in the coverage data" if count is None else "was never hit")] * (not count)
    sections = {
        "Cover points outside the test plan list:": [
            f"{cover[key]:>9}  {key[0].upper()}  {key[1]}"
            for key in sorted(set(cover) - set(listed))],
        "Exclusions:": [f"  {r['file']} {r['text']} ({r['points']} points, {len(r['lines'])} "
                        f"lines): {r['reason']}" for r in rules]}
    for title, lines in sections.items():
        report += ["", title] + lines if lines else []
    return report + [""], failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--block", choices=("ws", "lsu", "all"), default="all")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.chdir(ROOT)
    if shutil.which("verilator_coverage") is None:
        stop("verilator_coverage is not on the path")
    if not os.path.exists(os.path.join(build, "runs.txt")):
        stop(f"no coverage runs in {build}")
    runs = [f for _, f in read_rows(f"{build}/runs.txt", 5, "status test variant seed data")]
    if any(len(run) != 5 for run in runs):
        stop("runs.txt holds a line with other than five fields")

    # Each block asked for is reported, the core first
    report, failures = [], []
    for key in ("ws", "lsu"):
        if args.block in (key, "all"):
            lines, found = report_block(BLOCKS[key], runs, build)
            report += lines
            failures += found
    failed = [f"  {run[1]} variant {run[2].upper()} seed {run[3]}"
              for run in runs if run[0] != "PASS"]
    if failed:
        report += ["Runs left out of the figures because they failed:"] + failed + [""]
    report += ["FAIL " + f for f in failures] if failures else ["coverage goals met"]
    with open(f"{build}/coverage_summary.txt", "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    print("\n".join(report) + f"\nannotated sources in {build}/" +
          " and ".join(BLOCKS[key]["annotated"] for key in ("ws", "lsu")
                       if args.block in (key, "all")))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
