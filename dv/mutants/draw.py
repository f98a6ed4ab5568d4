#!/usr/bin/env python3
# =============================================================================
# draw.py : draw unit mutants into mutants.tsv
# =============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = ["axi", "pipe", "data", "trk", "vb", "snp", "chan"]

HEADER = [
    "# Deliberate test bugs (mutants). Each row is one fault planted in a copy",
    "# of the RTL by dv/mutants/run.sh to check that the named test catches it.",
    "# Rows are only added. A row is removed only when it no longer builds or",
    "# its line is gone from the source, and a later draw refills the table.",
]
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test"]

# =============================================================================
# Fault operators
# =============================================================================

OPERATORS = [
    ("eq_ne", r" == ", " != "),
    ("ne_eq", r" != ", " == "),
    ("and_or", r" && ", " || "),
    ("or_and", r" \|\| ", " && "),
    ("one_zero", r"1'b1", "1'b0"),
    ("zero_one", r"1'b0", "1'b1"),
    ("inc_dec", r"\+ 1\b", "- 1"),
    ("lt_le", r" < ", " <= "),
    ("ge_gt", r" >= ", " > "),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("swap_ternary", r"\? ([^?:;,]+?) : ([^?:;,]+?)(?=;|,|\)$)", None),
]

CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|==|!=| < | >= ")
DATA = re.compile(r"data|addr|\bbe\b|_be\b|mask|tag|way|line|len|left|ptr|"
                  r"count|age|opcode|cqid|idx|half|set\b")
TARGET = re.compile(r"^\s*(assign\s+)?([\w.\[\]:+' -]+?)\s*<?=[^=]")
SKIP = re.compile(
    r"^\s*(localparam|parameter|typedef|import|input|output|logic|genvar|"
    r"for\s*\(|`include|function|end|module)\b")
FLAG = re.compile(r"valid|ready|state|open|busy|done|hit|unique|taken|stall|"
                  r"err|gnt|req|push|pop|fire|left|_we\b|_ce\b")


def kind_of(code):
    if re.match(r"^\s*(end\s+)?(else\s+)?(if|case)\b", code):
        return "control"
    target = TARGET.match(code)
    if target:
        name = re.sub(r"\[[^]]*\]", "", target.group(2))
        data = DATA.search(name) and not FLAG.search(name)
        return "data" if data else "control"
    return "control" if CONTROL.search(code) else "data"


def mutate(code, op):
    name, pattern, replacement = op
    if name == "swap_ternary":
        return re.sub(pattern, lambda m: f"? {m.group(2)} : {m.group(1)}", code,
                      count=1)
    return re.sub(pattern, replacement, code, count=1)


# =============================================================================
# Candidate lines
# =============================================================================

def candidates(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join("rtl", unit, name)
        depth = 0
        with open(os.path.join(ROOT, path)) as source:
            lines = source.read().split("\n")
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            # assertions and checks are not mutated
            if depth > 0 or re.search(r"`HWD_|\$fatal|\$error|\bassert\b", code):
                depth = max(0, depth + code.count("(") - code.count(")"))
                continue
            if not code.strip() or SKIP.match(code) or "rst_ni" in code:
                continue
            if [t.strip() for t in lines].count(text.strip()) != 1:
                continue
            ops = [op for op in OPERATORS if mutate(code, op) != code]
            if ops:
                found.append((kind_of(code), path, number, text, ops))
    return found


# =============================================================================
# Seeded shuffle
# =============================================================================

def shuffled(items, seed):
    stream = b"".join(
        hashlib.sha256(f"{seed}:{block}".encode()).digest()
        for block in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input="\n".join(str(i) for i in range(len(items))) + "\n",
            capture_output=True, text=True, check=True)
    return [items[int(i)] for i in result.stdout.split()]


def test_for(unit, text):
    lower = text.lower()
    if unit == "trk":
        for key, test in [("chain", "chain"), ("park", "park"),
                          ("resend", "resend"), ("rs_", "resend"),
                          ("err", "errors"), ("vb", "vb_wait"),
                          ("inrange", "inrange")]:
            if key in lower:
                return f"trk:{test}:1"
        return "trk:random:1"
    if unit == "snp":
        for key, test in [("backlog", "backlog"), ("park", "park8"),
                          ("vb", "victim"), ("victim", "victim"),
                          ("dup", "dup"), ("sdb", "sdb"), ("dbuf", "sdb")]:
            if key in lower:
                return f"snp:{test}:1"
        return "snp:random:1"
    return "top:coh_random:1"


# =============================================================================
# Draw
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="1")
    parser.add_argument("--add", type=int, default=30)
    args = parser.parse_args()

    rows = []
    draws = []
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            lines = table.read().split("\n")
        rows = [line.split("\t") for line in lines
                if line.strip() and not line.startswith("#")][1:]
        draws = [line for line in lines
                 if line.startswith("#") and line not in HEADER]
    taken = {(row[1], row[3]) for row in rows}

    pools = {}
    for unit in UNITS:
        for kind, path, number, text, ops in candidates(unit):
            if (path, text.strip()) not in taken:
                pools.setdefault((kind, unit), []).append((path, number, text, ops))
    for key in pools:
        pools[key] = shuffled(pools[key], f"{args.seed}:{key[0]}:{key[1]}")

    # alternate control and data, and take the units in turn within each
    picks = []
    turn = {"control": 0, "data": 0}
    while len(picks) < args.add and any(pools.values()):
        kind = "control" if len(picks) % 2 == 0 else "data"
        for _ in UNITS:
            unit = UNITS[turn[kind] % len(UNITS)]
            turn[kind] += 1
            if pools.get((kind, unit)):
                picks.append((unit, pools[(kind, unit)].pop(0)))
                break

    # ids of removed rows are never given again
    used = [int(row[0][1:]) for row in rows]
    used += [int(n) for line in draws for n in re.findall(r"\bm(\d+)\b", line)]
    next_id = 1 + max(used or [0])
    for unit, (path, number, text, ops) in picks:
        ident = f"m{next_id:03d}"
        op = shuffled(ops, f"{args.seed}:{ident}")[0]
        code = text.split("//")[0].rstrip()
        new = mutate(code, op) + text[len(code):]
        rows.append([ident, path, str(number), text.strip(), new.strip(), unit,
                     test_for(unit, text)])
        next_id += 1

    if picks:
        first = next_id - len(picks)
        span = (f"row m{first:03d}" if len(picks) == 1
                else f"rows m{first:03d} to m{next_id - 1:03d}")
        draws.append(f"# Draw {len([d for d in draws if d.startswith('# Draw')]) + 1}: "
                     f"seed {args.seed}, {span}")

    with open(TABLE, "w") as table:
        table.write("\n".join(HEADER + draws) + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(picks)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
