#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws the RTL mutant lines into the table
# =============================================================================

import argparse
import glob
import hashlib
import itertools
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from testbench import read_list  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
HEADER = """\
# Deliberate test faults for mutation testing. Each row is one fault that is
# applied to a scratch copy of the RTL, never to the repository, and run
# against the test named in the row. The lines were drawn with shuf from the
# seed file named below, and later draws only append rows.
"""
OPERATORS = ["invert_condition", "and_to_or", "or_to_and", "eq_to_ne", "ne_to_eq",
             "relational_boundary", "increment_sign", "drop_increment", "swap_constant",
             "drop_or_term", "drop_and_term", "force_low", "off_by_one_index", "drop_invert",
             "bitwise_swap", "add_sub_swap"]

# -----------------------------------------------------------------------------
# Units and tests
# -----------------------------------------------------------------------------
SOURCES = ["rtl/core/*.sv", "rtl/ram/mws_rf*.sv"]
UNITS = {"front": "fetch decode ibuffer predicate", "scoreboard": "scoreboard",
         "pool": "pool pool_sched", "issue": "issue issue_sched", "opc": "opc opc_core",
         "rf": "rf rf_bank", "dispatch": "dispatch load_tags",
         "writeback": "writeback write_arbiter", "lifecycle": "lifecycle",
         "fault_queue": "fault_queue", "csr": "csr"}
UNIT_OF = {f"mws_{stem}": unit for unit, stems in UNITS.items() for stem in stems.split()}

# Rows outside a unit testbench take the test of the first pattern of their
# unit that matches the file and line
TOP_TESTS = {}
for unit, *entries in (line.split() for line in r"""
csr          issue_en|enable=issue_enable  .=apb_regs
fault_queue  full|ready|count=fault_queue_full  .=random_faults
dispatch     tag|load_tags=tags_exhausted  load|lsu=random_loads  .=random_dense
lifecycle    barrier|bar\b=barrier_store_order  exit|outstanding=exit_loads_outstanding
lifecycle    fault|halt=random_faults  rst|reset=reset_mid  .=random_mix
front        error|err\b=fetch_error  illegal=illegal_opcode  predicate|guard|pred=cmp_guard
front        .=random_dense
writeback    fwd|forward=forward_full_partial  chain|acc=accumulate_chain
writeback    load|ld=random_loads  .=random_dense
rf           bank|group=bank_collision  .=random_mix
opc          .=bank_collision
scoreboard   .=dep_pair
pool         .=random_mix
issue        .=random_mix""".strip().split("\n")):
    TOP_TESTS.setdefault(unit, []).extend(entry.split("=") for entry in entries)
SECOND_SCHED = re.compile(r"NUM_SCHED|SCHED|sched|\[1\]|second|half", re.I)

# -----------------------------------------------------------------------------
# Statements
# -----------------------------------------------------------------------------
TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w(])|\d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)?)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|->
           |[-+*/%&|^~!<>=?:()\[\]{},.;'\#@])
  | (?P<ws>\s+)
""", re.X)
OPEN, CLOSE = "([{", ")]}"

# Only complete one-line statements are candidates: an if condition, an
# assignment (possibly behind else, a case label or a one-line if) or a return
SKIP = re.compile(r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|"
                  r"inout|module|endmodule|import|function|endfunction|task|endtask|genvar|"
                  r"always\w*|begin|end\w*|case|unique|priority|default\s*:\s*begin|for|"
                  r"generate|initial|assert|assume|cover|bind|mws_\w+|fakeregfile\w*|"
                  r"\.|\)|\(|/\*|\*)\b")
IGNORE = re.compile(r"[\"\\]|\bbegin\s*:|\$(display|error|fatal|warning|info|finish|stop)|"
                    r"^(end\s+)?(else\s+)?if\s*\(\s*!?\s*rst_n\s*\)\s*(begin)?$")
IF_HEAD = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
HEADS = [re.compile(r"^(end\s+)?else\s+(?!if\b)"),
         re.compile(r"^(default|[\w']+(\s*,\s*[\w']+)*)\s*:\s+(?!begin)")]


def tokenize(text, offset=0):
    """(kind, text, start, end) of each token, or None where a character is not one."""
    found = list(TOKEN.finditer(text))
    if "".join(match.group() for match in found) != text:
        return None
    return [(m.lastgroup, m.group(), m.start() + offset, m.end() + offset) for m in found
            if m.lastgroup != "ws"]


def operand_end(token):
    return token[0] in ("num", "id") or token[1] in CLOSE


def groups(tokens):
    """(opener, closer, member indices) of every bracket pair, then of the whole."""
    found, stack = [], [(None, [])]
    for index, (_, text, _, _) in enumerate(tokens):
        if text in CLOSE:
            if len(stack) == 1:
                return []
            opener, members = stack.pop()
            found.append((opener, index, members))
        stack[-1][1].append(index)
        if text in OPEN:
            stack.append((index, []))
    return found + [(None, len(tokens), stack[0][1])] if len(stack) == 1 else []


def assignment(code, offset):
    """Regions of 'lhs <= rhs;' or 'assign lhs = rhs;' from offset, and the lhs."""
    body = code[offset:]
    tokens = body.endswith(";") and body.count(";") == 1 and tokenize(body[:-1], offset)
    if not tokens:
        return None
    start, depth = int(tokens[0][1] == "assign"), 0
    for position, (_, text, _, _) in enumerate(tokens):
        depth += (text in OPEN) - (text in CLOSE)
        if depth == 0 and text in ("=", "<="):
            if position in (start, len(tokens) - 1):
                return None
            lhs = code[tokens[start][2]:tokens[position - 1][3]]
            if not re.fullmatch(r"[\w.\[\]{}:+\-*, ']+", lhs):
                return None
            return [(tokens[start][2], tokens[position - 1][3], "lhs"),
                    (tokens[position + 1][2], tokens[-1][3], "rhs")], lhs
    return None


def statement(code):
    """Regions (start, end, role) of one line of code and its assigned name."""
    if not code or IGNORE.search(code):
        return None
    if IF_HEAD.match(code):
        tokens = tokenize(code)
        if not tokens:
            return None
        opener = next(i for i, t in enumerate(tokens) if t[1] == "(")
        depths = itertools.accumulate((t[1] in OPEN) - (t[1] in CLOSE) for t in tokens[opener:])
        closer = next((opener + i for i, depth in enumerate(depths) if depth == 0), None)
        if closer is None or closer == opener + 1:
            return None
        cond = (tokens[opener][3], tokens[closer][2], "cond")
        rest = code[tokens[closer][3]:].strip()
        if rest in ("", "begin"):
            return [cond], None
        parsed = assignment(code, code.index(rest, tokens[closer][3]))
        return parsed and ([cond] + parsed[0], parsed[1])
    if SKIP.match(code):
        return None
    for head in HEADS:
        if head.match(code):
            return assignment(code, head.match(code).end())
    if code.startswith("return ") and code.endswith(";"):
        return [(7, len(code) - 1, "rhs")], None
    return assignment(code, 0)


# -----------------------------------------------------------------------------
# Class and operators
# -----------------------------------------------------------------------------
DATA_STRONG = re.compile(r"(data|rec|mask|payload|operand|result|value|addr|row|tag|lane|imm|"
                         r"word|bits|pc|field|info|code|(_reg|_op|_dst|_src|warp|_id|_wg|index)"
                         r"(_[dq])?$)", re.I)
CONTROL = re.compile(r"(valid|ready|_en$|^en$|enable|stall|busy|full|empty|count|ptr|state|"
                     r"grant|req|hit|sel|pending|done|start|fire|push|pop|clear|clr|kill|flush|"
                     r"match|_ok$|wait|last|first|active|halt|idle|head|tail|ack|take|credit|"
                     r"age|older|prio|order|free|open|close|race|block|allow|avail|win|turn|"
                     r"hold|live|ready|running|barrier|exit|fault|err|retire|drain|need|ends|"
                     r"is_|any|use_|prefer|rotate|reserve|conflict|quota|limit|timer|able|total)", re.I)
ENABLE = re.compile(r"(^|_)(en|enable|valid|ready|push|pop|start|fire|grant|req|take|we|wen|"
                    r"ren|clr|clear|kill|flush|allow|hit|go)\d*(_[qdio])?$", re.I)
LOGIC_OPS = {"==", "!=", "&&", "||", "<", ">", ">=", "?", "!"}
SWAP = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
ANYWHERE = {"&&": ("and_to_or", "||"), "||": ("or_to_and", "&&"), "==": ("eq_to_ne", "!="),
            "!=": ("ne_to_eq", "=="), **{old: ("swap_constant", new) for old, new in SWAP.items()}}
BINARY = {"<": ("relational_boundary", "<="), "<=": ("relational_boundary", "<"),
          ">": ("relational_boundary", ">="), ">=": ("relational_boundary", ">"),
          "&": ("bitwise_swap", "|"), "|": ("bitwise_swap", "&")}
ONE = re.compile(r"^(1|\d*'[dDbBhH]0*1)$")
SELECT = (":", "+:", "-:")
TERMS = [("drop_or_term", ("||", "|"), ("?",)),
         ("drop_and_term", ("&&", "&"), ("?", "||", "|", "^", "~^"))]


def leaf_name(lhs):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs or ""))
    return names[-1] if names else ""


def classify(code, regions, lhs):
    name = leaf_name(lhs)
    if any(role == "cond" for _, _, role in regions):
        return "control"
    if DATA_STRONG.search(name):
        return "data"
    rhs = next((code[start:end] for start, end, role in regions if role == "rhs"), "")
    logic = any(token[1] in LOGIC_OPS for token in tokenize(rhs) or [])
    return "control" if CONTROL.search(name) or logic else "data"


def signal_index(inner):
    """An index held in a signal, not a part-select, constant or bare loop index."""
    if any(token[1] in SELECT for token in inner):
        return False
    return not (len(inner) == 1 and (inner[0][0] == "num" or len(inner[0][1]) <= 2 or
                                     inner[0][1].isupper()))


def term_spans(tokens, pairs, operators, blockers):
    """Spans that drop one term of a chain, at each level of parentheses."""
    for opener, closer, members in pairs:
        level = [tokens[i][1] for i in members]
        if (opener is not None and tokens[opener][1] != "(" or "," in level or
                any(blocker in level for blocker in blockers)):
            continue
        splits = [i for i in members
                  if tokens[i][1] in operators and i > 0 and operand_end(tokens[i - 1])]
        for number, split in enumerate(splits):
            if number == 0:
                yield tokens[0 if opener is None else opener + 1][2], tokens[split + 1][2]
            last = splits[number + 1] - 1 if number + 1 < len(splits) else closer - 1
            yield tokens[split - 1][3], tokens[last][3]


# The order of the mutated lines of one operator feeds the draw, so the regions
# are walked in order (condition, left side, right side), as are their tokens.
def mutations(code, regions, lhs):
    """Mutated lines of one statement, by operator."""
    found = {}

    def add(name, start, end, text=""):
        line = code[:start] + text + code[end:]
        if line != code and line not in found.setdefault(name, []):
            found[name].append(line)

    for start, end, role in regions:
        tokens = tokenize(code[start:end], start) or []
        pairs = groups(tokens)
        for opener, closer, _ in pairs:
            if (opener is not None and tokens[opener][1] == "[" and closer - opener >= 2 and
                    signal_index(tokens[opener + 1:closer]) and
                    (role == "lhs" or opener > 0 and operand_end(tokens[opener - 1]))):
                add("off_by_one_index", tokens[closer - 1][3], tokens[closer - 1][3], " + 1")
        if not tokens or role == "lhs":
            continue
        if role == "cond":
            add("invert_condition", start, end, f"!({code[start:end]})")
            if (len(tokens) <= 6 and ENABLE.search(leaf_name(code[start:end])) and
                    tokens[0][1] != "!"):
                add("force_low", start, end, "1'b0")

        selects = {i for opener, closer, members in pairs
                   if opener is not None and tokens[opener][1] == "["
                   and any(tokens[m][1] in SELECT for m in members) for i in range(opener, closer)}
        for index, (_, text, left, right) in enumerate(tokens):
            before = tokens[index - 1] if index > 0 else None
            after = tokens[index + 1] if index + 1 < len(tokens) else None
            binary = before is not None and operand_end(before)
            if text in ANYWHERE:
                add(ANYWHERE[text][0], left, right, ANYWHERE[text][1])
            elif text in BINARY and binary:
                add(BINARY[text][0], left, right, BINARY[text][1])
            elif text in ("!", "~") and after is not None:
                add("drop_invert", left, after[2])
            elif text in ("+", "-") and binary and after is not None and index not in selects:
                flip = "-" if text == "+" else "+"
                if not ONE.match(after[1]):
                    add("add_sub_swap", left, right, flip)
                    continue
                add("increment_sign", left, right, flip)
                if text == "+":
                    add("drop_increment", before[3], after[3])
        for name, operators, blockers in TERMS:
            for span in term_spans(tokens, pairs, operators, blockers):
                add(name, *span)

        if role == "rhs":
            level = [tokens[i] for i in pairs[-1][2]]
            marks = [token for token in level if token[1] == "?"]
            if marks and level[0][1] != "?":
                condition = code[start:marks[0][2]].rstrip()
                add("invert_condition", start, start + len(condition), f"!({condition})")
            if ENABLE.search(leaf_name(lhs)) and code[start:end] not in SWAP:
                add("force_low", start, end, "'0")
    return found


def candidates(root):
    found = []
    for path in [p for pattern in SOURCES for p in sorted(glob.glob(os.path.join(root, pattern)))]:
        unit = UNIT_OF.get(os.path.splitext(os.path.basename(path))[0])
        if unit is None:
            continue
        in_comment = False
        with open(path, encoding="utf-8") as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.rstrip("\n")
                if in_comment or line.lstrip().startswith("/*"):
                    in_comment = "*/" not in line
                    continue
                stripped = line.strip()
                code = stripped.split("//", 1)[0].rstrip()
                parsed = "\t" not in line and statement(code)
                options = parsed and mutations(code, *parsed)
                if options:
                    found.append({"unit": unit, "file": os.path.relpath(path, root),
                                  "line": number, "class": classify(code, *parsed),
                                  "old": stripped, "options": {
                                      name: [text + stripped[len(code):] for text in texts]
                                      for name, texts in options.items()}})
    return found


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def quotas(available, count):
    """Rows per unit and class: even over units, half of them control."""
    units = sorted(available)
    totals = {unit: sum(available[unit].values()) for unit in units}
    share = dict.fromkeys(units, 0)
    for _ in range(count):
        open_units = [unit for unit in units if share[unit] < totals[unit]]
        if not open_units:
            sys.exit(f"only {sum(totals.values())} candidate lines for {count} rows")
        share[min(open_units, key=lambda unit: (share[unit], -totals[unit], unit))] += 1

    # Odd shares take their extra control row in turn
    plan, odd = {}, 0
    for unit in units:
        control = share[unit] // 2
        if share[unit] % 2:
            control, odd = control + 1 - odd, 1 - odd
        control = max(min(control, available[unit]["control"]),
                      share[unit] - available[unit]["data"])
        plan[unit] = {"control": control, "data": share[unit] - control}

    # Rows move between classes where a unit has room, until half are control
    control = sum(p["control"] for p in plan.values())
    while control != count // 2:
        before = control
        give, take = ("data", "control") if control < count // 2 else ("control", "data")
        for unit in units:
            if control != count // 2 and plan[unit][give] and \
                    plan[unit][take] < available[unit][take]:
                plan[unit][give] -= 1
                plan[unit][take] += 1
                control += 1 if take == "control" else -1
        if control == before:
            break
    return plan


def shuffle(seed, folder, label, items):
    """Items in the order shuf gives, its random source expanded from seed and label."""
    if len(items) < 2:
        return list(items)
    digest = hashlib.sha256(f"{seed}\n{label}".encode()).hexdigest()
    with open(os.path.join(folder, digest), "wb") as handle:
        for counter in range(8192):
            handle.write(hashlib.sha256(f"{digest}:{counter}".encode()).digest())
    order = subprocess.run(["shuf", f"--random-source={os.path.join(folder, digest)}"],
                           check=True, input="\n".join(items) + "\n", capture_output=True,
                           text=True).stdout.splitlines()
    if sorted(order) != sorted(items):
        sys.exit("shuf returned a different set of items")
    return order


def choose_test(row, benches, tests):
    if row["file"] in benches:
        return f"unit {benches[row['file']]}"
    test = next(t for pattern, t in TOP_TESTS[row["unit"]]
                if re.search(pattern, f"{row['file']} {row['old']}", re.I))
    variant = "b" if SECOND_SCHED.search(row["old"]) else "a"
    seeds = sorted(int(s) for name, v, s, _ in tests if name == test and v == variant)
    if not seeds:
        sys.exit(f"test {test} variant {variant} is not in the test list")
    return f"{test} {variant} {seeds[0]}"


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


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--root", default=".", help="repository to draw from")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed-file", default="dv/mutants/seed")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="", help="comma-separated units for this draw")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table)
    seed_file = os.path.join(root, args.seed_file)

    # The first draw makes the table, and every later one only appends
    if os.path.exists(table) != args.append:
        sys.exit(f"{table} exists: a later draw must use --append" if not args.append else
                 f"{table} does not exist: the first draw is made without --append")
    existing = read_table(table) if args.append else []
    pool = candidates(root)
    units = [u for u in args.units.split(",") if u] or sorted(UNITS)
    if set(units) - set(UNITS):
        sys.exit(f"unknown units: {' '.join(sorted(set(units) - set(UNITS)))}")
    taken = {(row["file"], row[key]) for row in existing for key in ("old", "line")}
    pool = [c for c in pool if c["unit"] in units and (c["file"], c["old"]) not in taken
            and (c["file"], str(c["line"])) not in taken]
    available = {}
    for item in pool:
        available.setdefault(item["unit"], {"control": 0, "data": 0})[item["class"]] += 1
    plan = quotas(available, args.count)

    with open(seed_file, encoding="utf-8") as handle:
        seed = handle.read().strip()
    if not seed:
        sys.exit(f"{seed_file} is empty")
    draw = len({row["id"] for row in existing})
    rows = []
    with tempfile.TemporaryDirectory() as folder:
        for unit in sorted(plan):
            for kind in ("control", "data"):
                lines = {f"{c['file']}:{c['line']}": c for c in pool
                         if c["unit"] == unit and c["class"] == kind}
                label = f"{draw}/{unit}/{kind}"
                picked = shuffle(seed, folder, label, sorted(lines))[:plan[unit][kind]]
                for key in sorted(picked, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))):
                    item = lines[key]
                    names = [name for name in OPERATORS if name in item["options"]]
                    operator = shuffle(seed, folder, f"{label}/{key}/operator", names)[0]
                    new = shuffle(seed, folder, f"{label}/{key}/{operator}",
                                  item["options"][operator])[0]
                    rows.append(dict(item, line=str(item["line"]), operator=operator, new=new,
                                     status="drawn"))

    # Ids continue from the highest one, and tests are chosen from the lists
    last = max([int(row["id"][1:]) for row in existing] or [0])
    tests = read_list(os.path.join(root, "dv/tb/tests.txt"))
    benches = {}
    for listing in sorted(glob.glob(os.path.join(root, "dv/unit/*/*.f"))):
        with open(listing, encoding="utf-8") as handle:
            for path in (raw.strip() for raw in handle):
                if path.startswith(("rtl/core/", "rtl/ram/")):
                    benches.setdefault(path, os.path.basename(os.path.dirname(listing)))
    for number, row in enumerate(rows, last + 1):
        row.update(id=f"m{number:03d}", test=choose_test(row, benches, tests))

    version = subprocess.run(["shuf", "--version"], check=True, capture_output=True,
                             text=True).stdout.splitlines()[0]
    with open(table, "a" if args.append else "x", encoding="utf-8") as handle:
        if not args.append:
            handle.write(HEADER + f"# Seed file {os.path.relpath(seed_file, root)}, {version}.\n"
                         + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    control = sum(row["class"] == "control" for row in rows)
    print(f"{len(rows)} rows drawn ({control} control, {len(rows) - control} data) into {table}")
    for row in rows:
        print(f"  {row['id']} {row['unit']:11} {row['class']:7} {row['operator']:19} "
              f"{row['file']}:{row['line']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
