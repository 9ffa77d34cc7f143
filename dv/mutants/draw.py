#!/usr/bin/env python3
# ==============================================================================
# draw.py : draw mutant lines and their faults
# ==============================================================================
"""Draws RTL lines with shuf from a named random source and writes the table.

A first draw writes the table. A later draw (--add) appends rows for lines
not yet in it and never changes a row already there.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# ------------------------------------------------------------------------------
# Units and the tests that own them
# ------------------------------------------------------------------------------
UNIT_TESTS = {
    "chan": "unit-chan top-case-adapt_invalid_commit top-case-adapt_registers",
    "ksel": "unit-ksel-sim-16 unit-ksel-sim-8 unit-ksel-sim-4 unit-ksel-sim-2",
    "qrd": "unit-qrd",
    "stage": "unit-stage",
    "vec": "unit-vec",
}

UNIT_FILES = {
    "chan": ["dmd_regs_n0.sv", "dmd_regs_gain.sv", "dmd_regs_ctx.sv", "dmd_regs_adapt.sv", "dmd_regs.sv",
             "dmd_chin.sv",
             "dmd_chst.sv"],
    "ksel": ["dmd_merge.sv", "dmd_ksel.sv"],
    "qrd": ["dmd_cordic.sv", "dmd_qrd_front.sv", "dmd_qrd_delay.sv", "dmd_qrd_pe.sv",
            "dmd_qrd_out.sv", "dmd_qrd.sv"],
    "stage": ["dmd_sqr.sv", "dmd_candgen.sv", "dmd_kmult.sv", "dmd_klevel.sv", "dmd_kenum.sv",
              "dmd_zfl.sv", "dmd_psum.sv", "dmd_ked.sv", "dmd_kupd.sv", "dmd_slot_pair.sv",
              "dmd_stage.sv"],
    "vec": ["dmd_rot.sv", "dmd_apri.sv", "dmd_llr_min.sv", "dmd_llr.sv", "dmd_vin.sv",
            "dmd_vin_prior.sv", "dmd_vin_slot.sv", "dmd_out.sv"],
}

# Packages, the top level and the shared wrappers are not drawn from
SKIP_FILES = {"dmd_pkg.sv", "dmd_qrd_pkg.sv", "dmd_top.sv", "dmd_ram_1r1w.sv",
              "dmd_rst_sync.sv", "dmd_delay.sv"}

# ------------------------------------------------------------------------------
# Line classes
# ------------------------------------------------------------------------------
CONTROL_RE = re.compile(
    r"valid|ready|state|count|cnt|credit|commit|err|enable|_en\b|_en_|\ben_|tlast|"
    r"last|arm|_gen\b|\bgen\b|pending|busy|idle|full|empty|stall|hold|stale|drain|flush|"
    r"done|start|irq|ptr|fire|beat|phase|slot|clear|status|_ok\b|_wr\b|\bwr_|_rd\b|\brd_",
    re.IGNORECASE)

DECL_RE = re.compile(
    r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|input|output|"
    r"inout|module|endmodule|import|function|endfunction|task|endtask|always_ff|always_comb|"
    r"always_latch|initial|case|unique|priority|endcase|default|begin|end|for|foreach|"
    r"generate|endgenerate|package|endpackage|`|/\*|\*|\)|\(|\.|[a-z_][a-z0-9_]*_t\s|"
    r"[a-z_][a-z0-9_]*_e\s)")

OPERATORS = [
    "eq-ne", "ne-eq", "lt-le", "le-lt", "gt-ge", "ge-gt", "and-or", "or-and",
    "add-sub", "sub-add", "drop-not", "const-plus1", "bit-flip", "ternary-swap",
]


def region_of(code):
    """Returns (start, end) of the part of a line that may be mutated."""
    stripped = code.lstrip()
    indent = len(code) - len(stripped)
    if re.search(r"begin\s*:\s*g_", stripped):
        return None
    if re.match(r"if\s*\(!\s*rst_n\)", stripped) or re.match(r"end\s+else\s+if\s*\(!\s*rst_n", stripped):
        return None
    match = re.match(r"(end\s+else\s+)?if\s*\(", stripped)
    if match:
        depth = 1
        for index in range(indent + match.end(), len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                return indent + match.end(), index
        return indent + match.end(), len(code)
    if re.match(r"return\s", stripped):
        return indent + 7, len(code)
    if re.match(r"(&&|\|\||\+|-|\||&|\^)\s", stripped):
        return indent, len(code)
    if DECL_RE.match(stripped):
        return None
    match = re.match(r"assign\s+[^=]*?[^=!<>]=(?!=)", stripped)
    if match:
        return indent + match.end(), len(code)
    match = re.match(r"[A-Za-z_][\w\.\[\]\s:+\-*']*?(<=|(?<![=!<>])=(?!=))", stripped)
    if match:
        return indent + match.end(), len(code)
    return None


def bracket_depths(code):
    depth = []
    square = 0
    for char in code:
        if char == "[":
            square += 1
        depth.append(square)
        if char == "]":
            square -= 1
    return depth


def sites(code, start, end):
    """Lists every (operator, position, length, replacement) in code[start:end]."""
    text = code[start:end]
    found = []
    square = bracket_depths(code)

    # Index and part-select arithmetic is left alone, as it mostly fails to build
    def add(op, pos, length, new):
        if square[start + pos] == 0:
            found.append((op, start + pos, length, new))

    for match in re.finditer(r"(?<![=!<>])==(?!=)", text):
        add("eq-ne", match.start(), 2, "!=")
    for match in re.finditer(r"!=(?!=)", text):
        add("ne-eq", match.start(), 2, "==")
    for match in re.finditer(r"(?<![<=!>])<(?![<=])", text):
        add("lt-le", match.start(), 1, "<=")
    for match in re.finditer(r"(?<![<])<=", text):
        add("le-lt", match.start(), 2, "<")
    for match in re.finditer(r"(?<![>\-=])>(?![>=])", text):
        add("gt-ge", match.start(), 1, ">=")
    for match in re.finditer(r"(?<![>])>=", text):
        add("ge-gt", match.start(), 2, ">")
    for match in re.finditer(r"&&", text):
        add("and-or", match.start(), 2, "||")
    for match in re.finditer(r"\|\|", text):
        add("or-and", match.start(), 2, "&&")
    for match in re.finditer(r"(?<=[\w\)\]\s])(?<!\+)\+(?![+:=])", text):
        before = text[:match.start()].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]'"):
            add("add-sub", match.start(), 1, "-")
    for match in re.finditer(r"(?<=[\w\)\]\s])(?<!-)-(?![-:=>])", text):
        before = text[:match.start()].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]'"):
            add("sub-add", match.start(), 1, "+")
    for match in re.finditer(r"!(?!=)|~(?![\^&|])", text):
        add("drop-not", match.start(), 1, "")
    for match in re.finditer(r"(?<![\w'])(\d+)'([dDhH])([0-9a-fA-F_]+)\b", text):
        width = int(match.group(1))
        base = 10 if match.group(2) in "dD" else 16
        value = int(match.group(3).replace("_", ""), base) + 1
        if width > 1 and value < (1 << width) and square[start + match.start()] == 0:
            digits = str(value) if base == 10 else format(value, "x")
            add("const-plus1", match.start(), len(match.group(0)),
                f"{width}'{match.group(2)}{digits}")
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])(?!\s*\)')", text):
        if square[start + match.start()] == 0:
            add("const-plus1", match.start(), len(match.group(1)), str(int(match.group(1)) + 1))
    for match in re.finditer(r"1'b([01])\b", text):
        add("bit-flip", match.start(), 4, "1'b" + ("0" if match.group(1) == "1" else "1"))
    for match in re.finditer(r"(?<![\w\d])'([01])\b", text):
        add("bit-flip", match.start(), 2, "'" + ("0" if match.group(1) == "1" else "1"))
    swap = ternary_swap(text)
    if swap is not None:
        found.append(("ternary-swap", start, len(text), swap))
    return found


def ternary_swap(text):
    """Swaps the two results of the one top-level ternary that ends the statement."""
    if not text.rstrip().endswith(";"):
        return None
    body = text.rstrip()[:-1]
    depth = 0
    question = []
    colon = []
    for index, char in enumerate(body):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "?":
            question.append(index)
        elif depth == 0 and char == ":":
            colon.append(index)
    if len(question) != 1 or len(colon) != 1 or colon[0] < question[0]:
        return None
    first = body[question[0] + 1:colon[0]]
    second = body[colon[0] + 1:]
    if not first.strip() or not second.strip():
        return None
    return body[:question[0] + 1] + " " + second.strip() + " : " + first.strip() + ";" + \
        text[len(text.rstrip()):]


def strip_comment(line):
    index = line.find("//")
    return line if index < 0 else line[:index]


# ------------------------------------------------------------------------------
# Candidates
# ------------------------------------------------------------------------------
def candidates(rtl):
    rows = []
    for unit, files in UNIT_FILES.items():
        for name in files:
            path = os.path.join(rtl, name)
            in_block_comment = False
            with open(path, encoding="utf-8") as handle:
                for number, line in enumerate(handle, start=1):
                    line = line.rstrip("\n")
                    if in_block_comment:
                        in_block_comment = "*/" not in line
                        continue
                    if line.lstrip().startswith("/*"):
                        in_block_comment = "*/" not in line
                        continue
                    code = strip_comment(line).rstrip()
                    if not code.strip():
                        continue
                    region = region_of(code)
                    if region is None or code.rstrip().endswith(","):
                        continue
                    # A fill constant alone holds no logic
                    if re.fullmatch(r"\s*'[01]\s*;?\s*", code[region[0]:region[1]]):
                        continue
                    if not sites(code, *region):
                        continue
                    kind = "control" if CONTROL_RE.search(code) else "datapath"
                    rows.append((unit, "rtl/" + name, number, kind, line))
    listed = {n for files in UNIT_FILES.values() for n in files}
    for name in sorted(os.listdir(rtl)):
        if name.startswith("dmd_") and name.endswith(".sv") and name not in listed \
                and name not in SKIP_FILES:
            print(f"draw: {name} belongs to no unit and is not drawn from", file=sys.stderr)
    return rows


def changed_lines(rtl, rev):
    """Lines of each RTL file that are added or changed since a revision."""
    result = subprocess.run(["git", "diff", "-U0", rev, "--", rtl], capture_output=True,
                            text=True, check=True)
    lines = set()
    name = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            name = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and name:
            start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            lines.update((name, number) for number in range(start, start + count))
    return lines


def random_bytes(seed, count):
    out = bytearray()
    block = 0
    while len(out) < count:
        out += hashlib.sha256(f"{seed}:{block}".encode()).digest()
        block += 1
    return bytes(out[:count])


def shuf(lines, seed):
    """Shuffles lines with shuf, reading a random source made from the seed name."""
    with tempfile.NamedTemporaryFile(prefix="mutants_random_", delete=False) as source:
        source.write(random_bytes(seed, 1 << 20))
        source_name = source.name
    try:
        result = subprocess.run(["shuf", f"--random-source={source_name}"],
                                input="\n".join(lines) + "\n", capture_output=True,
                                text=True, check=True)
    finally:
        os.unlink(source_name)
    return [line for line in result.stdout.split("\n") if line]


def pick(seed, key, count):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def fault(seed, file, number, line):
    code = strip_comment(line).rstrip()
    found = sites(code, *region_of(code))
    ops = [op for op in OPERATORS if any(site[0] == op for site in found)]
    op = ops[pick(seed, f"{file}:{number}:op", len(ops))]
    chosen = [site for site in found if site[0] == op]
    _, pos, length, new = chosen[pick(seed, f"{file}:{number}:site", len(chosen))]
    if op == "ternary-swap":
        return op, code[:pos] + new
    return op, line[:pos] + new + line[pos + length:]


# ------------------------------------------------------------------------------
# Table
# ------------------------------------------------------------------------------
HEADER = """\
# Deliberate test bugs. Every row is one planted RTL fault (a mutant). The
# mutant run applies it to a copy of rtl/ in the build folder, never to the
# product, and runs the listed test against that copy. Rows are never removed
# except when the fault does not build or its line is gone, and later draws
# only add rows. Text columns are exact source lines, tabs excluded.
#
# result: pending, killed, survived, equivalent (proof named in note) or
# waived (reason in note). At most two rows may be waived.
"""
COLUMNS = ["id", "unit", "kind", "operator", "file", "line", "test", "old", "new", "result",
           "note"]


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="datca-mld mutants draw 1")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw only this kind, to replace a row of it")
    parser.add_argument("--unit", choices=sorted(UNIT_FILES), help="draw only from this unit")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        if not args.add:
            sys.exit(f"draw: {args.table} exists, a later draw only adds rows (--add)")
        existing = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in existing}

    pool = [row for row in candidates(args.rtl) if (row[1], str(row[2])) not in taken
            and args.unit in (None, row[0])]
    if args.changed_since:
        changed = changed_lines(args.rtl, args.changed_since)
        pool = [row for row in pool if (row[1], row[2]) in changed]
    keys = {f"{row[1]}:{row[2]}": row for row in pool}
    order = shuf(sorted(keys), args.seed)

    # Half control, half datapath, taken in turn over the units
    picked = []
    shares = (("control", args.count // 2), ("datapath", args.count - args.count // 2))
    if args.kind:
        shares = ((args.kind, args.count),)
    for kind, share in shares:
        queues = {unit: [keys[k] for k in order if keys[k][0] == unit and keys[k][3] == kind]
                  for unit in UNIT_FILES}
        taken_here = 0
        while taken_here < share and any(queues.values()):
            for unit in UNIT_FILES:
                if taken_here < share and queues[unit]:
                    picked.append(queues[unit].pop(0))
                    taken_here += 1
        if taken_here < share:
            sys.exit(f"draw: only {taken_here} {kind} lines for {share} rows")

    # Ids of rows that left the table are not reused
    used = [int(number) for number in re.findall(r"\bm(\d+)\b", open(args.table).read())] \
        if existing else []
    next_id = 1 + max(used or [0])
    with open(args.table, "a" if existing else "w", encoding="utf-8") as handle:
        if not existing:
            handle.write(HEADER)
            handle.write(f"# draw 1: seed \"{args.seed}\", {args.count} rows\n")
            handle.write("\t".join(COLUMNS) + "\n")
        else:
            scope = " ".join(part for part in (args.unit, args.kind) if part)
            since = f" from lines changed since {args.changed_since}" if args.changed_since else ""
            words = " ".join(part for part in (str(args.count), scope, "rows added") if part)
            handle.write(f"# draw: seed \"{args.seed}\", {words}{since}\n")
        for unit, file, number, kind, line in picked:
            op, new = fault(args.seed, file, number, line)
            handle.write("\t".join([f"m{next_id:02d}", unit, kind, op, file, str(number),
                                    UNIT_TESTS[unit], line.strip(), new.strip(), "pending",
                                    ""]) + "\n")
            next_id += 1
    print(f"draw: {len(picked)} rows written to {args.table}")


if __name__ == "__main__":
    main()
