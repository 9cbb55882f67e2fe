#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws RTL mutant lines into the mutant table
# =============================================================================

import argparse
import collections
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from testbench import read_list, unit_bench  # noqa: E402

COLUMNS = "id unit file line class operator old new test status".split()
OPERATORS = ("invert_condition and_to_or or_to_and eq_to_ne ne_to_eq relational_boundary "
             "increment_sign drop_increment swap_constant drop_or_term drop_and_term force_low "
             "off_by_one_index drop_invert bitwise_swap add_sub_swap").split()
WS_UNITS = {"front": "fetch decode ibuffer predicate", "scoreboard": "scoreboard",
            "pool": "pool pool_sched", "issue": "issue issue_sched", "opc": "opc opc_core",
            "rf": "rf rf_bank", "dispatch": "dispatch load_tags",
            "writeback": "writeback write_arbiter", "lifecycle": "lifecycle",
            "fault_queue": "fault_queue", "csr": "csr"}
LSU_UNITS = {"request": "request", "bank_sched": "bank_sched", "smem": "smem smem_bank",
             "coalescer": "coalescer", "tracker": "tracker", "axi": "axi",
             "assembly": "assembly", "csr": "csr"}


def test_rules(text):
    """Rules of each unit from lines of 'unit pattern=test ...', wrapped at column 13."""
    return {unit: [rule.split("=") for rule in rules.split()] for unit, rules in (
        line.split(None, 1) for line in text.replace("\n             ", "  ").strip().splitlines())}


# Test of a row outside the unit testbenches: the first pattern of its unit
# that matches the file and line. The tests of m015, m031 and m032 were
# chosen by hand after their draws.
WS_TESTS = test_rules(r"""
csr          issue_en|enable=issue_enable  .=apb_regs
fault_queue  full|ready|count=fault_queue_full  .=random_faults
dispatch     tag|load_tags=tags_exhausted  load|lsu=random_loads  .=random_dense
lifecycle    barrier|bar\b=barrier_store_order  exit|outstanding=exit_loads_outstanding
             fault|halt=random_faults  rst|reset=reset_mid  .=random_mix
front        error|err\b=fetch_error  illegal=illegal_opcode  predicate|guard|pred=cmp_guard
             .=random_dense
writeback    fwd|forward=forward_full_partial  chain|acc=accumulate_chain  load|ld=random_loads
             .=random_dense
rf           bank|group=bank_collision  .=random_mix
opc          .=bank_collision
scoreboard   .=dep_pair
pool         .=random_mix
issue        .=random_mix""")
SECOND_SCHED = re.compile(r"NUM_SCHED|SCHED|sched|\[1\]|second|half", re.I)

# An output gated by rst_n differs only in reset, which reset_mid enters with
# traffic in flight. The bank scheduler has its own unit testbench.
LSU_TESTS = test_rules(r"""
request      rst_n=reset_mid  busy=idle_output  taken|stall=apb_regs
             global_lanes|need_|_push=mixed_shared_global  window=window_change
             same_bank|same_word|\.bank|\.row=bank_conflict_16  same_line=one_line_all_lanes
             .=random_mix
bank_sched   .=bank_conflict_16
smem         rst_n=reset_mid  busy=idle_output  .=random_mix
coalescer    busy=idle_output  same_line|match|lowest|lower|pending|remaining=distinct_lines_16
             .=random_mix
tracker      rst_n=reset_mid  busy=idle_output  r_error|fill_error=read_error
             read_issued=stray_responses  table_stall=read_tables_full  read_match=write_after_read
             hazard|write_match=store_load_two_warps
             b_error|write_error|write_done|write_line|write_warp|write_pc=write_error
             full|free|alloc=read_tables_full  .=random_mix
axi          rst_n=reset_mid  busy=idle_output  stray|read_issued|axi_bid|aw_count=stray_responses
             rresp|r_error=read_error  bresp|b_error=write_error  line_read|line_write=apb_regs
             .=random_mix
assembly     rst_n=reset_mid  busy=idle_output  error=read_error  has_|zero=zero_mask
             shared_done|last_issued=mixed_complete_meet  pushed|reuse=tag_reuse
             .=random_mix
csr          write_err|log_|err_count|irq=write_error  stray|proto=stray_responses
             smem|base=window_change  clear|freeze|bump|count=apb_regs  rst_n=reset_mid
             .=apb_regs""")

# Sources, units and test rules of each block. A block with a variant of its
# own (variant) has a test list without variants. The draw labels of a block
# start with its label, so that its draws do not repeat those of another block
# from the same seed. Files under glue hold no unit. The waivers and the proof
# list serve run.py and prove_equivalent.py, and the proof prefix keeps the
# LSU's proof names apart from the Malvasia-WS ids that its table reuses.
Block = collections.namedtuple(
    "Block", "name table tests variant sources prefix glue units rules label header "
    "waivers proofs proof_prefix")
BLOCKS = {
    "ws": Block("ws", "dv/mutants/mutants.tsv", "dv/tb/tests.txt", None,
                ("rtl/core/*.sv", "rtl/ram/mws_rf*.sv"), "mws_", {"mws_core"}, WS_UNITS,
                WS_TESTS, "", "# Mutant rows drawn with shuf from dv/mutants/seed, {version}.\n",
                "dv/mutants/waivers.txt", "dv/mutants/equivalence.txt", ""),
    "lsu": Block("lsu", "dv/mutants/lsu_mutants.tsv", "dv/lsu/tb/tests.txt", "lsu",
                 ("rtl/lsu/core/*.sv", "rtl/lsu/ram/mws_lsu_*.sv"), "mws_lsu_", set(),
                 LSU_UNITS, LSU_TESTS, "lsu/",
                 "# Deliberate test faults of Malvasia-LSU for mutation testing. Each row is one\n"
                 "# fault that is applied to a scratch copy of the RTL, never to the repository,\n"
                 "# and run against the test named in the row. The lines were drawn by\n"
                 "# draw.py --block lsu with shuf from the seed file dv/mutants/seed (draw labels\n"
                 "# under lsu/), {version}.\n",
                 "dv/mutants/lsu_waivers.txt", "dv/mutants/lsu_equivalence.txt", "lsu_")}


# -----------------------------------------------------------------------------
# Statements
# -----------------------------------------------------------------------------
TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w(])|\d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)?)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|->
           |[-+*/%&|^~!<>=?:()\[\]{},.;'\#@])
  | (?P<ws>\s+)""", re.X)
OPEN, CLOSE = "([{", ")]}"

# Candidates are one-line statements: an if condition, an assignment or a
# return. A case label or else before an assignment joins its left side.
SKIP = re.compile(r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|"
                  r"inout|module|endmodule|import|function|endfunction|task|endtask|genvar|"
                  r"always\w*|begin|end\w*|case|unique|priority|default\s*:\s*begin|for|"
                  r"generate|initial|assert|assume|cover|bind|mws_\w+|\.|\)|\(|/\*|\*)\b")
IGNORE = re.compile(r"[\"\\]|^(end\s+)?(else\s+)?if\s*\(\s*!?\s*rst_n\s*\)\s*(begin)?$")
IF_HEAD = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")


def tokenize(text):
    found = list(TOKEN.finditer(text))
    if "".join(match.group() for match in found) == text:
        return [(m.lastgroup, m.group(), m.start(), m.end()) for m in found if m.lastgroup != "ws"]
    return None


def groups(tokens):
    """(opener, members, closer) of every bracket pair, then of the whole."""
    found, stack = [], [(None, [])]
    for index, token in enumerate(tokens):
        if token[1] in CLOSE:
            if len(stack) == 1:
                return []
            found.append(stack.pop() + (index,))
        stack[-1][1].append(index)
        if token[1] in OPEN:
            stack.append((index, []))
    return found + [(None, stack[0][1], len(tokens))] if len(stack) == 1 else []


def statement(code):
    """Regions (start, end, role) of one line of code, and the name it assigns."""
    tokens = code and not IGNORE.search(code) and tokenize(code)
    texts, regions, first, depth = [token[1] for token in tokens or []], [], 0, 0
    if tokens and IF_HEAD.match(code):
        opener = texts.index("(")
        first = next((c for o, _, c in groups(tokens) if o == opener), -1) + 1
        regions = [(tokens[opener][3], tokens[first - 1][2], "cond")]
        if not first or texts[first:] in ([], ["begin"]):
            return first and (regions, None)
    elif not tokens or SKIP.match(code):
        return None
    elif code.startswith("return ") and code.endswith(";"):
        return [(7, len(code) - 1, "rhs")], None

    # Assignment, one to a line
    if texts[first:].count(";") != 1 or texts[-1] != ";":
        return None
    for position in range(first, len(tokens) - 1):
        depth += (texts[position] in OPEN) - (texts[position] in CLOSE)
        if depth == 0 and texts[position] in ("=", "<="):
            lhs = code[tokens[first][2]:tokens[position - 1][3]]
            if first < position < len(tokens) - 2 and re.fullmatch(r"[\w.\[\]{}:+\-*, ']+", lhs):
                return regions + [(tokens[first][2], tokens[position - 1][3], "lhs"),
                                  (tokens[position + 1][2], tokens[-2][3], "rhs")], lhs
            return None
    return None


# -----------------------------------------------------------------------------
# Class and operators
# -----------------------------------------------------------------------------
DATA = re.compile(r"(data|rec|mask|payload|operand|result|value|addr|row|tag|lane|imm|word|bits|"
                  r"pc|field|info|code|(_reg|_op|_dst|_src|warp|_id|_wg|index)(_[dq])?$)", re.I)
CONTROL = re.compile(r"(valid|ready|_en$|^en$|enable|stall|busy|full|empty|count|ptr|state|"
                     r"grant|req|hit|sel|pending|done|start|fire|push|pop|clear|clr|kill|flush|"
                     r"match|_ok$|wait|last|first|active|halt|idle|head|tail|ack|take|credit|"
                     r"age|older|prio|order|free|open|close|race|block|allow|avail|win|turn|"
                     r"hold|live|ready|running|barrier|exit|fault|err|retire|drain|need|ends|"
                     r"is_|any|use_|prefer|rotate|reserve|conflict|quota|limit|timer|able|total)",
                     re.I)
ENABLE = re.compile(r"(^|_)(en|enable|valid|ready|push|pop|start|fire|grant|req|take|we|wen|"
                    r"ren|clr|clear|kill|flush|allow|hit|go)\d*(_[qdio])?$", re.I)
SWAP = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
REPLACE = {"&&": ("and_to_or", "||"), "||": ("or_to_and", "&&"), "==": ("eq_to_ne", "!="),
           "!=": ("ne_to_eq", "=="), **{old: ("swap_constant", new) for old, new in SWAP.items()}}
BINARY = {"<": ("relational_boundary", "<="), "<=": ("relational_boundary", "<"),
          ">": ("relational_boundary", ">="), ">=": ("relational_boundary", ">"),
          "&": ("bitwise_swap", "|"), "|": ("bitwise_swap", "&")}
TERMS = [("drop_or_term", ("||", "|"), {"?"}),
         ("drop_and_term", ("&&", "&"), {"?", "||", "|", "^", "~^"})]


def operand_end(token):
    return token[0] in ("num", "id") or token[1] in CLOSE


def leaf_name(text):
    return ([""] + re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", text or "")))[-1]


def classify(code, regions, lhs):
    rhs = next((code[start:end] for start, end, role in regions if role == "rhs"), "")
    logic = {"==", "!=", "&&", "||", "<", ">", ">=", "?", "!"} & {t[1] for t in tokenize(rhs)}
    return "control" if any(r[2] == "cond" for r in regions) or not DATA.search(
        leaf_name(lhs)) and (CONTROL.search(leaf_name(lhs)) or logic) else "data"


# The lines of one operator come out in the order of the regions (condition,
# left, right) and of their tokens, because that order feeds the draw.
def mutations(code, regions, lhs):
    found, line_tokens = {}, tokenize(code)

    def add(name, start, end, text=""):
        line = code[:start] + text + code[end:]
        if line != code and line not in found.setdefault(name, []):
            found[name].append(line)

    for start, end, role in regions:
        tokens = [token for token in line_tokens if start <= token[2] and token[3] <= end]
        pairs, selects = groups(tokens), set()

        # Index held in a signal, not in a part select, constant or loop index
        for opener, _, closer in [pair for pair in pairs[:-1] if tokens[pair[0]][1] == "["]:
            inner = [token[1] for token in tokens[opener + 1:closer]]
            if {":", "+:", "-:"} & set(inner):
                selects.update(range(opener, closer))
            elif inner and not (len(inner) == 1 and (tokens[opener + 1][0] == "num" or
                                                     len(inner[0]) <= 2 or inner[0].isupper())):
                add("off_by_one_index", tokens[closer - 1][3], tokens[closer - 1][3], " + 1")
        if not tokens or role == "lhs":
            continue
        if role == "cond":
            add("invert_condition", start, end, f"!({code[start:end]})")
            if len(tokens) <= 6 and ENABLE.search(leaf_name(code[start:end])) and \
                    tokens[0][1] != "!":
                add("force_low", start, end, "1'b0")

        # Operators and constants
        for index, (_, text, left, right) in enumerate(tokens):
            before, after = (tokens[index - 1] if index else None), tokens[index + 1:index + 2]
            binary = before is not None and operand_end(before)
            swap = REPLACE.get(text) or binary and BINARY.get(text)
            if swap:
                add(swap[0], left, right, swap[1])
            elif text in ("!", "~") and after:
                add("drop_invert", left, after[0][2])
            elif text in ("+", "-") and binary and after and index not in selects:
                one = re.fullmatch(r"1|\d*'[dDbBhH]0*1", after[0][1])
                add("increment_sign" if one else "add_sub_swap", left, right, "-+"[text == "-"])
                if one and text == "+":
                    add("drop_increment", before[3], after[0][3])

        # One term left out of a chain, at each level of parentheses
        for name, operators, blockers in TERMS:
            for opener, members, closer in pairs:
                level = [tokens[i][1] for i in members]
                if opener is not None and tokens[opener][1] != "(" or "," in level or \
                        blockers & set(level):
                    continue
                splits = [i for i in members if tokens[i][1] in operators and i > 0
                          and operand_end(tokens[i - 1])]
                if splits:
                    add(name, tokens[0 if opener is None else opener + 1][2],
                        tokens[splits[0] + 1][2])
                for split, stop in zip(splits, splits[1:] + [closer]):
                    add(name, tokens[split - 1][3], tokens[stop - 1][3])

        if role == "rhs":
            marks = [tokens[i][2] for i in pairs[-1][1] if tokens[i][1] == "?"] if pairs else []
            condition = marks and code[start:marks[0]].rstrip()
            if condition:
                add("invert_condition", start, start + len(condition), f"!({condition})")
            if ENABLE.search(leaf_name(lhs)) and code[start:end] not in SWAP:
                add("force_low", start, end, "'0")
    return found


def candidates(block, units):
    """Candidate lines of the units. Every source file must belong to a unit
    or to the glue, and every unit must have a file."""
    found, present = [], set()
    unit_of = {block.prefix + stem: unit for unit, stems in block.units.items()
               for stem in stems.split()}
    for path in [path for pattern in block.sources for path in sorted(glob.glob(pattern))]:
        unit = unit_of.get(os.path.basename(path)[:-3])
        if not unit and os.path.basename(path)[:-3] not in block.glue:
            sys.exit(f"{path} is in no unit of block {block.name}")
        present.add(unit)
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate((raw.strip() for raw in handle if unit in units), 1):
                code = line.split("//", 1)[0].rstrip()
                parsed = statement(code)
                options = parsed and mutations(code, *parsed)
                if options:
                    found.append({"unit": unit, "file": path, "line": str(number),
                                  "class": classify(code, *parsed), "old": line,
                                  "options": {name: [text + line[len(code):] for text in texts]
                                              for name, texts in options.items()}})
    if units - present:
        sys.exit(f"no source file of units {' '.join(sorted(units - present))}")
    return found


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def rounds(room, order, count):
    """Units in turn, each while it has room, for count rows."""
    return [unit for rank in range(count) for unit in order if room[unit] > rank][:count]


def quotas(pool, count):
    """Rows per unit and class: even over units, the larger ones first, half control."""
    have = collections.Counter((item["unit"], item["class"]) for item in pool)
    totals = collections.Counter(item["unit"] for item in pool)
    picks = rounds(totals, sorted(totals, key=lambda unit: (-totals[unit], unit)), count)
    if len(picks) < count:
        sys.exit(f"only {len(pool)} candidate lines for {count} rows")

    # Odd shares take their extra control row in turn, then rows move between
    # classes where a unit has room, until half are control
    plan, odd = collections.Counter(), 0
    for unit in sorted(totals):
        share = picks.count(unit)
        control = share // 2 + share % 2 * (1 - odd)
        odd ^= share % 2
        plan[unit, "control"] = max(min(control, have[unit, "control"]), share - have[unit, "data"])
        plan[unit, "data"] = share - plan[unit, "control"]
    gap = count // 2 - sum(plan[unit, "control"] for unit in totals)
    give, take = ("data", "control") if gap > 0 else ("control", "data")
    room = {unit: min(plan[unit, give], have[unit, take] - plan[unit, take]) for unit in totals}
    for unit in rounds(room, sorted(totals), abs(gap)):
        plan[unit, give] -= 1
        plan[unit, take] += 1
    return plan


def shuffle(seed, folder, label, items):
    """Items in the order shuf gives, its random source expanded from seed and label."""
    if len(items) < 2:
        return list(items)
    digest = hashlib.sha256(f"{seed}\n{label}".encode()).hexdigest()
    with open(os.path.join(folder, digest), "wb") as handle:
        handle.write(b"".join(hashlib.sha256(f"{digest}:{counter}".encode()).digest()
                              for counter in range(8192)))
    order = subprocess.run(["shuf", f"--random-source={os.path.join(folder, digest)}"],
                           check=True, text=True, input="\n".join(items) + "\n",
                           capture_output=True).stdout.splitlines()
    if sorted(order) != sorted(items):
        sys.exit("shuf returned a different set of items")
    return order


# Rows and lines are compared with runs of spaces taken as one, so that a line
# realigned by the formatter still matches its row.
def collapsed(text):
    return " ".join(text.split())


def read_table(path):
    with open(path, encoding="utf-8") as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{path}: header row is not {' '.join(COLUMNS)}")
    rows = [line.split("\t") for line in lines[1:] if line]
    for fields in rows:
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}: row '{fields[0]}' has {len(fields)} fields, not {len(COLUMNS)}")
    return [dict(zip(COLUMNS, fields)) for fields in rows]


def choose_test(row, block):
    for folder in sorted(glob.glob("dv/unit/*/")):
        with open(unit_bench(os.path.basename(folder[:-1]))[0], encoding="utf-8") as handle:
            if row["file"] in (line.strip() for line in handle):
                return f"unit {os.path.basename(folder[:-1])}"
    test = next(test for pattern, test in block.rules[row["unit"]]
                if re.search(pattern, f"{row['file']} {row['old']}", re.I))
    variant = block.variant or ("b" if SECOND_SCHED.search(row["old"]) else "a")
    seeds = sorted(int(e[2]) for e in read_list(block.tests, block=block.variant)
                   if e[:2] == (test, variant))
    return f"{test} {variant} {seeds[0]}" if seeds else sys.exit(f"{test} {variant} is not listed")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ws",
                        help="ws (Malvasia-WS) or lsu (Malvasia-LSU), each with its own table")
    parser.add_argument("--table", help="default: the table of the block")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", help="comma-separated units, default: all of the block")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    args.table = args.table or block.table
    units = set(filter(None, (args.units or ",".join(block.units)).split(",")))
    if units - set(block.units):
        sys.exit(f"unknown units: {' '.join(sorted(units - set(block.units)))}")
    with open("dv/mutants/seed", encoding="utf-8") as handle:
        seed = handle.read().strip() or sys.exit("the seed file is empty")

    # The first draw makes the table, and every later one only appends
    if os.path.exists(args.table) != args.append:
        sys.exit(f"{args.table} exists: a later draw must use --append" if not args.append else
                 f"{args.table} does not exist: the first draw is made without --append")
    existing = read_table(args.table) if args.append else []
    taken = {(row["file"], collapsed(row[key])) for row in existing for key in ("old", "line")}
    pool = [item for item in candidates(block, units)
            if not {(item["file"], collapsed(item["old"])), (item["file"], item["line"])} & taken]
    plan, rows, draw = quotas(pool, args.count), [], len({row["id"] for row in existing})

    # Lines, then operator and mutated text, each in the order shuf gives
    with tempfile.TemporaryDirectory() as folder:
        for unit, kind in sorted(plan):
            lines = {f"{c['file']}:{c['line']}": c for c in pool
                     if c["unit"] == unit and c["class"] == kind}
            label = f"{block.label}{draw}/{unit}/{kind}"
            picked = shuffle(seed, folder, label, sorted(lines))[:plan[unit, kind]]
            for key in sorted(picked, key=lambda key: (key.split(":")[0], int(key.split(":")[1]))):
                names = [name for name in OPERATORS if name in lines[key]["options"]]
                operator = shuffle(seed, folder, f"{label}/{key}/operator", names)[0]
                new = shuffle(seed, folder, f"{label}/{key}/{operator}",
                              lines[key]["options"][operator])[0]
                rows.append(dict(lines[key], operator=operator, new=new, status="drawn"))

    # Ids continue from the highest one
    last = max([int(row["id"][1:]) for row in existing] or [0])
    for number, row in enumerate(rows, last + 1):
        row.update(id=f"m{number:03d}", test=choose_test(row, block))
    version = subprocess.run(["shuf", "--version"], check=True, capture_output=True,
                             text=True).stdout.splitlines()[0]
    with open(args.table, "a" if args.append else "x", encoding="utf-8") as handle:
        if not args.append:
            handle.write(block.header.format(version=version) +
                         "# Later draws only append rows.\n" + "\t".join(COLUMNS) + "\n")
        handle.writelines("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows)
    control = sum(row["class"] == "control" for row in rows)
    print(f"{len(rows)} rows drawn ({control} control, {len(rows) - control} data)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
