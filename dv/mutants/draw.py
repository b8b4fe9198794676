#!/usr/bin/env python3
# ============================================================================
# draw.py : one-time draw of the mutant table
# ============================================================================

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

# ----------------------------------------------------------------------------
# Draw settings
# ----------------------------------------------------------------------------
ROOT        = pathlib.Path(__file__).resolve().parents[2]
TABLE       = ROOT / "dv" / "mutants" / "table.tsv"
SEED        = 20261220
TOTAL       = 30
UNIT_MIN    = 2
STREAM_SIZE = 1 << 16

# Unit, its files and the unit test that runs them
UNITS = [
    ("queue_ctrl",   ["nb_lsu_queue_ctrl.v"],                         "queue_ctrl"),
    ("agu",          ["nb_lsu_agu.v"],                                "load_pipe"),
    ("store_queue",  ["nb_lsu_store_queue.v", "nb_lsu_sq_address_pipe.v", "nb_lsu_sq_search.v"], "store_queue"),
    ("load_pipe",    ["nb_lsu_load_pipe.v", "nb_lsu_load_pipe_addr.v", "nb_lsu_load_pipe_merge.v"], "load_pipe"),
    ("load_queue",   ["nb_lsu_load_queue.v", "nb_lsu_load_queue_entries.v", "nb_lsu_load_queue_issue.v",
                      "nb_lsu_load_queue_order.v", "nb_lsu_load_queue_window.v",
                      "nb_lsu_load_queue_values.v", "nb_lsu_load_queue_head.v"], "load_queue"),
    ("store_sets",   ["nb_lsu_store_sets.v"],                         "store_sets"),
    ("replay",       ["nb_lsu_replay.v", "nb_lsu_replay_filter.v", "nb_lsu_replay_cmp.v"], "replay"),
    ("store_buffer", ["nb_lsu_store_buffer.v", "nb_lsu_sb_write.v", "nb_lsu_sb_search.v",
                      "nb_lsu_head_ops.v"], "store_buffer"),
    ("regs",         ["nb_lsu_regs.v"],                               "regs"),
]

HEADER = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Later draws add rows for a named feature. Each part names its unit, its
# files, a pattern that a drawn line must contain and its number of rows.
ADDITIONS = {
    "address_check": [
        ("table_write", "replay",      ["nb_lsu_store_window.v"],     r"tbl_|gran|wr_en", 2),
        ("bound",       "store_queue", ["nb_lsu_sq_search.v"],        r"bound|oldest", 2),
        ("split_merge", "load_pipe",   ["nb_lsu_load_pipe_merge.v"],  r"bound", 2),
        ("last_pass",   "store_queue", ["nb_lsu_sq_address_pipe.v"],  r"resolves|last", 2),
        ("wrap",        "replay",      ["nb_lsu_store_window.v"],     r"seq_wrap|seq_reg", 2),
    ],
}

# ----------------------------------------------------------------------------
# Line filter and classes
# ----------------------------------------------------------------------------
SKIP_START = re.compile(
    r"^(localparam|parameter|input|output|inout|integer|genvar|function|endfunction|"
    r"module|endmodule|`|for\s*\(|.*\bfor\s*\()")
DECLARATION = re.compile(r"^(wire|reg)\b")

CONTROL_WORDS = {
    "valid", "state", "ptr", "head", "tail", "ready", "enable", "en", "req", "ack",
    "grant", "stall", "busy", "pend", "pending", "full", "empty", "flush", "kill",
    "squash", "fire", "done", "wait", "wake", "issue", "alloc", "commit", "cmt",
    "retire", "count", "cnt", "free", "live", "allowed", "hold", "lock", "idle",
    "start", "drain", "accept", "take", "go", "park", "parked", "cancel", "hit",
    "miss", "retry", "replay", "phase", "access", "mode", "switch", "written",
    "select", "sel", "turn", "oldest", "older", "younger", "age", "order", "ordered",
    "rst", "reset", "fault", "cross", "split", "exec", "sweep", "abandon", "mine",
    "drained", "pready", "want", "pass", "inc", "clear",
}


def identifier_words(code):
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", code):
        words |= set(name.lower().split("_"))
    return words


def assignment_target(code):
    """Left side of the line's assignment, or None."""
    depth = 0
    for i, ch in enumerate(code):
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif ch == "=" and depth == 0:
            if code[i + 1:i + 2] == "=" or code[i - 1:i] in ("=", "!", ">"):
                continue
            left = code[:i - 1] if code[i - 1:i] == "<" else code[:i]
            left = re.sub(r"\[[^\]]*\]", " ", left)
            return re.sub(r"^\s*(assign|wire|reg)\b", " ", left)
    return None


DATA_WORDS = {
    "addr", "data", "mask", "value", "val", "byte", "bytes", "size", "offset", "off",
    "line", "tag", "tags", "epoch", "epochs", "cause", "va", "pa", "vaddr", "paddr",
    "sum", "dist", "shift", "joined", "wdata", "rdata", "prdata", "pwdata", "code",
    "bits", "kind", "prem", "raw", "match", "changed", "wrap", "idx", "index", "ssid",
    "pc", "hash", "mshr", "merged", "word", "amo", "result", "period",
}
NAME_SUFFIXES = {"reg", "next", "q", "d", "r"}


def target_class(left):
    """Class of an assigned name, judged first by its last word."""
    names = re.findall(r"[A-Za-z_]\w*", left)
    if not names:
        return None
    words = [w for w in names[-1].lower().split("_") if w not in NAME_SUFFIXES]
    if words and words[-1] in CONTROL_WORDS:
        return "control"
    if words and words[-1] in DATA_WORDS:
        return "data"
    if set(words) & CONTROL_WORDS:
        return "control"
    return "data"


def statement_class(code):
    """Conditions are control; assignments go by their target."""
    if re.match(r"^(end\s+)?(else\s+)?if\b|^case\b", code):
        return "control"
    target = assignment_target(code)
    if target is not None:
        return target_class(target)
    return "control" if identifier_words(code) & CONTROL_WORDS else "data"


# ----------------------------------------------------------------------------
# Operators, in order of preference
# ----------------------------------------------------------------------------
def mask_ranges(code):
    """Blank part-selects, replication counts and string bodies, keeping columns."""
    chars = list(code)
    start = []
    for i, ch in enumerate(code):
        if ch == "[":
            start.append(i)
        elif ch == "]" and start:
            j = start.pop()
            inner = code[j + 1:i]
            if ":" in inner:
                for k in range(j + 1, i):
                    chars[k] = " "
    masked = "".join(chars)
    for match in re.finditer(r"\{\s*\([^{}]*\)\s*\{", masked):
        for k in range(match.start() + 1, match.end() - 1):
            chars[k] = " "
    return "".join(chars)


def paren_depth(code, index):
    return code[:index].count("(") - code[:index].count(")")


def operand_before(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def find_swap(pattern, replacement, need_depth=False, binary=False):
    regex = re.compile(pattern)

    def apply(code, masked):
        for match in regex.finditer(masked):
            if need_depth and paren_depth(masked, match.start()) <= 0:
                continue
            if binary and not operand_before(masked, match.start()):
                continue
            return code[:match.start()] + replacement(match.group(0)) + code[match.end():]
        return None

    return apply


def invert_if(code, masked):
    match = re.search(r"\bif\s*\(", masked)
    if not match:
        return None
    open_at = match.end() - 1
    depth = 0
    for i in range(open_at, len(masked)):
        if masked[i] == "(":
            depth += 1
        elif masked[i] == ")":
            depth -= 1
            if depth == 0:
                return code[:open_at + 1] + "!(" + code[open_at + 1:i] + ")" + code[i:]
    return None


OPERATORS = [
    ("==",     find_swap(r"==", lambda s: "!=")),
    ("!=",     find_swap(r"!=", lambda s: "==")),
    ("&&",     find_swap(r"&&", lambda s: "||")),
    ("||",     find_swap(r"\|\|", lambda s: "&&")),
    ("<",      find_swap(r"(?<![<])<(?![<=])", lambda s: "<=")),
    ("<=",     find_swap(r"(?<![<])<=", lambda s: "<", need_depth=True)),
    (">",      find_swap(r"(?<![>=])>(?![>=])", lambda s: ">=")),
    (">=",     find_swap(r"(?<![>])>=", lambda s: ">")),
    ("+ 1",    find_swap(r"\+\s*(?:\d*'[bdh])?1\b", lambda s: s.replace("+", "-", 1))),
    ("- 1",    find_swap(r"-\s*(?:\d*'[bdh])?1\b", lambda s: s.replace("-", "+", 1))),
    ("&",      find_swap(r"(?<![&~])&(?![&])", lambda s: "|", binary=True)),
    ("|",      find_swap(r"(?<![|~])\|(?![|])", lambda s: "&", binary=True)),
    ("1'b1",   find_swap(r"\b1'b1\b", lambda s: "1'b0")),
    ("1'b0",   find_swap(r"\b1'b0\b", lambda s: "1'b1")),
    ("drop !", find_swap(r"!(?!=)", lambda s: "")),
    ("drop ~", find_swap(r"~(?![&|^])", lambda s: "")),
    ("if",     invert_if),
]


def mutate(code):
    masked = mask_ranges(code)
    for name, apply in OPERATORS:
        new = apply(code, masked)
        if new is not None and new != code:
            return name, new
    return None


# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------
def candidates(file_name):
    rows = []
    path = ROOT / "rtl" / file_name
    kind = "data"
    continued = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        code = stripped.split("//", 1)[0].rstrip()
        if not code:
            continue

        # a continued statement keeps the class of its first line
        if not continued:
            kind = statement_class(code)
        continued = not re.search(r"(;|\bbegin|\bend\w*|\belse)$", code) and \
            not code.startswith("always")

        if SKIP_START.match(code):
            continue
        if DECLARATION.match(code) and "=" not in code:
            continue
        if "unused" in code:
            continue
        result = mutate(code)
        if result is None:
            continue
        rows.append((file_name, number, kind, stripped, result[1] + stripped[len(code):]))
    return rows


def allocate(sizes):
    """Shares of TOTAL by size, at least UNIT_MIN each, by largest remainder."""
    total_size = sum(sizes.values())
    exact = {unit: TOTAL * size / total_size for unit, size in sizes.items()}
    counts = {unit: max(UNIT_MIN, int(share)) for unit, share in exact.items()}
    order = sorted(exact, key=lambda unit: exact[unit] - int(exact[unit]), reverse=True)
    while sum(counts.values()) < TOTAL:
        for unit in order:
            if sum(counts.values()) < TOTAL:
                counts[unit] += 1
    while sum(counts.values()) > TOTAL:
        for unit in reversed(order):
            if counts[unit] > UNIT_MIN and sum(counts.values()) > TOTAL:
                counts[unit] -= 1
    return counts


def random_stream(label):
    """Byte stream for shuf, fixed by the seed and the pool name."""
    data = bytearray()
    block = 0
    while len(data) < STREAM_SIZE:
        data += hashlib.sha256(f"{SEED}:{label}:{block}".encode()).digest()
        block += 1
    return bytes(data)


def shuffle_pick(pool, count, label, work):
    source = pathlib.Path(work) / f"{label}.bin"
    source.write_bytes(random_stream(label))
    keys = [f"{row[0]}:{row[1]}" for row in pool]
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()
    return [row for row in pool if f"{row[0]}:{row[1]}" in picked]


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def add_feature(name, table):
    """Append the rows of one feature draw, half control where the pool allows."""
    existing = table.read_text().splitlines()
    before = TOTAL
    for other in ADDITIONS:
        if other == name:
            break
        before += sum(part[4] for part in ADDITIONS[other])
    if len(existing) - 1 != before:
        sys.exit(f"{table.name} has {len(existing) - 1} rows, and {name} is drawn once after {before}")
    used = {(line.split("\t")[2], line.split("\t")[5]) for line in existing[1:]}
    units = {unit: test for unit, _, test in UNITS}
    rows = []
    with tempfile.TemporaryDirectory() as work:
        for part, unit, files, pattern, count in ADDITIONS[name]:
            pool = [row for f in files for row in candidates(f)
                    if re.search(pattern, row[3]) and (f"rtl/{row[0]}", row[3]) not in used]
            picked = []
            for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
                kind_pool = [row for row in pool if row[2] == kind]
                picked += shuffle_pick(kind_pool, min(share, len(kind_pool)), f"{name}.{part}.{kind}", work)
            rest = [row for row in pool if row not in picked]
            if len(picked) < count:
                picked += shuffle_pick(rest, count - len(picked), f"{name}.{part}.any", work)
            if len(picked) < count:
                sys.exit(f"{part}: {len(pool)} lines for {count} mutants")
            rows += [(unit, units[unit]) + row for row in picked]
    start = len(existing)
    lines = list(existing)
    for index, (unit, test, file_name, number, kind, old, new) in enumerate(rows, start=start):
        lines.append("\t".join([f"m{index:02d}", unit, f"rtl/{file_name}", str(number),
                                 kind, old, new, f"unit.{test}"]))
    table.write_text("\n".join(lines) + "\n")
    print(f"{len(rows)} rows of {name} added to {table.name}")


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant lines once.")
    parser.add_argument("--out", type=pathlib.Path, default=TABLE)
    parser.add_argument("--force", action="store_true", help="replace an existing table")
    parser.add_argument("--add", choices=sorted(ADDITIONS), help="append the rows of a feature")
    args = parser.parse_args()
    if args.add:
        add_feature(args.add, args.out)
        return
    if args.out.exists() and not args.force:
        sys.exit(f"{args.out.name} exists, and the draw is made once")

    sizes = {unit: sum(len((ROOT / "rtl" / f).read_text().splitlines()) for f in files)
             for unit, files, _ in UNITS}
    counts = allocate(sizes)

    # control share per unit, the odd ones alternating so the total is half
    control = {}
    odd_turn = 0
    for unit, _, _ in UNITS:
        control[unit] = counts[unit] // 2
        if counts[unit] % 2:
            control[unit] += 1 - odd_turn
            odd_turn ^= 1

    rows = []
    with tempfile.TemporaryDirectory() as work:
        for unit, files, test in UNITS:
            pool = [row for f in files for row in candidates(f)]
            for kind, count in (("control", control[unit]), ("data", counts[unit] - control[unit])):
                kind_pool = [row for row in pool if row[2] == kind]
                if len(kind_pool) < count:
                    sys.exit(f"{unit}: {len(kind_pool)} {kind} lines for {count} mutants")
                for row in shuffle_pick(kind_pool, count, f"{unit}.{kind}", work):
                    rows.append((unit, test) + row)

    rows.sort(key=lambda row: ([u for u, _, _ in UNITS].index(row[0]), row[2], row[3]))
    lines = ["\t".join(HEADER)]
    for index, (unit, test, file_name, number, kind, old, new) in enumerate(rows, start=1):
        lines.append("\t".join([f"m{index:02d}", unit, f"rtl/{file_name}", str(number),
                                kind, old, new, f"unit.{test}"]))
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(rows)} rows written to {args.out.name}")


if __name__ == "__main__":
    main()
