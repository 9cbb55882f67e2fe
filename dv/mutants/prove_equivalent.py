#!/usr/bin/env python3
# =============================================================================
# prove_equivalent.py
# Equivalence proofs for surviving mutants
# =============================================================================

import argparse
import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import BLOCKS  # noqa: E402
from run import apply, read_table  # noqa: E402
from testbench import read_rows, run  # noqa: E402


# Extra eqy sections of a mutant ([match *], [partition *], or a [strategy sby]
# that replaces the default one) are kept in proofs/<id>.eqy beside this script,
# and in proofs/lsu_<id>.eqy for a row of the LSU table.
def prove(row, proof, extra, work, depth, timeout, jobs):
    """Gold builds the files as they are, gate with the mutant's line changed."""
    top, params, files = proof
    if row["file"] not in files:
        sys.exit(f"{row['id']}: {row['file']} is not among the proof's files")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    sides = {"gold": [], "gate": []}
    for index, name in enumerate(files):
        for side, copies in sides.items():
            copies.append(f"{side}_{index:02d}_{os.path.basename(name)}")
            shutil.copy(name, os.path.join(work, copies[-1]))
        if name == row["file"] and not apply(row, name, os.path.join(work, sides["gate"][-1])):
            sys.exit(f"{row['id']}: the old text is gone from {row['file']}")

    # The wrapper's outputs are compared, not the unit's, so the unit is
    # flattened into it. Purging drops the names of plain copies (bus signals
    # driven straight from a port), which would each become a partition.
    overrides = "".join(f" -G {param}" for param in params)
    with open(os.path.join(work, "proof.eqy"), "w", encoding="utf-8") as handle:
        for side, sources in sides.items():
            handle.write(f"[{side}]\nread_slang {' '.join(sources)} --top {top}{overrides}"
                         f" --unroll-limit 1000000\nprep -flatten -top {top}\nopt_clean -purge\n\n")
        if extra:
            handle.write(extra.rstrip() + "\n\n")
        if "[strategy sby]" not in extra:
            handle.write(f"[strategy sby]\nuse sby\ndepth {depth}\nengine smtbmc yices\n")
    code, elapsed, text = run(["eqy", "-j", str(jobs), "-f", "proof.eqy"],
                              os.path.join(work, "eqy.log"), timeout, cwd=work)
    if code is None:
        return False, elapsed, "time-out"
    return (code == 0 and "Successfully proved designs equivalent" in text, elapsed,
            text.strip().splitlines()[-1] if text.strip() else "no output")


def main():
    parser = argparse.ArgumentParser(
        description="Prove surviving mutants equivalent with eqy. The block gives the default "
        "table and proof list: dv/mutants/mutants.tsv and equivalence.txt for ws, "
        "dv/mutants/lsu_mutants.tsv and lsu_equivalence.txt for lsu.")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ws",
                        help="ws (Malvasia-WS) or lsu (Malvasia-LSU)")
    parser.add_argument("--table", help="default: the table of the block")
    parser.add_argument("--proofs", help="default: the proof list of the block")
    parser.add_argument("--extra", default="dv/mutants/proofs")
    parser.add_argument("--build", default="build/equivalence")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    if shutil.which("eqy") is None:
        sys.exit("missing eqy")
    block = BLOCKS[args.block]
    args.table = args.table or block.table
    args.proofs = args.proofs or block.proofs
    prefix = block.proof_prefix
    args.ids = [mutant for field in args.ids for mutant in field.split(",") if mutant]
    table = {row["id"]: row for row in read_table(args.table)}
    proofs = {}
    for number, (mutant, top, *rest) in read_rows(
            args.proofs, 3, "id module [NAME=VALUE...] files..."):
        files = [field for field in rest if "=" not in field]
        if not files:
            sys.exit(f"{args.proofs}:{number}: expected 'id module [NAME=VALUE...] files...'")
        proofs.setdefault(mutant, []).append((top, [f for f in rest if "=" in f], files))

    # An id with several configurations passes only when every one is proved
    failed = 0
    for mutant in args.ids or sorted(proofs):
        if mutant not in proofs or mutant not in table:
            sys.exit(f"{mutant}: no proof line or no table row")
        extra_path = os.path.join(args.extra, f"{prefix}{mutant}.eqy")
        extra = open(extra_path, encoding="utf-8").read() if os.path.exists(extra_path) else ""
        proved = True
        for index, proof in enumerate(proofs[mutant]):
            name = prefix + (mutant if len(proofs[mutant]) == 1 else f"{mutant}_{index + 1}")
            result, elapsed, last = prove(table[mutant], proof, extra,
                                 os.path.abspath(os.path.join(args.build, name)),
                                 args.depth, args.timeout, args.jobs)
            setting = "".join(" " + param for param in proof[1])
            print(f"{name} {'proved' if result else 'NOT PROVED'} at {proof[0]}{setting} "
                  f"in {elapsed:.0f} s: {last}", flush=True)
            proved = proved and result
        failed += not proved
    print(f"{len(args.ids or proofs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
