#!/usr/bin/env python3
# =============================================================================
# coverage_run.py
# Verilator coverage builds and test runs
# =============================================================================

import argparse
import collections
import concurrent.futures
import hashlib
import os
import re
import shutil
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from testbench import VARIANT_INDEX, outcome, plusargs, read_known, read_list, run  # noqa

# Lint findings are left to the lint target, so warnings do not stop the build.
# The unique initial values only take effect with +verilator+rand+reset+2 at run
# time, which the random start state tests ask for. Loops are unrolled only up
# to 4 passes, because the pool checker's nested loops over the warps otherwise
# grow into one function that the C++ compiler takes most of an hour over. The
# code run once at start, which holds the coverage table of every generate
# block in one function, is compiled without optimization for the same reason.
COMMON = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
          "--unroll-count", "4",
          "--coverage-line", "--coverage-user", "--x-initial", "unique",
          "--timescale", "1ns/1ps"]
VERILATOR = COMMON + ["--top-module", "tb",
                      "-f", "rtl/mws_macro_model.f", "-f", "rtl/mws_rtl.f", "rtl/top/mws_top_a.sv",
                      "rtl/top/mws_top_b.sv", "-f", "rtl/mws_checkers.f", "-f", "dv/tb/tb.f",
                      "rtl/lint.vlt", "dv/tb/tb.vlt"]

# The LSU testbench calls every test from one initial block, which Verilator
# turns into one coroutine of some 20 MB of C++. It is compiled without
# optimization, because gcc needs over a quarter of an hour for it at -Os.
VERILATOR_LSU = COMMON + ["--top-module", "lsu_tb",
                          "-f", "rtl/mws_lsu_macro_model.f", "-f", "rtl/mws_lsu.f",
                          "-f", "rtl/mws_lsu_checkers.f", "-f", "dv/lsu/tb/tb.f",
                          "rtl/lint.vlt", "dv/coverage/lsu_tb.vlt"]
OPTIMIZE = {"ws": ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"],
            "lsu": ["OPT_FAST=-O0", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]}


def build(variant, folder, jobs, model):
    log = os.path.join(folder, f"build_{variant}.log")
    objects = os.path.join(folder, f"obj_{variant}")
    block = "lsu" if variant == "lsu" else "ws"
    command = VERILATOR_LSU if block == "lsu" else \
        VERILATOR + [f"-GVARIANT={VARIANT_INDEX[variant]}"]
    model_folder = os.path.join(ROOT, "dv", "lsu", "model") if block == "lsu" else \
        os.path.join(ROOT, "dv", "model")
    code, elapsed, _ = run(command + model[block] + ["-CFLAGS", f"-I{model_folder}"] +
                           [flag for option in OPTIMIZE[block] for flag in ("-MAKEFLAGS", option)] +
                           ["--Mdir", objects, "-o", "sim", "-j", str(jobs)],
                           log, None, cwd=ROOT)
    binary = os.path.join(objects, "sim")
    return variant, code == 0 and os.access(binary, os.X_OK), binary, log, elapsed


def simulate(entry, binary, folder, timeout, known):
    test, variant, seed, flags = entry
    stem = os.path.join(folder, f"{test}_{variant}_{seed}")
    if os.path.exists(stem + ".dat"):
        os.remove(stem + ".dat")
    command = [binary, f"+test={test}", f"+seed={seed}", f"+verilator+coverage+file+{stem}.dat"]
    if variant != "lsu":
        command.append("+cases=dv/tests/cases")
    command += plusargs(flags)
    if "random_state" in flags:
        command += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    code, elapsed, text = run(command, stem + ".log", timeout, cwd=ROOT)
    status = outcome(entry, code, text, known)
    found = re.findall(r"^.*(?:%Error|%Fatal|\bFAIL\b|ERROR:|Assertion failed).*$", text, re.M)
    message = "" if status == "PASS" else found[0].strip() if found else \
        f"exit {'timeout' if code is None else code}, no PASS line"
    return entry, status, elapsed, stem, message


# The LSU runs take the first seed of each test, as the full list would add
# some ten minutes to CI, and the random tests run longest. Line, branch and
# cover point figures are met on these seeds alone.
def lsu_runs(entries):
    first = {}
    for entry in entries:
        first.setdefault(entry[0], entry)
    return list(first.values())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--list", default="dv/tb/tests.txt")
    parser.add_argument("--lsu-list", default="dv/lsu/tb/tests.txt")
    parser.add_argument("--block", choices=("ws", "lsu", "all"), default="all")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--model", nargs="+", default=[], help="Malvasia-WS model C sources")
    parser.add_argument("--lsu-model", nargs="+", default=[], help="Malvasia-LSU model C sources")
    args = parser.parse_args()

    folder = os.path.abspath(args.build)
    if shutil.which("verilator") is None:
        sys.exit("verilator is not on the path")
    entries = []
    if args.block != "lsu":
        entries += read_list(os.path.join(ROOT, args.list))
    if args.block != "ws":
        entries += lsu_runs(read_list(os.path.join(ROOT, args.lsu_list), block="lsu"))
    entries = [e for e in entries if re.search(args.only, e[0])]
    if not entries:
        sys.exit("no test selected")
    model = {"ws": args.model, "lsu": args.lsu_model}
    for block in sorted({"lsu" if e[1] == "lsu" else "ws" for e in entries}):
        if not model[block]:
            sys.exit(f"no model sources given for block {block}")
    known = read_known(os.path.join(ROOT, args.known))
    os.makedirs(os.path.join(folder, "runs"), exist_ok=True)

    # A digest of every RTL file lets the report refuse data of other RTL
    with open(os.path.join(folder, "sources.txt"), "w", encoding="utf-8") as out:
        for base, _, names in sorted(os.walk(os.path.join(ROOT, "rtl"))):
            for name in sorted(names):
                with open(os.path.join(base, name), "rb") as handle:
                    out.write(f"{hashlib.sha256(handle.read()).hexdigest()} "
                              f"{os.path.relpath(os.path.join(base, name), ROOT)}\n")

    # Builds share the cores, then each variant's runs start as its build ends
    variants = sorted({e[1] for e in entries})
    results, failed_builds = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(variants)) as builders, \
         concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        pending = []
        for future in concurrent.futures.as_completed([builders.submit(
                build, v, folder, max(1, args.jobs // len(variants)), model)
                for v in variants]):
            variant, ok, binary, log, elapsed = future.result()
            print(f"BUILD {variant} {'done' if ok else 'FAILED'} ({elapsed:.0f} s) {log}",
                  flush=True)
            if not ok:
                failed_builds.append(variant)
            pending += [runners.submit(simulate, e, binary, os.path.join(folder, "runs"),
                                       args.timeout, known)
                        for e in entries if ok and e[1] == variant]
        for future in concurrent.futures.as_completed(pending):
            (test, variant, seed, flags), status, elapsed, stem, message = future.result()
            results.append(((test, variant, seed), status, stem))
            if status != "PASS":
                print(f"{status:5} {test} variant {variant} seed {seed} ({elapsed:.1f} s) "
                      f"{message} {stem}.log", flush=True)

    # Run list for the report: one line a run, data file last
    with open(os.path.join(folder, "runs.txt"), "w", encoding="utf-8") as out:
        for (test, variant, seed), status, stem in sorted(results):
            out.write(f"{status} {test} {variant} {seed} {os.path.relpath(stem, folder)}.dat\n")
    counts = collections.Counter(status for _, status, _ in results)
    print(f"{counts['PASS']} passed, {counts['FAIL'] + counts['KNOWN']} failed")
    if failed_builds:
        print(f"build failed for variant {', '.join(failed_builds)}")
    return 1 if counts["FAIL"] or failed_builds else 0


if __name__ == "__main__":
    sys.exit(main())
