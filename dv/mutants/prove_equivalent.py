#!/usr/bin/env python3
# =============================================================================
# prove_equivalent.py
# Equivalence proofs for surviving mutants
# =============================================================================
"""Prove a surviving mutant equivalent to the design with eqy.

Each line of the proof list names a mutant id, the module whose outputs must
match, any parameter overrides of that module (NAME=VALUE) and the source files
that build it. An id may have several lines, one for each configuration, and
every one must pass. The mutant's line is changed in a scratch copy, as the
mutant runner does, and eqy compares the flattened original build (gold) with
the mutated one (gate). Only a proof that eqy reports as passed counts; a
time-out or any other end is a failure.

A proof at a wrapper that masks a don't-care output needs the masked net
inside the unit left unmatched, because it differs between gold and gate, and
may need the mask and its qualifier kept in one partition. Such eqy sections
([match *], [partition *]) are kept in proofs/<id>.eqy beside this script and
are added to the generated configuration as they are. A [strategy sby] section
there replaces the default one, for example to lower the depth of a proof
whose partitions are large.
"""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_table as read_rows  # noqa: E402
from run import find_line  # noqa: E402


def read_table(path):
    return {row["id"]: row for row in read_rows(path)}


def read_proofs(path):
    proofs = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            params = [field for field in fields[2:] if "=" in field]
            files = [field for field in fields[2:] if "=" not in field]
            if len(fields) < 3 or not files:
                sys.exit(f"{path}:{number}: expected 'id module [NAME=VALUE...] files...'")
            proofs.setdefault(fields[0], []).append((fields[1], params, files))
    return proofs


def read_extra(path):
    if not os.path.exists(path):
        return ""
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def mutate(row, source, target):
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        sys.exit(f"{row['id']}: the old text is gone from {row['file']}")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def prove(row, proof, extra, work, depth, timeout, jobs):
    top, params, files = proof
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold, gate = [], []
    for index, name in enumerate(files):
        base = f"{index:02d}_{os.path.basename(name)}"
        shutil.copy(name, os.path.join(work, "gold_" + base))
        gold.append("gold_" + base)
        if name == row["file"]:
            mutate(row, name, os.path.join(work, "gate_" + base))
        else:
            shutil.copy(name, os.path.join(work, "gate_" + base))
        gate.append("gate_" + base)
    if row["file"] not in files:
        sys.exit(f"{row['id']}: {row['file']} is not among the proof's files")
    overrides = "".join(f" -G {param}" for param in params)
    config = os.path.join(work, "proof.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        # The wrapper's outputs are compared, not the unit's, so the unit is
        # flattened into it. Purging drops the names of plain copies (bus
        # signals driven straight from a port), which would each become a
        # partition of their own.
        for side, sources in (("gold", gold), ("gate", gate)):
            handle.write(f"[{side}]\n")
            handle.write(f"read_slang {' '.join(sources)} --top {top}{overrides}"
                         " --unroll-limit 1000000\n")
            handle.write(f"prep -flatten -top {top}\nopt_clean -purge\n\n")
        if extra:
            handle.write(extra.rstrip() + "\n\n")
        if "[strategy sby]" not in extra:
            handle.write("[strategy sby]\nuse sby\n")
            handle.write(f"depth {depth}\nengine smtbmc yices\n")
    # eqy runs its partitions through make and sby, so a time-out must end the
    # whole process group, or those runs go on in the background.
    process = subprocess.Popen(["eqy", "-j", str(jobs), "-f", "proof.eqy"], cwd=work,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        text, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return False, "time-out"
    passed = process.returncode == 0 and "Successfully proved designs equivalent" in text
    return passed, text.strip().splitlines()[-1] if text.strip() else "no output"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--proofs", default="dv/mutants/equivalence.txt")
    parser.add_argument("--extra", default="dv/mutants/proofs")
    parser.add_argument("--build", default="build/equivalence")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    if shutil.which("eqy") is None:
        sys.exit("missing eqy")
    table = read_table(args.table)
    proofs = read_proofs(args.proofs)
    ids = args.ids or sorted(proofs)
    failed = 0
    for mutant in ids:
        if mutant not in proofs or mutant not in table:
            sys.exit(f"{mutant}: no proof line or no table row")
        extra = read_extra(os.path.join(args.extra, f"{mutant}.eqy"))
        passed = True
        for index, proof in enumerate(proofs[mutant]):
            name = mutant if len(proofs[mutant]) == 1 else f"{mutant}_{index + 1}"
            start = time.monotonic()
            result, last = prove(table[mutant], proof, extra,
                                 os.path.abspath(os.path.join(args.build, name)),
                                 args.depth, args.timeout, args.jobs)
            setting = " ".join(proof[1])
            print(f"{name} {'proved' if result else 'NOT PROVED'} at {proof[0]}"
                  f"{' ' + setting if setting else ''} in {time.monotonic() - start:.0f} s: {last}",
                  flush=True)
            passed = passed and result
        failed += 0 if passed else 1
    print(f"{len(ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
