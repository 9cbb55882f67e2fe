#!/usr/bin/env python3
# =============================================================================
# coverage_run.py
# Verilator coverage builds and test runs
# =============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import VARIANT_INDEX, read_known, read_list  # noqa: E402

MODEL_SOURCES = [
    "dv/model/mws_model.c",
    "dv/model/mws_asm.c",
    "dv/model/mws_gen.c",
    "dv/model/mws_dpi.c",
]

# Lint findings are left to the lint target, so warnings do not stop the build.
# The unique initial values only take effect with +verilator+rand+reset+2 at run
# time, which the random start state tests ask for.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "-Wall", "-Wno-fatal",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
    "--top-module", "tb",
]

SOURCES = [
    "-f", "rtl/mws_macro_model.f",
    "-f", "rtl/mws_rtl.f",
    "rtl/top/mws_top_a.sv",
    "rtl/top/mws_top_b.sv",
    "-f", "rtl/mws_checkers.f",
    "-f", "dv/tb/tb.f",
    "rtl/lint.vlt",
    "dv/tb/tb.vlt",
]


def digest(path):
    with open(path, "rb") as handle:
        return hashlib.sha256(handle.read()).hexdigest()


def record_sources(root, build_dir):
    """Keep a digest of every RTL file, so the report can refuse stale data."""
    with open(os.path.join(build_dir, "sources.txt"), "w", encoding="utf-8") as out:
        for folder, _, names in sorted(os.walk(os.path.join(root, "rtl"))):
            for name in sorted(names):
                path = os.path.join(folder, name)
                out.write(f"{digest(path)} {os.path.relpath(path, root)}\n")


def build_command(root, variant, folder, jobs, model):
    return (["verilator"] + VERILATOR_FLAGS +
            [f"-GVARIANT={VARIANT_INDEX[variant]}"] + SOURCES + model +
            ["-CFLAGS", f"-O1 -I{os.path.join(root, 'dv', 'model')}",
             "--Mdir", folder, "-o", "sim", "-j", str(jobs)])


def build(root, variant, build_dir, jobs, model):
    folder = os.path.join(build_dir, f"obj_{variant}")
    log = os.path.join(build_dir, f"build_{variant}.log")
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as out:
        result = subprocess.run(build_command(root, variant, folder, jobs, model), cwd=root,
                                stdout=out, stderr=subprocess.STDOUT, check=False)
    binary = os.path.join(folder, "sim")
    ok = result.returncode == 0 and os.access(binary, os.X_OK)
    return variant, ok, binary, log, time.monotonic() - start


def run(root, entry, binary, runs_dir, timeout):
    test, variant, seed, flags = entry
    stem = f"{test}_{variant}_{seed}"
    log = os.path.join(runs_dir, stem + ".log")
    data = os.path.join(runs_dir, stem + ".dat")
    if os.path.exists(data):
        os.remove(data)

    command = [binary, f"+test={test}", f"+seed={seed}", "+cases=dv/tests/cases",
               f"+verilator+coverage+file+{data}"]
    if "random_state" in flags:
        command += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]

    start = time.monotonic()
    try:
        with open(log, "w", encoding="utf-8") as out:
            code = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    elapsed = time.monotonic() - start

    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    passed = re.search(rf"^TEST {re.escape(test)} seed {seed}: PASS\b", text, re.M)
    message = ""
    if code != 0 or not passed:
        found = re.findall(r"^.*(?:%Error|%Fatal|\bFAIL\b|ERROR:|Assertion failed).*$", text, re.M)
        message = found[0].strip() if found else f"exit {code}, no PASS line"
    return entry, code == 0 and passed is not None, elapsed, data, log, message


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--list", default="dv/tb/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--model", nargs="+", default=MODEL_SOURCES,
                        help="reference model C sources")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build_dir = os.path.abspath(args.build)
    runs_dir = os.path.join(build_dir, "runs")
    if shutil.which("verilator") is None:
        sys.exit("verilator is not on the path")

    entries = read_list(os.path.join(root, args.list))
    if args.only:
        entries = [e for e in entries if re.search(args.only, e[0])]
    if not entries:
        sys.exit("no test selected")
    known = read_known(os.path.join(root, args.known))
    variants = sorted({e[1] for e in entries})
    os.makedirs(runs_dir, exist_ok=True)
    start = time.monotonic()
    record_sources(root, build_dir)

    # Builds share the cores, then each variant's runs start as its build ends
    build_jobs = max(1, args.jobs // len(variants))
    results = []
    failed_builds = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(variants)) as builders, \
         concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        builds = [builders.submit(build, root, v, build_dir, build_jobs, args.model) for v in variants]
        pending = []
        for future in concurrent.futures.as_completed(builds):
            variant, ok, binary, log, elapsed = future.result()
            print(f"BUILD {variant} {'done' if ok else 'FAILED'} ({elapsed:.0f} s) {log}")
            sys.stdout.flush()
            if not ok:
                failed_builds.append(variant)
                continue
            pending += [runners.submit(run, root, e, binary, runs_dir, args.timeout)
                        for e in entries if e[1] == variant]

        for future in concurrent.futures.as_completed(pending):
            entry, ok, elapsed, data, log, message = future.result()
            test, variant, seed, _ = entry
            if ok:
                status = "PASS"
            elif (test, variant, seed) in known or (test, variant, "*") in known:
                status = "KNOWN"
            else:
                status = "FAIL"
            results.append((entry, status, data))
            if status != "PASS":
                print(f"{status:5} {test} variant {variant} seed {seed} ({elapsed:.1f} s) "
                      f"{message} {log}")
                sys.stdout.flush()

    # Run list for the report: one line a run, data file last
    with open(os.path.join(build_dir, "runs.txt"), "w", encoding="utf-8") as out:
        for (test, variant, seed, _), status, data in sorted(results):
            out.write(f"{status} {test} {variant} {seed} {os.path.relpath(data, build_dir)}\n")
    failed = sum(1 for r in results if r[1] == "FAIL")
    known_failed = sum(1 for r in results if r[1] == "KNOWN")

    passed = len(results) - failed - known_failed
    print(f"coverage runs took {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed + known_failed} failed")
    if failed_builds:
        print(f"build failed for variant {', '.join(failed_builds)}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
