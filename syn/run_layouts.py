#!/usr/bin/env python3
# =============================================================================
# run_layouts.py
# Several unit layouts, a few at a time
# =============================================================================
"""Run the single-layout make target for each BLOCK:UNIT:NETLIST.

The layouts start largest netlist first, JOBS at a time, each with its own log
in LOGS. A line is printed as each one ends. The run fails if any layout
fails or a netlist is missing.
"""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def block_arguments(block):
    if block == "lsu":
        return ["BLOCK=lsu"]
    return ["BLOCK=ws", f"VARIANT={block}"]


def run_layout(make, target, logs, block, unit):
    log = os.path.join(logs, f"{block}-{unit}.log")
    command = [make, "--no-print-directory", target, *block_arguments(block), f"UNIT={unit}"]
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        status = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
    return status, (time.monotonic() - start) / 60.0, log


def tail(path, count):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()[-count:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--make", default="make")
    parser.add_argument("--target", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--logs", required=True)
    parser.add_argument("layouts", nargs="+", help="BLOCK:UNIT:NETLIST")
    args = parser.parse_args()

    # Largest first, so that the longest layouts do not start last
    queue = []
    for layout in args.layouts:
        fields = layout.split(":")
        if len(fields) != 3:
            sys.exit(f"expected BLOCK:UNIT:NETLIST, got {layout}")
        block, unit, netlist = fields
        if not os.path.isfile(netlist):
            print(f"FAIL  {block} {unit}: missing netlist {netlist}")
            return 1
        queue.append((os.path.getsize(netlist), block, unit))
    queue.sort(key=lambda item: -item[0])

    os.makedirs(args.logs, exist_ok=True)
    print(f"{len(queue)} layouts, {args.jobs} at a time, logs in {args.logs}", flush=True)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = {pool.submit(run_layout, args.make, args.target, args.logs, block, unit): (block, unit)
                for _, block, unit in queue}
        for run in concurrent.futures.as_completed(runs):
            block, unit = runs[run]
            status, minutes, log = run.result()
            if status == 0:
                print(f"done  {block} {unit} in {minutes:.1f} min", flush=True)
                continue
            failed.append(f"{block}:{unit}")
            print(f"FAIL  {block} {unit} after {minutes:.1f} min, exit {status}, log {log}", flush=True)
            for line in tail(log, 8):
                print(f"      {line}", flush=True)

    if failed:
        print(f"layouts failed: {' '.join(sorted(failed))}")
        return 1
    print(f"all {len(queue)} layouts ended without an error")
    return 0


if __name__ == "__main__":
    sys.exit(main())
