#!/usr/bin/env python3
# ==============================================================================
# register_trust.py : gatesyn register record to a SymbiYosys trust proof
# ==============================================================================
"""Lists the twins and constants of a gatesyn register record.

The record is the ladder.txt of a synthesis run with --stages (named.tsv
beside it when gatesyn writes one). A twin is a register bit of the fate
merged, whose detail names the bit it was joined to. A constant is a bit of
the fate removed with the detail "constant 0" or "constant 1". Bits removed
as unused are counted, not proved. Any other line, fate or detail fails the
run.

With --task the script also writes a bound checker and a SymbiYosys file of
two tasks. The task prove shows by abc pdr, on the RTL, each twin equal to its
partner (or to its complement where the polarities differ) and each constant
at its value in every cycle after the first. The first cycle holds the reset
low, and in it every twin equals its partner and every constant holds its
value, as the single cell of the netlist does; the reset is free after it.
Those first-cycle assumptions would make the proof empty if they contradicted
each other, so the task cover must reach the third cycle under them.
"""

import argparse
import re
import sys
from pathlib import Path

FIELDS = ("source", "fate", "instance", "pin", "polarity", "detail")
NAME = re.compile(r"^(?P<element>[A-Za-z_][\w$.]*(?:\[\d+\])*?)(?:\[(?P<bit>\d+)\])?$")
CONSTANT = re.compile(r"^constant ([01])$")


# ------------------------------------------------------------------------------
# Record
# ------------------------------------------------------------------------------
class RecordError(Exception):
    pass


def split_name(name, where):
    """Splits a record name into the element (unpacked part) and its bit."""
    match = NAME.match(name)
    if not match:
        raise RecordError(f"{where}: cannot read the register name {name!r}")
    bit = match.group("bit")
    return match.group("element"), (int(bit) if bit is not None else None)


def read_record(path):
    """Returns the register lines of a record as dictionaries."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# generated-by: gatesyn "):
        raise RecordError(f"{path}: no gatesyn head line")

    header_seen = False
    registers = []
    for number, line in enumerate(lines[1:], start=2):
        where = f"{path}:{number}"
        fields = line.split("\t")
        if line.startswith("# source\t"):
            if tuple(fields) != ("# " + FIELDS[0],) + FIELDS[1:]:
                raise RecordError(f"{where}: unexpected column header {line!r}")
            header_seen = True
        elif fields[0] == "stage" and len(fields) == 4 and not header_seen:
            continue
        elif header_seen and len(fields) == len(FIELDS) and all(fields):
            registers.append(dict(zip(FIELDS, fields), where=where))
        else:
            raise RecordError(f"{where}: cannot parse {line!r}")

    if not header_seen:
        raise RecordError(f"{path}: no column header")
    if not registers:
        raise RecordError(f"{path}: no register lines")
    return registers


def classify(registers):
    """Sorts the register bits into kept, twins, constants and unused."""
    kept = {}
    twins = []
    constants = []
    unused = []
    names = set()
    for register in registers:
        where = register["where"]
        source = register["source"]
        if source in names:
            raise RecordError(f"{where}: {source} is listed twice")
        names.add(source)
        split_name(source, where)
        fate = register["fate"]
        detail = register["detail"]
        if fate == "kept":
            if register["polarity"] not in ("same", "inverted") or detail != "-":
                raise RecordError(f"{where}: unexpected kept line")
            kept[source] = register
        elif fate == "merged":
            if register["polarity"] not in ("same", "inverted"):
                raise RecordError(f"{where}: unexpected polarity {register['polarity']!r}")
            split_name(detail, where)
            twins.append(register)
        elif fate == "removed" and CONSTANT.match(detail):
            if (register["instance"], register["pin"], register["polarity"]) != ("-", "-", "-"):
                raise RecordError(f"{where}: a constant with a cell")
            constants.append((source, int(CONSTANT.match(detail).group(1)), where))
        elif fate == "removed" and detail == "unused":
            unused.append(source)
        else:
            raise RecordError(f"{where}: fate {fate!r} with detail {detail!r} is not covered")

    # Each twin names a kept bit of the same cell, and the polarities tell
    # whether it holds the partner's value or its complement
    pairs = []
    for twin in twins:
        where = twin["where"]
        partner = kept.get(twin["detail"])
        if partner is None:
            raise RecordError(f"{where}: the partner {twin['detail']} is not a kept bit")
        if (twin["instance"], twin["pin"]) != (partner["instance"], partner["pin"]):
            raise RecordError(f"{where}: the twin and {partner['source']} name different cells")
        pairs.append((twin["source"], partner["source"], twin["polarity"] != partner["polarity"], where))
    return kept, pairs, constants, unused


# ------------------------------------------------------------------------------
# Proof task
# ------------------------------------------------------------------------------
def write_task(out, top, clock, reset, defines, files, pairs, constants):
    """Writes the bound checker and the SymbiYosys task into out."""
    elements = {}
    for name in [a for a, _, _, _ in pairs] + [b for _, b, _, _ in pairs] + [c for c, _, _ in constants]:
        element, bit = split_name(name, name)
        width = (bit if bit is not None else 0) + 1
        elements[element] = max(elements.get(element, 0), width)
    ports = {element: f"w{index}" for index, element in enumerate(sorted(elements))}

    def signal(name):
        element, bit = split_name(name, name)
        return f"{ports[element]}[{bit if bit is not None else 0}]"

    facts = []
    for twin, partner, inverted, _ in pairs:
        facts.append(f"{signal(twin)} == {'!' if inverted else ''}{signal(partner)}")
    for name, value, _ in constants:
        facts.append(f"{signal(name)} == 1'b{value}")

    checker = f"{top}_trust"
    text = [f"module {checker} (", f"    input logic {clock},", f"    input logic {reset}"]
    for element in sorted(elements):
        text[-1] += ","
        text.append(f"    input logic [{elements[element] - 1}:0] {ports[element]}")
    text += [
        ");",
        "  logic [1:0] phase = 2'd0;",
        "",
        f"  always_ff @(posedge {clock}) begin",
        "    if (phase != 2'd2) phase <= phase + 2'd1;",
        "  end",
        "",
        "  always_comb begin",
        "    if (phase == 2'd0) begin",
        f"      assume (!{reset});",
    ]
    text += [f"      assume ({fact});" for fact in facts]
    text += ["    end else begin"]
    text += [f"      assert ({fact});" for fact in facts]
    text += ["    end", "`ifdef TRUST_COVER", "    cover (phase == 2'd2);", "`endif", "  end",
             "endmodule", ""]
    connections = [f"    .{clock}({clock})", f"    .{reset}({reset})"]
    connections += [f"    .{ports[element]}({element})" for element in sorted(elements)]
    text += [f"bind {top} {checker} u_trust (", ",\n".join(connections), ");", ""]
    (out / "trust_chk.sv").write_text("\n".join(text))

    sources = " ".join(str(Path(file).resolve()) for file in files)
    read = (f"read_slang {' '.join('-D' + d for d in defines)} --top {top} {sources} "
            f"{(out / 'trust_chk.sv').resolve()}")
    task = [
        "[tasks]",
        "prove",
        "cover",
        "",
        "[options]",
        "prove: mode prove",
        "cover: mode cover",
        "cover: depth 3",
        "",
        "[engines]",
        "prove: abc pdr",
        "cover: smtbmc",
        "",
        "[script]",
        f"prove: {read}",
        f"cover: {read} -DTRUST_COVER",
        f"prep -top {top}",
        "# Only the checker's cone is proved, so the outputs of the unit go",
        f"delete -output {top}",
        "opt_clean",
        "",
    ]
    (out / "trust.sby").write_text("\n".join(task))
    return len(facts)


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stages", type=Path, required=True,
                        help="the --stages folder of the synthesis run")
    parser.add_argument("--list", type=Path, required=True, help="list of twins and constants")
    parser.add_argument("--task", type=Path, help="folder for the checker and the SymbiYosys task")
    parser.add_argument("--top", default="dmd_llr")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n", help="active-low reset")
    parser.add_argument("--defines", default="", help="defines of the build, space separated")
    parser.add_argument("files", nargs="*", help="RTL files in compile order")
    args = parser.parse_args()

    record = args.stages / "named.tsv"
    if not record.is_file():
        record = args.stages / "ladder.txt"
    try:
        if not record.is_file():
            raise RecordError(f"no register record in {args.stages}")
        kept, pairs, constants, unused = classify(read_record(record))
    except RecordError as error:
        sys.exit(f"trust: {error}")

    lines = [f"# {record}", "# kind\tbit\tequals"]
    lines += [f"twin\t{twin}\t{'!' if inverted else ''}{partner}" for twin, partner, inverted, _ in pairs]
    lines += [f"constant\t{name}\t{value}" for name, value, _ in constants]
    args.list.parent.mkdir(parents=True, exist_ok=True)
    args.list.write_text("\n".join(lines) + "\n")
    print(f"trust: {len(kept)} kept, {len(pairs)} twins, {len(constants)} constants, "
          f"{len(unused)} unused bits in {record}")

    if args.task:
        if not args.files:
            sys.exit("trust: --task needs the RTL files")
        args.task.mkdir(parents=True, exist_ok=True)
        if not pairs and not constants:
            print("trust: no twin and no constant, nothing to prove")
            return
        count = write_task(args.task, args.top, args.clock, args.reset, args.defines.split(),
                           args.files, pairs, constants)
        print(f"trust: {count} properties in {args.task / 'trust.sby'}")


if __name__ == "__main__":
    main()
