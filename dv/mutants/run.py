#!/usr/bin/env python3
# =============================================================================
# run.py
# Runs the mutant table against its tests
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, ".."))
from draw import COLUMNS, read_table  # noqa: E402
from run_tests import VARIANT_INDEX, read_list  # noqa: E402

MAX_WAIVED = 2

# Statuses that leave the table, and those that give no verdict
LEAVING = ("no-build", "line-gone")
NO_VERDICT = ("timeout", "error", "baseline-fail")


# -----------------------------------------------------------------------------
# Rows and waivers
# -----------------------------------------------------------------------------
def read_units(path):
    if not os.path.exists(path):
        sys.exit(f"{path} is missing")
    with open(path, encoding="utf-8") as handle:
        return {line.split("#", 1)[0].strip() for line in handle} - {""}


def read_waivers(path, ids):
    """Survivors allowed to pass: at most two waived, any number proved equivalent."""
    waived = {}
    if not os.path.exists(path):
        return waived
    root = os.path.dirname(os.path.dirname(HERE))
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected 'id waived reason' or 'id equivalent proof'")
            row_id, kind, reason = fields
            if row_id not in ids:
                sys.exit(f"{path}:{number}: {row_id} is not in the table")
            if kind == "equivalent":
                if not os.path.exists(os.path.join(root, reason.split()[0])):
                    sys.exit(f"{path}:{number}: proof {reason.split()[0]} is missing")
            elif kind != "waived":
                sys.exit(f"{path}:{number}: kind must be waived or equivalent")
            waived[row_id] = (kind, reason)
    if sum(kind == "waived" for kind, _ in waived.values()) > MAX_WAIVED:
        sys.exit(f"{path}: more than {MAX_WAIVED} survivors are waived")
    return waived


def parse_test(field):
    words = field.split()
    if len(words) == 2 and words[0] == "unit":
        return ("unit", words[1])
    if len(words) == 3 and words[1] in VARIANT_INDEX and words[2].isdigit():
        return ("top", words[0], words[1], words[2])
    sys.exit(f"bad test field '{field}'")


# -----------------------------------------------------------------------------
# Scratch copies
# -----------------------------------------------------------------------------
def make_copy(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    shutil.copytree(os.path.join(root, "dv"), os.path.join(folder, "dv"),
                    ignore=shutil.ignore_patterns("mutants", "__pycache__"))


def find_line(lines, row):
    """Index of the row's old text: its recorded line, else the nearest line
    that holds exactly that text (edits above it move it), else None."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not hits:
        return None
    return min(hits, key=lambda i: abs(i - index))


def apply(folder, row):
    """Writes the new text over the old one, or returns False if it is gone."""
    path = os.path.join(folder, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return True


def line_present(root, row):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return False
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    return find_line(lines, row) is not None


# -----------------------------------------------------------------------------
# Test commands and verdicts
# -----------------------------------------------------------------------------
class Commands:
    def __init__(self, root):
        self.top = os.environ.get("MWS_SIM_CMD", "")
        self.unit = os.environ.get("MWS_UNIT_SIM_CMD", "")
        self.random_init = os.environ.get("MWS_SIM_RANDOM_INIT", "")
        self.flags = {(t, v, s): f for t, v, s, f in read_list(
            os.path.join(root, "dv/tb/tests.txt"))}
        self.root = root

    def check(self, tests):
        kinds = {test[0] for test in tests}
        if "top" in kinds and not self.top:
            sys.exit("MWS_SIM_CMD is not set: run the mutants through make")
        if "unit" in kinds and not self.unit:
            sys.exit("MWS_UNIT_SIM_CMD is not set: run the mutants through make")
        for test in tests:
            if test[0] == "top" and test[1:] not in self.flags:
                sys.exit(f"{' '.join(test[1:])} is not in the test list")
            if test[0] == "unit" and not self.unit_files(test[1]):
                sys.exit(f"unit testbench {test[1]} has no file list or testbench")

    def unit_files(self, bench):
        folder = os.path.join(self.root, "dv/unit", bench)
        lists = sorted(glob.glob(os.path.join(folder, "*.f")))
        benches = sorted(glob.glob(os.path.join(folder, "tb_*.sv")))
        if len(lists) != 1 or len(benches) != 1:
            return None
        return (os.path.relpath(lists[0], self.root),
                os.path.splitext(os.path.basename(benches[0]))[0])

    def command(self, test):
        if test[0] == "unit":
            files, top = self.unit_files(test[1])
            text = self.unit.replace("{files}", files).replace("{top}", top)
            return text.replace("{seed}", "1").replace("{params}", "")
        _, name, variant, seed = test
        text = self.top
        if "random_state" in self.flags[(name, variant, seed)]:
            text += " " + self.random_init
        return (text.replace("{variant_index}", VARIANT_INDEX[variant])
                .replace("{variant}", variant).replace("{test}", name)
                .replace("{seed}", seed).replace("{plusargs}", ""))


def verdict(test, code, text):
    """killed, survived, no-build or error from the exit code and the log."""
    if test[0] == "unit":
        summary = re.search(r"^(\d+) passed, (\d+) failed", text, re.M)
        started = summary or re.search(r"cycle \d+: ", text)
        if not started:
            return "no-build" if code != 0 else "error"
        if summary and summary.group(2) == "0" and summary.group(1) != "0" and code == 0:
            return "survived"
        if code != 0 or (summary and summary.group(2) != "0"):
            return "killed"
        return "error"

    _, name, _, seed = test
    head = rf"^TEST {re.escape(name)} seed {seed}"
    if not re.search(head + r" variant ", text, re.M):
        return "no-build" if code != 0 else "error"
    passed = re.search(head + r": PASS\b", text, re.M)
    failed = re.search(head + r": FAIL\b", text, re.M)
    if failed:
        return "killed"
    if passed:
        # A bound checker that fires ends a passing run with a non-zero exit
        return "survived" if code == 0 else "killed"
    return "error"


def run_test(commands, test, folder, timeout):
    log = os.path.join(folder, "test.log")
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as out:
        process = subprocess.Popen(shlex.split(commands.command(test)), cwd=folder, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    elapsed = time.monotonic() - start
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    status = "timeout" if code is None else verdict(test, code, text)
    return status, elapsed, log


# -----------------------------------------------------------------------------
# Table update
# -----------------------------------------------------------------------------
def record(table, statuses):
    with open(table, encoding="utf-8") as handle:
        lines = handle.readlines()
    header_seen = False
    for index, line in enumerate(lines):
        if line.startswith("#"):
            continue
        if not header_seen:
            header_seen = True
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in statuses:
            fields[-1] = statuses[fields[0]]
            lines[index] = "\t".join(fields) + "\n"
    with open(table, "w", encoding="utf-8") as handle:
        handle.writelines(lines)


def main():
    parser = argparse.ArgumentParser(description="Run mutant rows against their tests.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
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

    root = os.getcwd()
    if not os.path.exists(args.table):
        sys.exit(f"{args.table} does not exist")
    rows = read_table(args.table)
    waivers = read_waivers(args.waivers, {row["id"] for row in rows})

    # Selection
    if args.ids:
        ids = set(args.ids.split(","))
        unknown = ids - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"unknown ids: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in ids]
    units = set(u for u in args.units.split(",") if u)
    if args.enabled:
        units |= read_units(args.enabled)
        if not units:
            sys.exit(f"no unit is enabled in {args.enabled}")
    if units:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        sys.exit("no mutant row selected")

    tests = {row["id"]: parse_test(row["test"]) for row in rows}
    commands = Commands(root)
    commands.check(set(tests.values()))
    scratch = os.path.abspath(os.path.join(args.build, "run"))
    os.makedirs(scratch, exist_ok=True)

    # Lines that have gone from the RTL
    statuses = {}
    for row in rows:
        if not line_present(root, row):
            statuses[row["id"]] = "line-gone"
    live = [row for row in rows if row["id"] not in statuses]

    # Unmutated runs, so that a test failing on its own is not counted as a kill
    baseline = {}
    if not args.no_baseline and live:
        needed = sorted({tests[row["id"]] for row in live})

        def run_baseline(test):
            folder = os.path.join(scratch, "baseline-" + "-".join(test))
            make_copy(root, folder)
            return test, run_test(commands, test, folder, args.timeout)

        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for test, (status, elapsed, log) in pool.map(run_baseline, needed):
                baseline[test] = status
                if status != "survived":
                    outcome = "fails" if status == "killed" else status
                    print(f"baseline {' '.join(test[1:])}: {outcome} ({elapsed:.1f} s) {log}")
        for row in live:
            if baseline[tests[row["id"]]] != "survived":
                statuses[row["id"]] = "baseline-fail"
        live = [row for row in live if row["id"] not in statuses]

    # Mutant runs
    def run_row(row):
        folder = os.path.join(scratch, row["id"])
        make_copy(root, folder)
        if not apply(folder, row):
            return row, "line-gone", 0.0, ""
        status, elapsed, log = run_test(commands, tests[row["id"]], folder, args.timeout)
        return row, status, elapsed, log

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, elapsed, log in pool.map(run_row, live):
            statuses[row["id"]] = status
            print(f"{row['id']} {status:9} {row['test']:28} ({elapsed:.1f} s) "
                  f"{log if status not in ('killed',) else ''}".rstrip())
            sys.stdout.flush()

    # Summary
    results = os.path.join(args.build, "results.tsv")
    with open(results, "w", encoding="utf-8") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            row = dict(row, status=statuses[row["id"]])
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    if args.record:
        record(args.table, statuses)

    print()
    print(f"{'id':5} {'unit':12} {'class':8} {'operator':20} {'status':14} test")
    for row in rows:
        status = statuses[row["id"]]
        if status == "survived" and row["id"] in waivers:
            status += f" ({waivers[row['id']][0]})"
        print(f"{row['id']:5} {row['unit']:12} {row['class']:8} {row['operator']:20} "
              f"{status:14} {row['test']}")

    counts = {}
    for status in statuses.values():
        counts[status] = counts.get(status, 0) + 1
    survivors = [i for i, s in statuses.items() if s == "survived" and i not in waivers]
    judged = counts.get("killed", 0) + counts.get("survived", 0)
    print()
    print(", ".join(f"{n} {s}" for s, n in sorted(counts.items())) +
          f"; {counts.get('killed', 0)} of {judged} judged rows killed")
    for status in LEAVING:
        gone = sorted(i for i, s in statuses.items() if s == status)
        if gone:
            print(f"{status} (leave the table): {' '.join(gone)}")
    unjudged = sorted(i for i, s in statuses.items() if s in NO_VERDICT)
    if unjudged:
        print(f"no verdict: {' '.join(unjudged)}")
    if survivors:
        print(f"survivors without a waiver: {' '.join(sorted(survivors))}")
    print(f"results in {results}")
    return 1 if survivors or unjudged else 0


if __name__ == "__main__":
    sys.exit(main())
