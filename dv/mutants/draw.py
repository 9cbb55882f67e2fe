#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws the RTL mutant lines into the table
# =============================================================================

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import read_list  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]

HEADER = """\
# Deliberate test faults for mutation testing. Each row is one fault that is
# applied to a scratch copy of the RTL, never to the repository, and run
# against the test named in the row. The lines were drawn with shuf from the
# seed file named below, and later draws only append rows.
"""

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
UNITS = {
    "front":       ["mws_fetch", "mws_decode", "mws_ibuffer", "mws_predicate"],
    "scoreboard":  ["mws_scoreboard"],
    "pool":        ["mws_pool", "mws_pool_sched"],
    "issue":       ["mws_issue", "mws_issue_sched"],
    "opc":         ["mws_opc", "mws_opc_core"],
    "rf":          ["mws_rf", "mws_rf_bank"],
    "dispatch":    ["mws_dispatch", "mws_load_tags"],
    "writeback":   ["mws_writeback", "mws_write_arbiter"],
    "lifecycle":   ["mws_lifecycle"],
    "fault_queue": ["mws_fault_queue"],
    "csr":         ["mws_csr"],
}

SOURCE_GLOBS = ["rtl/core/*.sv", "rtl/ram/mws_rf*.sv"]

# -----------------------------------------------------------------------------
# Tokens
# -----------------------------------------------------------------------------
TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w(])|\d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)?)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|->
           |[-+*/%&|^~!<>=?:()\[\]{},.;'\#@])
  | (?P<ws>\s+)
""", re.X)

OPERAND_END = {")", "]", "}"}
OPEN = {"(": ")", "[": "]", "{": "}"}
ONE = re.compile(r"^(1|\d*'[dDbBhH]0*1)$")


def tokenize(text):
    tokens = []
    pos = 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            return None
        if match.lastgroup != "ws":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        pos = match.end()
    return tokens


def is_operand_end(token):
    return token[0] in ("num", "id") or token[1] in OPERAND_END


def splice(text, start, end, replacement):
    return text[:start] + replacement + text[end:]


# -----------------------------------------------------------------------------
# Statement shapes
# -----------------------------------------------------------------------------
# Only complete one-line statements are candidates: an if condition, an
# assignment (possibly behind else, a case label or a one-line if) or a return.
SKIP = re.compile(r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|"
                  r"inout|module|endmodule|import|function|endfunction|task|endtask|genvar|"
                  r"always\w*|begin|end\w*|case|unique|priority|default\s*:\s*begin|for|"
                  r"generate|initial|assert|assume|cover|bind|mws_\w+|fakeregfile\w*|"
                  r"\.|\)|\(|/\*|\*)\b")
IF_HEAD = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
ELSE_HEAD = re.compile(r"^(end\s+)?else\s+(?!if\b)")
LABEL_HEAD = re.compile(r"^(default|[\w']+(\s*,\s*[\w']+)*)\s*:\s+(?!begin)")


def match_close(tokens, index):
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position][1]
        if text in OPEN:
            depth += 1
        elif text in OPEN.values():
            depth -= 1
            if depth == 0:
                return position
    return None


def parse_assignment(code, offset):
    """Regions of 'lhs <= rhs;' or 'assign lhs = rhs;' starting at offset."""
    body = code[offset:]
    if not body.endswith(";") or body.count(";") != 1:
        return None
    tokens = tokenize(body[:-1])
    if not tokens:
        return None
    start = 1 if tokens[0][1] == "assign" else 0
    depth = 0
    for position, token in enumerate(tokens):
        if token[1] in OPEN:
            depth += 1
        elif token[1] in OPEN.values():
            depth -= 1
        elif depth == 0 and token[1] in ("=", "<="):
            if position == start or position == len(tokens) - 1:
                return None
            lhs = (offset + tokens[start][2], offset + tokens[position - 1][3], "lhs")
            rhs = (offset + tokens[position + 1][2], offset + tokens[-1][3], "rhs")
            lhs_text = code[lhs[0]:lhs[1]]
            if not re.fullmatch(r"[\w.\[\]{}:+\-*, ']+", lhs_text):
                return None
            return [lhs, rhs], lhs_text
    return None


def parse_statement(code):
    """Regions (start, end, role) and the assigned name of one line of code."""
    if not code or '"' in code or "\\" in code or re.search(r"\bbegin\s*:", code):
        return None
    if re.search(r"\$(display|error|fatal|warning|info|finish|stop)", code):
        return None
    if re.fullmatch(r"(end\s+)?(else\s+)?if\s*\(\s*!?\s*rst_n\s*\)\s*(begin)?", code):
        return None

    head = IF_HEAD.match(code)
    if head:
        tokens = tokenize(code)
        if not tokens:
            return None
        open_index = next(i for i, t in enumerate(tokens) if t[1] == "(")
        close_index = match_close(tokens, open_index)
        if close_index is None or close_index == open_index + 1:
            return None
        cond = (tokens[open_index][3], tokens[close_index][2], "cond")
        rest = code[tokens[close_index][3]:].strip()
        if rest in ("", "begin"):
            return [cond], None
        rest_offset = code.index(rest, tokens[close_index][3])
        parsed = parse_assignment(code, rest_offset)
        if not parsed:
            return None
        return [cond] + parsed[0], parsed[1]

    if SKIP.match(code):
        return None
    for pattern in (ELSE_HEAD, LABEL_HEAD):
        head = pattern.match(code)
        if head:
            return parse_assignment(code, head.end())
    if code.startswith("return ") and code.endswith(";"):
        return [(7, len(code) - 1, "rhs")], None
    return parse_assignment(code, 0)


# -----------------------------------------------------------------------------
# Class of a line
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
LOGIC_OPS = {"==", "!=", "&&", "||", "<", ">", ">=", "?", "!"}


def leaf_name(lhs):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs or ""))
    return names[-1] if names else ""


def classify(code, regions, lhs):
    if any(role == "cond" for _, _, role in regions):
        return "control"
    name = leaf_name(lhs)
    if name and DATA_STRONG.search(name):
        return "data"
    if name and CONTROL.search(name):
        return "control"
    rhs = [code[s:e] for s, e, role in regions if role == "rhs"]
    tokens = tokenize(rhs[0]) if rhs else []
    if tokens and any(t[1] in LOGIC_OPS for t in tokens):
        return "control"
    return "data"


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
ENABLE = re.compile(r"(^|_)(en|enable|valid|ready|push|pop|start|fire|grant|req|take|we|wen|"
                    r"ren|clr|clear|kill|flush|allow|hit|go)\d*(_[qdio])?$", re.I)
SWAP = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
BOUNDARY = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}


def region_tokens(code, region):
    start, end, _ = region
    tokens = tokenize(code[start:end]) or []
    return [(kind, text, s + start, e + start) for kind, text, s, e in tokens]


def groups(tokens):
    """Token lists of each nesting level: the region itself and every bracket pair."""
    found = []
    stack = [(None, [])]
    for index, token in enumerate(tokens):
        if token[1] in OPEN:
            stack[-1][1].append(index)
            stack.append((index, []))
        elif token[1] in OPEN.values():
            if len(stack) == 1:
                return []
            opener, members = stack.pop()
            found.append((opener, index, members))
            stack[-1][1].append(index)
        else:
            stack[-1][1].append(index)
    if len(stack) != 1:
        return []
    found.append((None, len(tokens), stack[0][1]))
    return found


def signal_index(inner):
    """An index held in a signal, not a part-select, constant or bare loop index."""
    if any(t[1] in (":", "+:", "-:") for t in inner):
        return False
    if len(inner) == 1 and (inner[0][0] == "num" or len(inner[0][1]) <= 2 or
                            inner[0][1].isupper()):
        return False
    return True


def term_drops(code, tokens, operators, blockers):
    sites = []
    for opener, closer, members in groups(tokens):
        if opener is not None and tokens[opener][1] != "(":
            continue
        level = [tokens[i][1] for i in members]
        if "," in level or any(b in level for b in blockers):
            continue
        splits = [i for i in members
                  if tokens[i][1] in operators and i > 0 and is_operand_end(tokens[i - 1])]
        if not splits:
            continue
        first = opener + 1 if opener is not None else 0
        last = closer - 1
        bounds = [first] + [i + 1 for i in splits]
        ends = [i - 1 for i in splits] + [last]
        for term in range(len(bounds)):
            if term == 0:
                start, end = tokens[bounds[0]][2], tokens[bounds[1]][2]
            else:
                start, end = tokens[ends[term - 1]][3], tokens[ends[term]][3]
            sites.append(splice(code, start, end, ""))
    return sites


def mutations(code, regions, lhs):
    """Every operator that applies to the line, with its mutated lines."""
    found = {}

    def add(name, text):
        if text != code:
            found.setdefault(name, [])
            if text not in found[name]:
                found[name].append(text)

    for region in regions:
        start, end, role = region
        tokens = region_tokens(code, region)
        if not tokens:
            continue

        if role == "lhs":
            for opener, closer, _ in groups(tokens):
                if opener is None or tokens[opener][1] != "[" or closer - opener < 2:
                    continue
                inner = tokens[opener + 1:closer]
                if signal_index(inner):
                    add("off_by_one_index", splice(code, inner[-1][3], inner[-1][3], " + 1"))
            continue

        if role == "cond":
            add("invert_condition", splice(code, start, end, f"!({code[start:end]})"))
            if len(tokens) <= 6 and ENABLE.search(leaf_name(code[start:end])) and \
                    tokens[0][1] != "!":
                add("force_low", splice(code, start, end, "1'b0"))

        selects = set()
        for opener, closer, members in groups(tokens):
            if opener is not None and tokens[opener][1] == "[" and \
                    any(tokens[i][1] in (":", "+:", "-:") for i in members):
                selects.update(range(opener, closer))

        for index, (kind, text, s, e) in enumerate(tokens):
            before = tokens[index - 1] if index > 0 else None
            after = tokens[index + 1] if index + 1 < len(tokens) else None
            binary = before is not None and is_operand_end(before)
            if text == "&&":
                add("and_to_or", splice(code, s, e, "||"))
            elif text == "||":
                add("or_to_and", splice(code, s, e, "&&"))
            elif text == "==":
                add("eq_to_ne", splice(code, s, e, "!="))
            elif text == "!=":
                add("ne_to_eq", splice(code, s, e, "=="))
            elif text in BOUNDARY and binary:
                add("relational_boundary", splice(code, s, e, BOUNDARY[text]))
            elif text in SWAP:
                add("swap_constant", splice(code, s, e, SWAP[text]))
            elif text in ("!", "~") and after is not None:
                add("drop_invert", splice(code, s, after[2], ""))
            elif text in ("&", "|") and binary:
                add("bitwise_swap", splice(code, s, e, "|" if text == "&" else "&"))
            elif text in ("+", "-") and binary and after is not None and index not in selects:
                if ONE.match(after[1]):
                    add("increment_sign", splice(code, s, e, "-" if text == "+" else "+"))
                    if text == "+":
                        add("drop_increment", splice(code, before[3], after[3], ""))
                else:
                    add("add_sub_swap", splice(code, s, e, "-" if text == "+" else "+"))

        for text in term_drops(code, tokens, ("||", "|"), ("?",)):
            add("drop_or_term", text)
        for text in term_drops(code, tokens, ("&&", "&"), ("?", "||", "|", "^", "~^")):
            add("drop_and_term", text)

        for opener, closer, members in groups(tokens):
            if opener is None or tokens[opener][1] != "[" or closer - opener < 2:
                continue
            if opener == 0 or not is_operand_end(tokens[opener - 1]):
                continue
            inner = tokens[opener + 1:closer]
            if signal_index(inner):
                add("off_by_one_index", splice(code, inner[-1][3], inner[-1][3], " + 1"))

        if role == "rhs":
            level = [tokens[i] for i in groups(tokens)[-1][2]]
            marks = [t for t in level if t[1] == "?"]
            if marks and level[0][1] != "?":
                condition = code[start:marks[0][2]].rstrip()
                add("invert_condition", splice(code, start, start + len(condition),
                                               f"!({condition})"))
            name = leaf_name(lhs)
            if name and ENABLE.search(name) and code[start:end] not in SWAP:
                add("force_low", splice(code, start, end, "'0"))

    return found


OPERATORS = ["invert_condition", "and_to_or", "or_to_and", "eq_to_ne", "ne_to_eq",
             "relational_boundary", "increment_sign", "drop_increment", "swap_constant",
             "drop_or_term", "drop_and_term", "force_low", "off_by_one_index", "drop_invert",
             "bitwise_swap", "add_sub_swap"]


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    for unit, stems in UNITS.items():
        if stem in stems:
            return unit
    return None


def candidates(root):
    found = []
    for pattern in SOURCE_GLOBS:
        for path in sorted(glob.glob(os.path.join(root, pattern))):
            relative = os.path.relpath(path, root)
            unit = unit_of(relative)
            if unit is None:
                continue
            in_comment = False
            with open(path, encoding="utf-8") as handle:
                for number, raw in enumerate(handle, 1):
                    line = raw.rstrip("\n")
                    if in_comment:
                        in_comment = "*/" not in line
                        continue
                    if line.lstrip().startswith("/*"):
                        in_comment = "*/" not in line
                        continue
                    if "\t" in line:
                        continue
                    stripped = line.strip()
                    code = stripped.split("//", 1)[0].rstrip()
                    comment = stripped[len(code):]
                    parsed = parse_statement(code)
                    if not parsed:
                        continue
                    regions, lhs = parsed
                    options = mutations(code, regions, lhs)
                    if not options:
                        continue
                    found.append({
                        "unit": unit, "file": relative, "line": number,
                        "class": classify(code, regions, lhs), "old": stripped,
                        "options": {name: [text + comment for text in texts]
                                    for name, texts in options.items()},
                    })
    return found


# -----------------------------------------------------------------------------
# Test choice
# -----------------------------------------------------------------------------
# First match wins: unit, pattern on the file and line, top-level test.
TOP_TESTS = [
    ("csr",         r"issue_en|enable",            "issue_enable"),
    ("csr",         r".",                          "apb_regs"),
    ("fault_queue", r"full|ready|count",           "fault_queue_full"),
    ("fault_queue", r".",                          "random_faults"),
    ("dispatch",    r"tag|load_tags",              "tags_exhausted"),
    ("dispatch",    r"load|lsu",                   "random_loads"),
    ("dispatch",    r".",                          "random_dense"),
    ("lifecycle",   r"barrier|bar\b",              "barrier_store_order"),
    ("lifecycle",   r"exit|outstanding",           "exit_loads_outstanding"),
    ("lifecycle",   r"fault|halt",                 "random_faults"),
    ("lifecycle",   r"rst|reset",                  "reset_mid"),
    ("lifecycle",   r".",                          "random_mix"),
    ("front",       r"error|err\b",                "fetch_error"),
    ("front",       r"illegal",                    "illegal_opcode"),
    ("front",       r"predicate|guard|pred",       "cmp_guard"),
    ("front",       r".",                          "random_dense"),
    ("writeback",   r"fwd|forward",                "forward_full_partial"),
    ("writeback",   r"chain|acc",                  "accumulate_chain"),
    ("writeback",   r"load|ld",                    "random_loads"),
    ("writeback",   r".",                          "random_dense"),
    ("rf",          r"bank|group",                 "bank_collision"),
    ("rf",          r".",                          "random_mix"),
    ("opc",         r".",                          "bank_collision"),
    ("scoreboard",  r".",                          "dep_pair"),
    ("pool",        r".",                          "random_mix"),
    ("issue",       r".",                          "random_mix"),
]
SECOND_SCHED = re.compile(r"NUM_SCHED|SCHED|sched|\[1\]|second|half", re.I)


def unit_benches(root):
    """RTL files each unit testbench compiles as its design."""
    benches = {}
    for listing in sorted(glob.glob(os.path.join(root, "dv/unit/*/*.f"))):
        bench = os.path.basename(os.path.dirname(listing))
        with open(listing, encoding="utf-8") as handle:
            for raw in handle:
                path = raw.strip()
                if path.startswith(("rtl/core/", "rtl/ram/")):
                    benches.setdefault(path, bench)
    return benches


def choose_test(row, benches, tests):
    if row["file"] in benches:
        return f"unit {benches[row['file']]}"
    text = f"{row['file']} {row['old']}"
    for unit, pattern, test in TOP_TESTS:
        if unit == row["unit"] and re.search(pattern, text, re.I):
            variant = "b" if SECOND_SCHED.search(row["old"]) else "a"
            seeds = sorted(int(s) for name, v, s, _ in tests if name == test and v == variant)
            if not seeds:
                sys.exit(f"test {test} variant {variant} is not in the test list")
            return f"{test} {variant} {seeds[0]}"
    sys.exit(f"no test for unit {row['unit']}")


# -----------------------------------------------------------------------------
# Random draw
# -----------------------------------------------------------------------------
class Shuffler:
    """Runs shuf with a random source expanded from the seed and a label per draw."""

    def __init__(self, seed_text, folder):
        self.seed = seed_text
        self.folder = folder

    def shuffle(self, label, items):
        if len(items) < 2:
            return list(items)
        digest = hashlib.sha256(f"{self.seed}\n{label}".encode()).hexdigest()
        source = os.path.join(self.folder, digest)
        with open(source, "wb") as handle:
            for counter in range(8192):
                handle.write(hashlib.sha256(f"{digest}:{counter}".encode()).digest())
        result = subprocess.run(["shuf", f"--random-source={source}"], check=True,
                                input="\n".join(items) + "\n", capture_output=True, text=True)
        order = result.stdout.splitlines()
        if sorted(order) != sorted(items):
            sys.exit("shuf returned a different set of items")
        return order


def quotas(available, count):
    """Rows per unit and class: even over units, half of them control."""
    units = sorted(available)
    totals = {u: sum(available[u].values()) for u in units}
    share = {u: 0 for u in units}
    left = count
    while left > 0:
        open_units = [u for u in units if share[u] < totals[u]]
        if not open_units:
            sys.exit(f"only {sum(totals.values())} candidate lines for {count} rows")
        open_units.sort(key=lambda u: (share[u], -totals[u], u))
        share[open_units[0]] += 1
        left -= 1

    plan = {}
    control_target = count // 2
    odd = 0
    for unit in units:
        control = share[unit] // 2
        if share[unit] % 2:
            control += 1 - odd
            odd = 1 - odd
        control = max(min(control, available[unit]["control"]),
                      share[unit] - available[unit]["data"])
        plan[unit] = {"control": control, "data": share[unit] - control}
    control_total = sum(p["control"] for p in plan.values())

    # Move rows between classes where a unit has room, until half are control
    def balance(give, take):
        nonlocal control_total
        for unit in units:
            if control_total == control_target:
                return
            if plan[unit][give] > 0 and plan[unit][take] < available[unit][take]:
                plan[unit][give] -= 1
                plan[unit][take] += 1
                control_total += 1 if take == "control" else -1

    while control_total != control_target:
        before = control_total
        if control_total < control_target:
            balance("data", "control")
        else:
            balance("control", "data")
        if control_total == before:
            break
    return plan


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{path}: header row is not {' '.join(COLUMNS)}")
    for line in lines[1:]:
        if line:
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--root", default=".", help="repository to draw from")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed-file", default="dv/mutants/seed")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="", help="comma-separated units for this draw")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list-candidates", action="store_true")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table) if not os.path.isabs(args.table) else args.table
    seed_file = args.seed_file if os.path.isabs(args.seed_file) else \
        os.path.join(root, args.seed_file)

    # Existing table
    existing = []
    if os.path.exists(table):
        if not args.append:
            sys.exit(f"{table} exists: a later draw must use --append")
        existing = read_table(table)
    elif args.append:
        sys.exit(f"{table} does not exist: the first draw is made without --append")

    # Candidates
    pool = candidates(root)
    if args.list_candidates:
        for item in pool:
            print(f"{item['unit']:12} {item['class']:8} {item['file']}:{item['line']:<4} "
                  f"{','.join(sorted(item['options']))}  {item['old']}")
        return 0
    taken = {(row["file"], row["old"]) for row in existing}
    taken |= {(row["file"], row["line"]) for row in existing}
    pool = [c for c in pool
            if (c["file"], c["old"]) not in taken and (c["file"], str(c["line"])) not in taken]
    units = [u for u in args.units.split(",") if u] or sorted(UNITS)
    unknown = set(units) - set(UNITS)
    if unknown:
        sys.exit(f"unknown units: {' '.join(sorted(unknown))}")
    pool = [c for c in pool if c["unit"] in units]

    available = {u: {"control": 0, "data": 0} for u in units}
    for item in pool:
        available[item["unit"]][item["class"]] += 1
    available = {u: n for u, n in available.items() if sum(n.values())}
    plan = quotas(available, args.count)

    with open(seed_file, encoding="utf-8") as handle:
        seed_text = handle.read().strip()
    if not seed_text:
        sys.exit(f"{seed_file} is empty")
    tests = read_list(os.path.join(root, "dv/tb/tests.txt"))
    benches = unit_benches(root)
    draw_number = len({row["id"] for row in existing})

    # Draw
    rows = []
    with tempfile.TemporaryDirectory() as folder:
        shuffler = Shuffler(seed_text, folder)
        for unit in sorted(plan):
            for kind in ("control", "data"):
                wanted = plan[unit][kind]
                if wanted == 0:
                    continue
                lines = {f"{c['file']}:{c['line']}": c for c in pool
                         if c["unit"] == unit and c["class"] == kind}
                label = f"{draw_number}/{unit}/{kind}"
                picked = shuffler.shuffle(label, sorted(lines))[:wanted]
                for key in sorted(picked, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))):
                    item = lines[key]
                    names = [n for n in OPERATORS if n in item["options"]]
                    operator = shuffler.shuffle(f"{label}/{key}/operator", names)[0]
                    sites = item["options"][operator]
                    new = shuffler.shuffle(f"{label}/{key}/{operator}", sites)[0]
                    rows.append({"unit": unit, "file": item["file"], "line": str(item["line"]),
                                 "class": kind, "operator": operator, "old": item["old"],
                                 "new": new, "status": "drawn"})

    # Ids and tests
    last = max([int(r["id"][1:]) for r in existing] or [0])
    for offset, row in enumerate(rows, 1):
        row["id"] = f"m{last + offset:03d}"
        row["test"] = choose_test(row, benches, tests)

    # Table
    shuf_version = subprocess.run(["shuf", "--version"], check=True, capture_output=True,
                                  text=True).stdout.splitlines()[0]
    os.makedirs(os.path.dirname(table) or ".", exist_ok=True)
    with open(table, "a" if existing else "x", encoding="utf-8") as handle:
        if not existing:
            handle.write(HEADER)
            handle.write(f"# Seed file {os.path.relpath(seed_file, root)}, {shuf_version}.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")

    control = sum(r["class"] == "control" for r in rows)
    print(f"{len(rows)} rows drawn ({control} control, {len(rows) - control} data) into {table}")
    for row in rows:
        print(f"  {row['id']} {row['unit']:11} {row['class']:7} {row['operator']:19} "
              f"{row['file']}:{row['line']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
