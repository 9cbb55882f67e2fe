#!/usr/bin/env python3
# =============================================================================
# run_proofs.py
# Run the formal proofs and judge every task
# =============================================================================
"""Runs each task of the named proofs as its own sby call and fails unless
every task's status file reads PASS. A planted fault is applied to a scratch
copy of one source file, and its proof must then fail."""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Planted faults: proof, task, source file, text, replacement
PLANTED_DEPTH = 12
PLANTED = [
    # A response does not free its tag
    ("ldtag", "prove_a", "rtl/core/mws_load_tags.sv",
     "busy_q <= (busy_q & ~release_clear) | reserve_set;",
     "busy_q <= busy_q | reserve_set;"),
    # An LSU response is taken while all four LSU entries are full
    ("wb", "prove_a", "rtl/core/mws_writeback.sv",
     "assign lsu_rsp_ready       = rst_n && (|lsu_free);",
     "assign lsu_rsp_ready       = rst_n;"),
    # Each bank writes its youngest entry first
    ("wb", "arbiter", "rtl/core/mws_write_arbiter.sv",
     "if (eligible[j] && (bank[j] == bank[i]) && older_q[i][j]) begin",
     "if (eligible[j] && (bank[j] == bank[i]) && older_q[j][i]) begin"),
    # A pop of an empty queue moves the read pointer
    ("fq", "prove", "rtl/core/mws_fault_queue.sv",
     "assign pop              = fault.pop && (count != '0);",
     "assign pop              = fault.pop;"),
    # A load line passes a write of its line
    ("lsutrack", "prove", "rtl/lsu/core/mws_lsu_tracker.sv",
     "assign hazard       = line.rec.store ? |read_match : |write_match;",
     "assign hazard       = line.rec.store ? |read_match : 1'b0;"),
    # A repeated R is taken in the cycle after the real one
    ("lsutrack", "prove", "rtl/lsu/core/mws_lsu_axi.sv",
     "assign r_accept   = r_take && axi.read_issued[rid] && !(r_valid_q && (r_id_q == rid));",
     "assign r_accept   = r_take && axi.read_issued[rid];"),
    # A load completes before its shared part has ended
    ("lsuasm", "prove", "rtl/lsu/core/mws_lsu_assembly.sv",
     "                            && shared_step;",
     "                            ;"),
    # Lanes on the word of the lowest lane wait for a later pass
    ("lsusched", "prove", "rtl/lsu/core/mws_lsu_bank_sched.sv",
     "assign served[lane]       = pending[lane] && (lowest[lane] || joins_lowest[lane]);",
     "assign served[lane]       = pending[lane] && lowest[lane];"),
]


def tasks_of(sby_file):
    tasks = []
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
        elif section == "tasks" and line and not line.startswith("#"):
            tasks.append(line.split()[0])
    if not tasks:
        raise SystemExit(f"{sby_file}: no [tasks] section")
    return tasks


def options_of(sby_file, task):
    # Options that apply to one task, by its name or one of its tags
    names = {task}
    options = {}
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
        elif section == "tasks" and line.split() and line.split()[0] == task:
            names.update(line.split()[1:])
        elif section == "options" and line and not line.startswith("#"):
            scope, _, setting = line.rpartition(":")
            if scope and scope.strip() not in names:
                continue
            words = setting.split()
            if len(words) == 2:
                options[words[0]] = words[1]
    return options


def kind_of(sby_file, task):
    options = options_of(sby_file, task)
    if options.get("mode") == "bmc":
        return f"bounded, depth {options.get('depth', '20')}"
    return options.get("mode", "")


def run_task(sby_file, task, prefix):
    # One work folder per task, so that concurrent tasks share no status file
    workdir = Path(f"{prefix}_{task}")
    shutil.rmtree(ROOT / workdir, ignore_errors=True)
    start = time.monotonic()
    log = ROOT / f"{prefix}_{task}.log"
    with log.open("w") as out:
        code = subprocess.call(["sby", "-f", "-d", str(workdir), str(sby_file), task],
                               cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    elapsed = time.monotonic() - start
    status_file = ROOT / workdir / "status"
    status = "MISSING"
    if status_file.is_file():
        words = status_file.read_text().split()
        status = words[0] if words else "EMPTY"
    return task, code, status, elapsed, log


def planted_name(proof, task, source):
    return f"{proof}_{task}_{Path(source).stem}"


def plant(build, proof, task, source, text, replacement):
    scratch = build / "planted" / planted_name(proof, task, source)
    shutil.rmtree(scratch, ignore_errors=True)
    scratch.mkdir(parents=True)
    original = (ROOT / source).read_text()
    if original.count(text) != 1:
        raise SystemExit(f"{source}: planted text not found exactly once")
    copy = scratch / Path(source).name
    copy.write_text(original.replace(text, replacement))
    sby_text = (ROOT / "dv/formal" / proof / f"{proof}.sby").read_text()
    pattern = re.compile(r"^" + re.escape(source) + r"$", re.MULTILINE)
    if len(pattern.findall(sby_text)) != 1:
        raise SystemExit(f"{proof}.sby: {source} not listed once")
    sby_text = pattern.sub(str(copy.relative_to(ROOT)), sby_text)
    # Run an induction task as a deeper bounded check, so that the fault shows
    # as a counterexample trace rather than as a failed induction step
    depth = re.compile(r"^" + re.escape(task) + r": depth \d+$", re.MULTILINE)
    prove = re.compile(r"^" + re.escape(task) + r": mode prove$", re.MULTILINE)
    if depth.search(sby_text) and prove.search(sby_text):
        sby_text = depth.sub(f"{task}: depth {PLANTED_DEPTH}", sby_text)
        sby_text = re.sub(r"^" + re.escape(task) + r": mode prove$", f"{task}: mode bmc",
                          sby_text, flags=re.MULTILINE)
    sby_copy = scratch / f"{proof}.sby"
    sby_copy.write_text(sby_text)
    return sby_copy.relative_to(ROOT)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--planted", action="store_true",
                        help="run the planted faults instead, each must fail")
    parser.add_argument("proofs", nargs="*")
    args = parser.parse_args()

    build = Path(args.build)
    if not build.is_absolute():
        build = ROOT / build
    build.mkdir(parents=True, exist_ok=True)

    jobs = []
    if args.planted:
        for proof, task, source, text, replacement in PLANTED:
            if args.proofs and proof not in args.proofs:
                continue
            sby_file = plant(build, proof, task, source, text, replacement)
            prefix = (build / "planted" / planted_name(proof, task, source) / proof).relative_to(ROOT)
            jobs.append((proof, sby_file, task, prefix))
    else:
        for proof in args.proofs:
            sby_file = Path("dv/formal") / proof / f"{proof}.sby"
            if not (ROOT / sby_file).is_file():
                raise SystemExit(f"missing {sby_file}")
            prefix = (build / proof).relative_to(ROOT)
            for task in tasks_of(ROOT / sby_file):
                jobs.append((proof, sby_file, task, prefix))

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_task, sby_file, task, prefix): (proof, sby_file)
                   for proof, sby_file, task, prefix in jobs}
        results = []
        for future in concurrent.futures.as_completed(futures):
            task, code, status, elapsed, log = future.result()
            proof, sby_file = futures[future]
            kind = kind_of(ROOT / sby_file, task)
            results.append((proof, task, kind, code, status, elapsed, log))

    for proof, task, kind, code, status, elapsed, log in sorted(results):
        if args.planted:
            good = status == "FAIL" and code != 0
            verdict = "caught" if good else "MISSED"
        else:
            good = status == "PASS" and code == 0
            verdict = "ok" if good else "FAILED"
        failed += not good
        print(f"{proof:8s} {task:10s} {kind:18s} {status:8s} rc {code:<3d} {elapsed:7.1f} s  {verdict}"
              f"  ({log.relative_to(ROOT)})")

    total = len(results)
    if args.planted:
        print(f"planted faults: {total - failed} caught, {failed} missed")
    else:
        print(f"formal: {total - failed} passed, {failed} failed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
