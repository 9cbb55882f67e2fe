#!/usr/bin/env python3
# =============================================================================
# run.py
# Runs the mutant table against its tests
# =============================================================================

import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [HERE, os.path.dirname(HERE)]
from draw import BLOCKS, COLUMNS, collapsed, read_table  # noqa: E402
from testbench import read_list, read_rows, simulate, templates, top_results  # noqa: E402
from testbench import unit_bench, unit_summary, VARIANT_INDEX  # noqa: E402

MAX_WAIVED = 2
LEAVING = ("no-build", "line-gone")
NO_VERDICT = ("timeout", "error", "baseline-fail", "line-moved")


# -----------------------------------------------------------------------------
# Waivers and tests
# -----------------------------------------------------------------------------
def read_waivers(path, ids):
    """Survivors allowed to pass: at most two waived, any number proved equivalent."""
    waived = {}
    root = os.path.dirname(os.path.dirname(HERE))
    if not os.path.exists(path):
        return waived
    for number, (row_id, kind, reason) in read_rows(
            path, 3, "id waived reason' or 'id equivalent proof", 2):
        if row_id not in ids:
            sys.exit(f"{path}:{number}: {row_id} is not in the table")
        if kind not in ("waived", "equivalent"):
            sys.exit(f"{path}:{number}: kind must be waived or equivalent")
        if kind == "equivalent" and not os.path.exists(os.path.join(root, reason.split()[0])):
            sys.exit(f"{path}:{number}: proof {reason.split()[0]} is missing")
        waived[row_id] = kind
    if list(waived.values()).count("waived") > MAX_WAIVED:
        sys.exit(f"{path}: more than {MAX_WAIVED} survivors are waived")
    return waived


def parse_test(field, flags):
    """Run of a row's test field: 'unit <bench>' or '<test> <variant> <seed>'."""
    words = field.split()
    if len(words) == 2 and words[0] == "unit":
        unit_bench(words[1])
        return ("unit:" + words[1], "a", "1", ())
    if len(words) == 3 and words[1] in VARIANT_INDEX and words[2].isdigit():
        if tuple(words) not in flags:
            sys.exit(f"{field} is not in the test list")
        return tuple(words) + (flags[tuple(words)],)
    sys.exit(f"bad test field '{field}'")


def verdict(entry, code, text):
    """killed, survived, no-build or error from the exit code and the log."""
    if code is None:
        return "timeout"
    if entry[0].startswith("unit:"):
        summary = unit_summary(text)
        if not summary and not re.search(r"cycle \d+: ", text):
            return "no-build" if code != 0 else "error"
        if summary and summary[1] == 0 and summary[0] != 0 and code == 0:
            return "survived"
        return "killed" if code != 0 or (summary and summary[1] != 0) else "error"
    # The first line of a run names its variant, except in Malvasia-LSU
    test, variant, seed, _ = entry
    start = r"(?![\d:])" if variant == "lsu" else " variant "
    if not re.search(rf"^TEST {re.escape(test)} seed {seed}{start}", text, re.M):
        return "no-build" if code != 0 else "error"
    results = top_results(test, seed, text)
    if "FAIL" in results:
        return "killed"
    if "PASS" in results:
        # A bound checker that fires ends a passing run with a non-zero exit
        return "survived" if code == 0 else "killed"
    return "error"


# -----------------------------------------------------------------------------
# Scratch copies
# -----------------------------------------------------------------------------
def make_copy(root, folder):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    shutil.copytree(os.path.join(root, "dv"), os.path.join(folder, "dv"),
                    ignore=shutil.ignore_patterns("mutants", "__pycache__"))


def find_line(lines, row):
    """Index of the row's old text at its recorded line, else None. The text
    is never looked for elsewhere, because a line with the same text may be
    another statement."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and collapsed(lines[index]) == collapsed(row["old"]):
        return index
    return None


def placement(root, row):
    """None when the row applies, else line-moved (its text stands on other
    lines, so the row's line must be set again) or line-gone."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return "line-gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    if find_line(lines, row) is not None:
        return None
    moved = [i + 1 for i, line in enumerate(lines) if collapsed(line) == collapsed(row["old"])]
    if moved:
        print(f"{row['id']}: text not on line {row['line']} of {row['file']}, "
              f"found on line {', '.join(map(str, moved))}")
        return "line-moved"
    return "line-gone"


def apply(row, source, target):
    """Writes the source with the row's new text to target, False if the line is gone."""
    if not os.path.exists(source):
        return False
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return False
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def record(table, statuses):
    with open(table, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in statuses:
            lines[index] = "\t".join(fields[:-1] + [statuses[fields[0]]])
    with open(table, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(
        description="Run mutant rows against their tests. The block gives the test list "
        "that the test fields name, and the default table and waivers: dv/mutants/mutants.tsv "
        "and waivers.txt for ws, dv/mutants/lsu_mutants.tsv and lsu_waivers.txt for lsu.")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ws",
                        help="ws (Malvasia-WS) or lsu (Malvasia-LSU)")
    parser.add_argument("--table", help="default: the table of the block")
    parser.add_argument("--waivers", help="default: the waivers of the block")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--ids", default="", help="comma-separated row ids")
    parser.add_argument("--units", default="", help="comma-separated units")
    parser.add_argument("--enabled", default="", help="file listing the units to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the unmutated run of each test")
    parser.add_argument("--record", action="store_true",
                        help="write the statuses into the table")
    args = parser.parse_args()

    # Selection
    block = BLOCKS[args.block]
    args.table = args.table or block.table
    args.waivers = args.waivers or block.waivers
    root = os.getcwd()
    if not os.path.exists(args.table):
        sys.exit(f"{args.table} does not exist")
    rows = read_table(args.table)
    waivers = read_waivers(args.waivers, {row["id"] for row in rows})
    ids = set(filter(None, args.ids.split(",")))
    if ids - {row["id"] for row in rows}:
        sys.exit(f"unknown ids: {' '.join(sorted(ids - {row['id'] for row in rows}))}")
    units = set(filter(None, args.units.split(",")))
    if args.enabled:
        units |= {fields[0] for _, fields in read_rows(args.enabled, 1, "unit")}
        if not units:
            sys.exit(f"no unit is enabled in {args.enabled}")
    if units - set(block.units):
        sys.exit(f"unknown units: {' '.join(sorted(units - set(block.units)))}")
    rows = [r for r in rows if (not ids or r["id"] in ids) and (not units or r["unit"] in units)]
    if not rows:
        sys.exit("no mutant row selected")
    flags = {tuple(e[:3]): tuple(e[3]) for e in read_list(block.tests, block=block.variant)}
    tests = {row["id"]: parse_test(row["test"], flags) for row in rows}
    commands = templates(tests.values())
    scratch = os.path.abspath(os.path.join(args.build, "run"))
    os.makedirs(scratch, exist_ok=True)

    def run_copy(name, entry, row=None):
        folder = os.path.join(scratch, name)
        make_copy(root, folder)
        if row and not apply(row, os.path.join(root, row["file"]),
                             os.path.join(folder, row["file"])):
            return "line-gone", 0.0, ""
        log = os.path.join(folder, "test.log")
        code, elapsed, text = simulate(entry, commands, log, args.timeout, folder)
        return verdict(entry, code, text), elapsed, log

    # Lines gone from the RTL, then unmutated runs, so that a test failing on its
    # own is not counted as a kill
    placed = {r["id"]: placement(root, r) for r in rows}
    statuses = {i: p for i, p in placed.items() if p}
    live = [r for r in rows if r["id"] not in statuses]
    if not args.no_baseline and live:
        needed = sorted({tests[r["id"]] for r in live})
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            baseline = dict(zip(needed, pool.map(lambda e: run_copy(
                "baseline-" + "-".join(e[:3]).replace(":", "-"), e), needed)))
        for entry, (status, elapsed, log) in baseline.items():
            if status != "survived":
                outcome = "fails" if status == "killed" else status
                print(f"baseline {' '.join(entry[:3])}: {outcome} ({elapsed:.1f} s) {log}")
        statuses.update({r["id"]: "baseline-fail" for r in live
                         if baseline[tests[r["id"]]][0] != "survived"})
        live = [r for r in live if r["id"] not in statuses]

    # Mutant runs
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (status, elapsed, log) in zip(live, pool.map(
                lambda r: run_copy(r["id"], tests[r["id"]], r), live)):
            statuses[row["id"]] = status
            print(f"{row['id']} {status:9} {row['test']:28} ({elapsed:.1f} s) "
                  f"{log if status != 'killed' else ''}".rstrip(), flush=True)

    # Results
    results = os.path.join(args.build, "results.tsv")
    with open(results, "w", encoding="utf-8") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(dict(row, status=statuses[row["id"]])[c]
                                   for c in COLUMNS) + "\n")
    if args.record:
        record(args.table, statuses)
    print(f"\n{'id':5} {'unit':12} {'class':8} {'operator':20} {'status':14} test")
    for row in rows:
        status = statuses[row["id"]]
        if status == "survived" and row["id"] in waivers:
            status += f" ({waivers[row['id']]})"
        print(f"{row['id']:5} {row['unit']:12} {row['class']:8} {row['operator']:20} "
              f"{status:14} {row['test']}")

    counts = collections.Counter(statuses.values())
    survivors = sorted(i for i, s in statuses.items() if s == "survived" and i not in waivers)
    unjudged = sorted(i for i, s in statuses.items() if s in NO_VERDICT)
    print("\n" + ", ".join(f"{n} {s}" for s, n in sorted(counts.items())) +
          f"; {counts['killed']} of {counts['killed'] + counts['survived']} judged rows killed")
    for status in LEAVING:
        gone = sorted(i for i, s in statuses.items() if s == status)
        if gone:
            print(f"{status} (leave the table): {' '.join(gone)}")
    if unjudged:
        print(f"no verdict: {' '.join(unjudged)}")
    if survivors:
        print(f"survivors without a waiver: {' '.join(survivors)}")
    print(f"results in {results}")
    return 1 if survivors or unjudged else 0


if __name__ == "__main__":
    sys.exit(main())
