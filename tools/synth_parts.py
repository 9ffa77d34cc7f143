#!/usr/bin/env python3
# ==============================================================================
# synth_parts.py : bottom-up gatesyn synthesis and whole-design timing
# ==============================================================================

import argparse
import collections
import concurrent.futures
import math
import os
import re
import subprocess
import sys
from pathlib import Path

TOOLS = Path(__file__).resolve().parent
TIMING_BYTES_PER_CELL = 4200

# One instance: its variant, and the instance path of the glue that holds it
# ("" under the top) or the modules of its own child parts if it is glue
Part = collections.namedtuple("Part", "module variant parameters parent boxes")


# ------------------------------------------------------------------------------
# Part discovery from the elaborated top, every module a black box
# ------------------------------------------------------------------------------
def source_modules(files):
    modules = []
    for name in files:
        text = Path(name).read_text()
        modules += re.findall(r"^\s*module\s+(\w+)", text, re.M)
    return modules


def parameter_value(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"\d*'s?([bodh])([0-9a-fA-F]+)", text)
    if sized:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[sized.group(1)]
        value = int(sized.group(2), base)
        width = re.match(r"(\d+)'s", text)
        if width and value >= 1 << (int(width.group(1)) - 1):
            value -= 1 << int(width.group(1))
        return value
    return int(text)


def discover(args, out, top, parameters=()):
    modules = source_modules(args.files)
    boxes = [module for module in modules if module != top]
    out.mkdir(parents=True, exist_ok=True)
    elab = out / "elab.sv"
    command = [args.synth, "elab", "--top", top, "-o", str(elab)]
    for module in boxes:
        command += ["--blackbox", module]
    command += [f"-D{define}" for define in args.defines]
    command += [f"-G{name}={value}" for name, value in parameters]
    command += args.files
    run(command, out / "discover.log")

    instances = []
    pattern = re.compile(r"^\s*(\w+)\s*(?:#\((.*)\))?\s+(\\\S+|\w+)\s*\($")
    for line in elab.read_text().splitlines():
        found = pattern.match(line)
        if not found or found.group(1) not in boxes:
            continue
        module, parameter_text, instance = found.groups()
        found_parameters = []
        for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", parameter_text or ""):
            found_parameters.append((name, parameter_value(value)))
        instances.append((instance.lstrip("\\"), module, tuple(found_parameters)))
    if not instances:
        fail(f"no instance found under {top}")
    return instances


# ------------------------------------------------------------------------------
# Parts: the instances under the top, and under each unit named to descend
# into. A unit that is descended into becomes glue, synthesized with its
# child parts as black boxes, and each of its children is a part of its own.
# Modules named as glue stay in the run of their parent.
# ------------------------------------------------------------------------------
def find_parts(args, out, glue, descend):
    parts = {}
    for instance, module, parameters in discover(args, out / "discover", args.top):
        if module in glue:
            continue
        variant = variant_name(module, parameters)
        if module not in descend:
            parts[instance] = Part(module, variant, parameters, "", ())
            continue
        folder = out / "discover" / variant
        children = [item for item in discover(args, folder, module, parameters) if item[1] not in glue]
        boxes = tuple(sorted({child_module for _, child_module, _ in children}))
        nested = sorted(set(boxes) & descend)
        if nested:
            fail(f"{module} holds {' '.join(nested)}, which is descended into as well")
        parts[instance] = Part(module, variant, parameters, "", boxes)
        for child, child_module, child_parameters in children:
            parts[f"{instance}/{child}"] = Part(child_module, variant_name(child_module, child_parameters),
                                                child_parameters, instance, ())
    return parts


def variant_name(module, parameters):
    return module + "".join(f"__{name}_{value}" for name, value in parameters)


# ------------------------------------------------------------------------------
# Runs
# ------------------------------------------------------------------------------
def fail(message):
    print(f"synth: {message}", file=sys.stderr)
    sys.exit(1)


def run(command, log, env=None, lock=""):
    if lock:
        command = ["flock", lock] + command
    with open(log, "w") as channel:
        result = subprocess.run(command, stdout=channel, stderr=subprocess.STDOUT, env=env)
    if result.returncode != 0:
        tail = log.read_text().splitlines()[-15:]
        print("\n".join(tail), file=sys.stderr)
        fail(f"{' '.join(command[-2:])} failed with exit code {result.returncode}, see {log}")


def synth_env(args, folder, top, parameters=(), boxes=(), budget="top"):
    env = dict(os.environ)
    env.update(
        SYNTH_OUT=str(folder),
        SYNTH_TOP=top,
        SYNTH_FILE_LIST=args.file_list,
        SYNTH_DEFINES=" ".join(args.defines),
        SYNTH_PARAMETERS=" ".join(f"{name}={value}" for name, value in parameters),
        SYNTH_BLACKBOXES=" ".join(boxes),
        SYNTH_PORT_BUDGET=budget,
        SYNTH_KEEP="",
    )
    return env


def read_results(path):
    figures = {}
    if not path.is_file():
        fail(f"missing report {path}")
    for line in path.read_text().splitlines():
        found = re.match(r"(cells|registers|worst slack|peak memory) (\S+)", line)
        if found:
            figures[found.group(1)] = found.group(2)
    for key in ("cells", "registers", "worst slack", "peak memory"):
        if key not in figures:
            fail(f"{path} has no line '{key}'")
    return figures


def synth_part(args, folder, top, parameters=(), boxes=(), budget="top"):
    folder.mkdir(parents=True, exist_ok=True)
    env = synth_env(args, folder, top, parameters, boxes, budget)
    netlist = folder / f"{top}.v"
    results = folder / "results.rpt"

    # A part is built again unless its settings and every input are unchanged
    keys = ("SYNTH_TOP", "SYNTH_DEFINES", "SYNTH_PARAMETERS", "SYNTH_BLACKBOXES",
            "SYNTH_PORT_BUDGET", "SYNTH_LIBS", "SYNTH_DONT_USE", "SYNTH_SDC", "SYNTH_AIM")
    settings = "\n".join(f"{key}={env.get(key, '')}" for key in keys) + "\n"
    stamp = folder / "settings.txt"
    inputs = args.files + env["SYNTH_SDC"].split() + [str(TOOLS / "synth.tcl")]
    newest = max(Path(name).stat().st_mtime for name in inputs)
    if (stamp.is_file() and stamp.read_text() == settings and netlist.is_file()
            and results.is_file() and results.stat().st_mtime > newest):
        return read_results(results)

    if stamp.exists():
        stamp.unlink()
    run([args.synth, str(TOOLS / "synth.tcl")], folder / "synth.log", env, args.lock)
    if not netlist.is_file():
        fail(f"missing netlist {netlist}")
    figures = read_results(results)
    stamp.write_text(settings)
    return figures


# ------------------------------------------------------------------------------
# Netlist assembly: each unit variant under a name of its own
# ------------------------------------------------------------------------------
def rename_unit(source, target, module, variant):
    text = source.read_text()
    defined = re.findall(r"^module\s+(\\\S+|\w+)", text, re.M)
    if module not in defined:
        fail(f"{source} defines no module {module}")
    names = {name: (variant if name == module else f"{variant}__{name.lstrip(chr(92))}") for name in defined}

    def replace(found):
        return found.group(1) + names[found.group(2)]

    pattern = "|".join(re.escape(name) for name in sorted(names, key=len, reverse=True))
    text = re.sub(rf"^(module\s+|\s+)({pattern})(?=[\s(])", replace, text, flags=re.M)
    target.write_text(text)


def rename_boxes(source, target, variants):
    lines = source.read_text().splitlines(keepends=True)
    placed = set()
    pattern = re.compile(r"^(\s*)(\w+)(\s*(?:#\(.*?\))?\s+)(\\\S+|\w+)(\s*\(.*)$", re.S)
    for index, line in enumerate(lines):
        found = pattern.match(line)
        if not found:
            continue
        instance = found.group(4).lstrip("\\")
        if instance in variants and found.group(2) == variants[instance][0]:
            indent, _, _, written, rest = found.groups()
            lines[index] = f"{indent}{variants[instance][1]} {written}{rest}"
            placed.add(instance)
    missing = sorted(set(variants) - placed)
    if missing:
        fail(f"{source} lacks the black boxes {' '.join(missing)}")
    target.write_text("".join(lines))


def point_prefixes(path):
    steps = path.split("/")
    joined = [steps[0]]
    for step in steps[1:]:
        joined = [head + separator + step for head in joined for separator in "/."]
    return [start + head + separator for head in joined for start in ("", "\\") for separator in "/."]


def unit_of(point, instances):
    if "/" not in point and "." not in point:
        return "port"
    prefixes = sorted(((prefix, path) for path in instances for prefix in point_prefixes(path)),
                      key=lambda item: len(item[0]), reverse=True)
    for prefix, path in prefixes:
        if point.startswith(prefix):
            return path
    return "top"


def path_units(report, instances):
    units = []
    for found in re.finditer(r"(\S+)/\w+ -> ", report):
        unit = unit_of(found.group(1), instances)
        if not units or units[-1] != unit:
            units.append(unit)
    return units


def slack_misses(figures):
    """Parts, and the whole design, whose worst slack is negative or no number."""
    misses = []
    for name, part in figures.items():
        try:
            slack = float(part["worst slack"])
        except ValueError:
            slack = None
        if slack is None or not math.isfinite(slack) or slack < 0:
            misses.append(f"{name} worst slack {part['worst slack']}")
    return misses


def path_ends(report):
    start = re.search(r"^Startpoint ([^\s,]+)", report, re.M)
    end = re.search(r"^Endpoint (\S+), slack (\S+)", report, re.M)
    if not start or not end:
        return None
    return start.group(1), end.group(1), end.group(2)


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", default="dmd_top")
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--defines", default="")
    parser.add_argument("--glue", default="", help="modules that stay in the run of their parent")
    parser.add_argument("--descend", default="",
                        help="units whose child instances are parts, the unit itself glue")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--endpoints", type=int, default=2000)
    parser.add_argument("--lock", default="", help="file locked around every run")
    parser.add_argument("--timing-limit-gb", type=float, default=16)
    parser.add_argument("--list", action="store_true",
                        help="print each distinct unit and its parameters, then stop")
    args = parser.parse_args()
    args.synth = os.environ.get("SYNTH", "gatesyn")
    args.defines = args.defines.split()
    args.files = Path(args.file_list).read_text().split()
    glue = set(args.glue.split())
    descend = set(args.descend.split())

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    summary = out / "summary.rpt"
    if summary.exists():
        summary.unlink()

    # Parts
    parts = find_parts(args, out, glue, descend)
    distinct = {}
    for part in parts.values():
        distinct[part.variant] = (part.module, part.parameters, part.boxes)
    if args.list:
        for variant, (module, parameters, boxes) in sorted(distinct.items()):
            words = [variant, module] + [f"{name}={value}" for name, value in parameters]
            if boxes:
                words.append("boxes=" + ",".join(boxes))
            print(" ".join(words))
        return

    # Units, largest memory first is not known, so in name order
    figures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {
            variant: pool.submit(synth_part, args, out / "units" / variant, module, parameters,
                                 boxes, "unit")
            for variant, (module, parameters, boxes) in sorted(distinct.items())
        }
        for variant, job in jobs.items():
            figures[variant] = job.result()
            print(f"synth: {variant} done, {figures[variant]['cells']} cells", flush=True)

    # Top with every unit as a black box
    unit_modules = sorted({part.module for part in parts.values() if not part.parent})
    figures["top"] = synth_part(args, out / "top", args.top, (), unit_modules, "top")

    # Whole design, timed with no optimisation. The run took about 4.2 kB a cell
    # (13 GB for the 3.14 million cells of the default build), so a run that
    # cannot fit is refused up front rather than left to the out-of-memory
    # killer on a shared machine.
    copies = collections.Counter(part.variant for part in parts.values())
    cells = sum(copies[variant] * int(figures[variant]["cells"]) for variant in copies)
    needed_gb = cells * TIMING_BYTES_PER_CELL / 1e9
    if needed_gb > args.timing_limit_gb:
        fail(f"the timing run of {cells} cells needs about {needed_gb:.0f} GB, over the "
             f"limit of {args.timing_limit_gb} GB (SYNTH_TIMING_GB); the parts are in {out}")

    # Each netlist takes the variant names of the boxes under it: the top its
    # units, a glue netlist its children
    def boxes_under(parent):
        return {path.split("/")[-1]: (part.module, part.variant)
                for path, part in parts.items() if part.parent == parent}

    timing = out / "timing"
    timing.mkdir(exist_ok=True)
    netlists = [timing / f"{args.top}.v"]
    rename_boxes(out / "top" / f"{args.top}.v", netlists[0], boxes_under(""))
    for variant, (module, _, boxes) in sorted(distinct.items()):
        netlists.append(timing / f"{variant}.v")
        rename_unit(out / "units" / variant / f"{module}.v", netlists[-1], module, variant)
        if boxes:
            glue_path = next(path for path, part in parts.items() if part.variant == variant)
            rename_boxes(netlists[-1], netlists[-1], boxes_under(glue_path))
    env = dict(os.environ)
    env.update(SYNTH_OUT=str(timing), SYNTH_TOP=args.top,
               SYNTH_NETLISTS=" ".join(str(path) for path in netlists),
               SYNTH_ENDPOINTS=str(args.endpoints))
    run([args.synth, str(TOOLS / "timing.tcl")], timing / "timing.log", env, args.lock)
    whole = read_results(timing / "results.rpt")

    worst_report = (timing / "worst_path.rpt").read_text() if (timing / "worst_path.rpt").is_file() else ""
    worst = path_ends(worst_report)
    if worst is None:
        fail(f"{timing / 'worst_path.rpt'} has no start and end point")

    slot_report = timing / "slot_path.rpt"
    slot = path_ends(slot_report.read_text()) if slot_report.is_file() else None
    if slot is None:
        fail(f"{slot_report} has no start and end point")

    crossing = None
    endpoints = timing / "endpoints.rpt"
    if not endpoints.is_file():
        fail(f"missing report {endpoints}")
    for line in endpoints.read_text().splitlines():
        found = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
        if not found:
            continue
        if unit_of(found.group(1), parts) != unit_of(found.group(3), parts):
            crossing = (found.group(3), found.group(1), found.group(2))
            break

    # Summary
    lines = []
    row = "{:<40} {:>6} {:>10} {:>10} {:>11} {:>10}"
    lines.append(row.format("part", "copies", "cells", "flops", "slack ps", "memory MB"))
    sum_cells = 0
    sum_flops = 0
    for variant in sorted(distinct) + ["top"]:
        part = figures[variant]
        count = copies.get(variant, 1)
        if variant == "top":
            name = f"{args.top} (units as black boxes)"
        elif distinct[variant][2]:
            name = f"{variant} (glue, parts as black boxes)"
        else:
            name = variant
        lines.append(row.format(name, count, part["cells"], part["registers"], part["worst slack"],
                                part["peak memory"]))
        sum_flops += count * int(part["registers"])
        sum_cells += count * int(part["cells"])
    boxes = len(parts)
    lines.append(row.format("sum of parts, less the black boxes", "", sum_cells - boxes, sum_flops, "", ""))
    lines.append(row.format("whole design, timed", "", whole["cells"], whole["registers"],
                            whole["worst slack"], whole["peak memory"]))

    def ends(path):
        start, end, slack = path
        start_unit = unit_of(start, parts)
        end_unit = unit_of(end, parts)
        return f"{slack} ps, from {start_unit} ({start}) to {end_unit} ({end})"

    lines.append(f"worst path: {ends(worst)}")
    lines.append(f"worst path passes through: {' '.join(path_units(worst_report, parts))}")
    lines.append(f"vector port through the slot table: {ends(slot)}")
    if crossing:
        lines.append(f"worst path between parts: {ends(crossing)}")
    else:
        lines.append(f"worst path between parts: none among the worst {args.endpoints} endpoints")
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))

    # Every part and the whole design must meet the clock; "none" means that
    # gatesyn found no timed path, which is no pass either
    misses = slack_misses({**figures, "whole design": whole})
    if misses:
        fail("clock not met: " + ", ".join(misses))


if __name__ == "__main__":
    main()
