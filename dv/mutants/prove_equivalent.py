#!/usr/bin/env python3
# =============================================================================
# prove_equivalent.py
# Equivalence proofs for surviving mutants
# =============================================================================
"""Prove a surviving mutant equivalent to the design with eqy.

Each line of the proof list names a mutant id, the module whose outputs must
match and the source files that build it. The mutant's line is changed in a
scratch copy, as the mutant runner does, and eqy compares the original build
(gold) with the mutated one (gate). Only a proof that eqy reports as passed
counts; a time-out or any other end is a failure.
"""

import argparse
import csv
import os
import shutil
import subprocess
import sys


def read_table(path):
    with open(path, encoding="utf-8") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return {row["id"]: row for row in csv.DictReader(lines, delimiter="\t")}


def read_proofs(path):
    proofs = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected 'id module files...'")
            proofs[fields[0]] = (fields[1], fields[2:])
    return proofs


def mutate(row, source, target):
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"].strip()]
    if not hits:
        sys.exit(f"{row['id']}: the old text is gone from {row['file']}")
    index = min(hits, key=lambda i: abs(i - (int(row["line"]) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def prove(row, top, files, work, depth, timeout):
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
    config = os.path.join(work, "proof.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write("[gold]\n")
        handle.write(f"read_slang {' '.join(gold)} --top {top} --unroll-limit 1000000\n")
        handle.write(f"prep -top {top}\n\n")
        handle.write("[gate]\n")
        handle.write(f"read_slang {' '.join(gate)} --top {top} --unroll-limit 1000000\n")
        handle.write(f"prep -top {top}\n\n")
        handle.write("[strategy sby]\nuse sby\n")
        handle.write(f"depth {depth}\nengine smtbmc yices\n")
    try:
        result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, timeout=timeout,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, check=False)
    except subprocess.TimeoutExpired:
        return False, "time-out"
    text = result.stdout
    passed = result.returncode == 0 and "Successfully proved designs equivalent" in text
    return passed, text.strip().splitlines()[-1] if text.strip() else "no output"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--proofs", default="dv/mutants/equivalence.txt")
    parser.add_argument("--build", default="build/equivalence")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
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
        top, files = proofs[mutant]
        passed, last = prove(table[mutant], top, files,
                             os.path.abspath(os.path.join(args.build, mutant)),
                             args.depth, args.timeout)
        print(f"{mutant} {'proved' if passed else 'NOT PROVED'} at {top}: {last}")
        failed += 0 if passed else 1
    print(f"{len(ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
