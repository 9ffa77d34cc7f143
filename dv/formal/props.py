#!/usr/bin/env python3
# ==============================================================================
# props.py : fail a proof task that holds no property
# ==============================================================================
"""SymbiYosys passes a prove or bmc task with no assertion and a cover task
with no cover statement, so a property lost to a define or a renamed module
would pass unseen. For every task of an .sby file, this reads the task's
prepared model and fails unless it holds at least one assertion (prove, bmc)
or one cover statement (cover), and the task's status is PASS.
"""

import argparse
import re
import sys
from pathlib import Path

CELL = {"prove": "$assert", "bmc": "$assert", "cover": "$cover"}


def task_names(sby):
    names = []
    section = None
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            section = text
            continue
        if section == "[tasks]" and text and not text.startswith("#"):
            names.append(text.split()[0])
    return names


def check(folder):
    """Returns (line, ok) for one task folder."""
    config = folder / "config.sby"
    model = folder / "model" / "design_prep.il"
    status = folder / "status"
    for path in (config, model, status):
        if not path.is_file():
            return f"{folder.name}: no {path.relative_to(folder)}", False
    modes = re.findall(r"^mode\s+(\w+)", config.read_text(), re.M)
    if len(modes) != 1 or modes[0] not in CELL:
        return f"{folder.name}: mode {' '.join(modes) or 'missing'} is not prove, bmc or cover", False
    cell = CELL[modes[0]]
    count = len(re.findall(r"^\s*cell " + re.escape(cell) + r"\s", model.read_text(), re.M))
    verdict = status.read_text().split()[:1]
    line = f"{folder.name}: {modes[0]}, {count} {cell[1:]} cells, {' '.join(verdict) or 'no status'}"
    return line, count > 0 and verdict == ["PASS"]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("prefix", help="the --prefix given to sby")
    parser.add_argument("sby", type=Path)
    args = parser.parse_args()

    names = task_names(args.sby)
    if not names:
        sys.exit(f"formal: {args.sby} lists no task")
    failed = False
    for name in names:
        line, ok = check(Path(f"{args.prefix}_{name}"))
        print(f"formal: {line}" + ("" if ok else ", FAIL"))
        failed |= not ok
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
