#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Runs the unit and top-level test lists
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import sys

from testbench import outcome, read_known, read_list, simulate, templates


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tb/tests.txt")
    parser.add_argument("--lsu-list", default="dv/lsu/tb/tests.txt")
    parser.add_argument("--joint-list", default="dv/tb/joint_tests.txt")
    parser.add_argument("--block", choices=("ws", "lsu", "all"), default="all")
    parser.add_argument("--units", default="dv/unit/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--variant", default="", help="run one variant only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    entries = read_list(args.units, "unit:")
    if args.block != "lsu":
        entries += read_list(args.list)
        entries += [(test, variant, seed, flags + ["joint"])
                    for test, variant, seed, flags in read_list(args.joint_list)]
    if args.block != "ws":
        entries += read_list(args.lsu_list, block="lsu")
    entries = [e for e in entries if re.search(args.only, e[0])
               and e[1] == (args.variant or e[1])
               and (args.block == "all" or (e[1] == "lsu") == (args.block == "lsu"))]
    if not entries:
        sys.exit("no test selected")
    commands = templates(entries)
    known = read_known(args.known)
    os.makedirs(args.build, exist_ok=True)

    # A listed run is excused only when its situation check is its sole failure
    def run_one(entry):
        test, variant, seed, _ = entry
        log = os.path.join(args.build, f"{test.replace(':', '_')}_{variant}_{seed}.log")
        code, elapsed, text = simulate(entry, commands, log, args.timeout)
        return entry, outcome(entry, code, text, known), code, elapsed, log, re.findall(
            r"^PERF .*$", text, re.M)

    counts = {"PASS": 0, "KNOWN": 0, "FAIL": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in concurrent.futures.as_completed([pool.submit(run_one, e)
                                                       for e in entries]):
            (test, variant, seed, _), status, code, elapsed, log, perf = future.result()
            counts[status] += 1
            print(f"{status:5} {test} variant {variant} seed {seed} ({elapsed:.1f} s, exit "
                  f"{'timeout' if code is None else code}) "
                  f"{log if status != 'PASS' else ''}".rstrip())
            for line in perf:
                print(f"      {line}")
            sys.stdout.flush()

    print(f"known issues: {counts['KNOWN']} failed as listed")
    print(f"{counts['PASS']} passed, {counts['FAIL'] + counts['KNOWN']} failed")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
