# =============================================================================
# testbench.py
# Test lists, unit testbenches and simulator runs
# =============================================================================

import collections
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

VARIANT_INDEX = {"a": "0", "b": "1", "lsu": "0"}


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------
# A list whose last field is free text (split > 0) keeps a '#' inside that
# text, so only whole-line comments are dropped from it.
def read_rows(path, least, usage, split=-1):
    if not os.path.exists(path):
        sys.exit(f"{path} is missing")
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip() if split > 0 else raw.split("#", 1)[0].strip()
            if line and not line.startswith("#"):
                fields = line.split(None, split)
                if len(fields) < least:
                    sys.exit(f"{path}:{number}: expected '{usage}'")
                yield number, fields


def read_list(path, prefix="", block=None):
    """(test, variant, seed, flags) for each run of a top-level or unit list.

    A list of a block without variants (block="lsu") has no variants column,
    and each run takes the block's name as its variant."""
    entries = []
    rows = (((number, [fields[0], block] + fields[1:]) for number, fields in read_rows(
        path, 2, "test seeds [flags]")) if block else read_rows(
        path, 3, "test variants seeds [flags]"))
    for number, (name, variants, seeds, *flags) in rows:
        for variant in variants.lower().split(","):
            if variant not in VARIANT_INDEX:
                sys.exit(f"{path}:{number}: unknown variant '{variant}'")
            for seed in seeds.split(","):
                if not seed.isdigit():
                    sys.exit(f"{path}:{number}: bad seed '{seed}'")
                entries.append((prefix + name, variant, seed, flags))
    return entries


def read_known(path):
    """(test, variant, seed) of each run on the known-issues list."""
    known = set()
    if not os.path.exists(path):
        return known
    for number, (test, variant, seeds, _) in read_rows(
            path, 4, "test variant seeds reason", 3):
        for seed in seeds.split(","):
            if not seed.isdigit():
                sys.exit(f"{path}:{number}: bad seed '{seed}'")
            known.add((test, variant, seed))
    return known


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def unit_bench(name, root="."):
    """File list and top of a unit testbench, relative to root."""
    folder = os.path.join(root, "dv/unit", name)
    lists = sorted(glob.glob(os.path.join(folder, "*.f")))
    benches = sorted(glob.glob(os.path.join(folder, "tb_*.sv")))
    if len(lists) != 1 or len(benches) != 1:
        sys.exit(f"unit testbench {name} needs one file list and one tb_*.sv")
    return os.path.relpath(lists[0], root), os.path.basename(benches[0])[:-3]


def plusargs(flags):
    """The options of a test list entry that go to the simulator as they are."""
    return [flag for flag in flags if flag.startswith("+")]


def templates(entries):
    """Simulator command templates of the make include, for these runs."""
    names = {"MWS_UNIT_SIM_CMD" if e[0].startswith("unit:") else
             "MWS_LSU_SIM_CMD" if e[1] == "lsu" else
             "MWS_JOINT_SIM_CMD" if "joint" in e[3] else "MWS_SIM_CMD" for e in entries}
    for name in sorted(names):
        if not os.environ.get(name):
            sys.exit(f"{name} is not set: run this through make")
    return {name: os.environ.get(name, "") for name in
            ("MWS_SIM_CMD", "MWS_UNIT_SIM_CMD", "MWS_SIM_RANDOM_INIT", "MWS_LSU_SIM_CMD",
             "MWS_LSU_SIM_RANDOM_INIT", "MWS_JOINT_SIM_CMD")}


def command(entry, commands, root="."):
    test, variant, seed, flags = entry
    if test.startswith("unit:"):
        files, top = unit_bench(test[5:], root)
        text = commands["MWS_UNIT_SIM_CMD"].replace("{files}", files).replace("{top}", top)
        return text.replace("{seed}", seed).replace("{params}", " ".join(flags))
    lsu = variant == "lsu"
    text = commands["MWS_LSU_SIM_CMD" if lsu else
                    "MWS_JOINT_SIM_CMD" if "joint" in flags else "MWS_SIM_CMD"]
    if "random_state" in flags:
        text += " " + commands["MWS_LSU_SIM_RANDOM_INIT" if lsu else "MWS_SIM_RANDOM_INIT"]
    return (text.replace("{variant_index}", VARIANT_INDEX[variant])
            .replace("{variant}", variant).replace("{test}", test)
            .replace("{seed}", seed).replace("{plusargs}", " ".join(plusargs(flags))))


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A time-out ends every process of the run's session, not only its group,
# because make and the proof tools under eqy start process groups of their own.
def end_session(session):
    for entry in filter(str.isdigit, os.listdir("/proc")):
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                if int(handle.read().rsplit(")", 1)[1].split()[3]) == session:
                    os.kill(int(entry), signal.SIGKILL)
        except (OSError, ValueError, IndexError):
            pass


# A run that floods its output (a mutant whose checkers fire in every cycle can
# write gigabytes before the cycle watchdog ends it) keeps only the head and the
# tail of the output, where the result lines are.
LOG_HEAD_BYTES = 16 << 20
LOG_TAIL_BYTES = 4 << 20


def capture(stream, out):
    """Copy a process's output to the log, cut in the middle past the limit."""
    kept = 0
    tail = collections.deque()
    tail_bytes = 0
    cut = 0
    for chunk in iter(lambda: stream.read(1 << 16), b""):
        if kept < LOG_HEAD_BYTES:
            head = chunk[:LOG_HEAD_BYTES - kept]
            out.write(head)
            kept += len(head)
            chunk = chunk[len(head):]
        if chunk:
            tail.append(chunk)
            tail_bytes += len(chunk)
            while tail_bytes - len(tail[0]) >= LOG_TAIL_BYTES:
                tail_bytes -= len(tail[0])
                cut += len(tail.popleft())
    if cut:
        out.write(f"\n[{cut} bytes of output left out]\n".encode())
    out.write(b"".join(tail))


def run(arguments, log, timeout, cwd=None):
    """Exit code (None on a time-out), seconds taken and the log text."""
    start = time.monotonic()
    with open(log, "wb") as out:
        process = subprocess.Popen(arguments, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        reader = threading.Thread(target=capture, args=(process.stdout, out))
        reader.start()
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            end_session(process.pid)
            process.wait()
            code = None
        reader.join()
        process.stdout.close()
    with open(log, encoding="utf-8", errors="replace") as handle:
        return code, time.monotonic() - start, handle.read()


def simulate(entry, commands, log, timeout, root="."):
    return run(shlex.split(command(entry, commands, root)), log, timeout, cwd=root)


def unit_summary(text):
    """Passed and failed counts of a unit testbench, or None without its summary."""
    found = re.search(r"^(\d+) passed, (\d+) failed", text, re.M)
    return (int(found.group(1)), int(found.group(2))) if found else None


def top_results(test, seed, text):
    """PASS and FAIL lines of a top-level test run."""
    return set(re.findall(rf"^TEST {re.escape(test)} seed {seed}: (PASS|FAIL)\b", text, re.M))


def passed(entry, code, text):
    if code != 0:
        return False
    if entry[0].startswith("unit:"):
        summary = unit_summary(text)
        return summary is not None and summary[0] > 0 and summary[1] == 0
    return "PASS" in top_results(entry[0], entry[2], text)


# The testbench gives this result only when every other check count is zero,
# and a bound assertion that fired still makes the exit status non-zero.
def scenario_only(entry, code, text):
    """True when a top-level run failed its own scenario check and nothing else."""
    test, _, seed, _ = entry
    line = rf"^TEST {re.escape(test)} seed {seed}: FAIL \(scenario check only\b"
    return code == 0 and re.search(line, text, re.M) is not None


def outcome(entry, code, text, known):
    """PASS, KNOWN (a listed run that failed its scenario check alone) or FAIL."""
    if passed(entry, code, text):
        return "PASS"
    if tuple(entry[:3]) in known and scenario_only(entry, code, text):
        return "KNOWN"
    return "FAIL"
