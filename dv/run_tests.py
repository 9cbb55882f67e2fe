#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Runs the top-level test list and summarizes
# =============================================================================
"""Run every test of the list on the simulator named by the make include.

Each line of the list is: test, variants (a,b), seeds (1,2,3) and optional
flags (random_state). A test passes only when the simulator exits 0 and the
log holds the testbench's PASS line for that test and seed. Tests named in the
known-issues list are run and reported, but their failure does not fail the run.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

VARIANT_INDEX = {"a": "0", "b": "1"}


def read_list(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected 'test variants seeds [flags]'")
            test, variants, seeds = fields[:3]
            flags = fields[3:]
            for variant in variants.lower().split(","):
                if variant not in VARIANT_INDEX:
                    sys.exit(f"{path}:{number}: unknown variant '{variant}'")
                for seed in seeds.split(","):
                    if not seed.isdigit():
                        sys.exit(f"{path}:{number}: bad seed '{seed}'")
                    entries.append((test, variant, seed, flags))
    return entries


def read_unit_list(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected 'unit variant seeds [parameters]'")
            name, variant, seeds = fields[:3]
            for seed in seeds.split(","):
                if not seed.isdigit():
                    sys.exit(f"{path}:{number}: bad seed '{seed}'")
                entries.append(("unit:" + name, variant.lower(), seed, fields[3:]))
    return entries


def unit_bench(name):
    folder = os.path.join("dv/unit", name)
    lists = sorted(f for f in os.listdir(folder) if f.endswith(".f"))
    benches = sorted(f for f in os.listdir(folder) if f.startswith("tb_") and f.endswith(".sv"))
    if len(lists) != 1 or len(benches) != 1:
        sys.exit(f"{folder}: expected one file list and one testbench")
    return os.path.join(folder, lists[0]), benches[0][:-3]


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: expected 'test variant seed reason'")
            known[(fields[0], fields[1], fields[2])] = fields[3]
    return known


def run_one(entry, template, random_init, unit_template, build, timeout):
    test, variant, seed, flags = entry
    log = os.path.join(build, f"{test.replace(':', '_')}_{variant}_{seed}.log")
    if test.startswith("unit:"):
        files, top = unit_bench(test[5:])
        command = (unit_template.replace("{files}", files).replace("{top}", top)
                   .replace("{seed}", seed).replace("{params}", " ".join(flags)))
    else:
        command = template
        if "random_state" in flags:
            command += " " + random_init
        command = (command.replace("{variant_index}", VARIANT_INDEX[variant])
                   .replace("{variant}", variant)
                   .replace("{test}", test)
                   .replace("{seed}", seed)
                   .replace("{plusargs}", ""))
    start = time.monotonic()
    try:
        with open(log, "w", encoding="utf-8") as out:
            result = subprocess.run(shlex.split(command), stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout,
                                    check=False)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    elapsed = time.monotonic() - start
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if test.startswith("unit:"):
        summary = re.search(r"^(\d+) passed, (\d+) failed", text, re.M)
        passed_line = summary if summary and summary.group(1) != "0" \
            and summary.group(2) == "0" else None
    else:
        passed_line = re.search(rf"^TEST {re.escape(test)} seed {seed}: PASS\b", text, re.M)
    perf = re.findall(r"^PERF .*$", text, re.M)
    ok = code == 0 and passed_line is not None
    return entry, ok, code, elapsed, log, perf


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tb/tests.txt")
    parser.add_argument("--units", default="dv/unit/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--variant", default="", help="run one variant only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    template = os.environ.get("MWS_SIM_CMD")
    random_init = os.environ.get("MWS_SIM_RANDOM_INIT", "")
    if not template:
        sys.exit("MWS_SIM_CMD is not set: run the tests through make")

    unit_template = os.environ.get("MWS_UNIT_SIM_CMD")
    if not unit_template:
        sys.exit("MWS_UNIT_SIM_CMD is not set: run the tests through make")
    entries = read_unit_list(args.units) + read_list(args.list)
    if args.only:
        entries = [e for e in entries if re.search(args.only, e[0])]
    if args.variant:
        entries = [e for e in entries if e[1] == args.variant]
    if not entries:
        sys.exit("no test selected")
    known = read_known(args.known)
    os.makedirs(args.build, exist_ok=True)

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, e, template, random_init, unit_template,
                               args.build, args.timeout)
                   for e in entries]
        for future in concurrent.futures.as_completed(futures):
            (test, variant, seed, _), ok, code, elapsed, log, perf = future.result()
            key = (test, variant, seed)
            is_known = key in known or (test, variant, "*") in known
            if ok:
                passed += 1
                status = "PASS"
            elif is_known:
                known_failed += 1
                status = "KNOWN"
            else:
                failed += 1
                status = "FAIL"
            print(f"{status:5} {test} variant {variant} seed {seed} "
                  f"({elapsed:.1f} s, exit {code}) {log if status != 'PASS' else ''}".rstrip())
            for line in perf:
                print(f"      {line}")
            sys.stdout.flush()

    print(f"known issues: {known_failed} failed as listed")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
