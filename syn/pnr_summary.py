#!/usr/bin/env python3
# ==============================================================================
# pnr_summary.py : layout sign-off summary, fails on a missing section
# ==============================================================================

import argparse
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Static timing gives a corner with no constrained path an infinite slack
# (1e30), which would read as met. No real slack of a 1.739 ns clock comes
# near this bound, in ps.
SLACK_LIMIT = 1.0e6

# The word-level job runs for every unit. The second job is the proof against
# the independent reference, or for some units the proof of the register
# record that the word-level reference takes on trust.
FIRST_JOB = "words"
SECOND_JOBS = ("reference", "trust")

# Late and early checks, each read at every corner
TIMING_CHECKS = ("setup", "hold", "recovery", "removal")
RESET_CHECKS = ("recovery", "removal")


# ------------------------------------------------------------------------------
# Sign-off report
# ------------------------------------------------------------------------------
def read_signoff(path):
    if not path.is_file():
        return None, [f"missing report {path}"]

    values = {}
    unread = []
    drc_errors = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in RESET_CHECKS and len(words) == 3 and words[2] in ("none", "unfound"):
            values[f"{words[0]} {words[1]}"] = words[2]
        elif words[0] in TIMING_CHECKS and len(words) == 3:
            values[f"{words[0]} {words[1]}"] = float(words[2])
        elif words[0] in ("faults", "open_nets", "cells", "clears", "tied_clears",
                          "untimed_clears") and len(words) == 2:
            values[words[0]] = int(words[1])
        elif words[0] == "area_um2" and len(words) == 2:
            values["area"] = float(words[1])
        elif words[0] == "result" and len(words) == 2:
            values["result"] = words[1]
        elif words[0] == "unread_drc" and len(words) > 1:
            drc_errors.append(f"router DRC report not read ({line.split(None, 1)[1]})")
        elif words[0] != "open":
            unread.append(line)

    # Every section must be there, and every line must be understood
    slacks = [f"{check} {corner}" for corner in CORNERS for check in TIMING_CHECKS]
    needed = slacks + ["clears", "tied_clears", "untimed_clears", "faults", "open_nets",
                       "cells", "area", "result"]
    errors = drc_errors + [f"unread line: {line}" for line in unread]
    missing = [key for key in needed if key not in values]
    if missing:
        errors.append(f"{path} lacks {', '.join(missing)}")
    errors += slack_errors(path, values, slacks)
    if errors:
        return None, errors

    # A unit without clears has no reset check to meet
    timed = [key for key in slacks if values[key] != "none"]
    met = (values["open_nets"] == 0 and values["faults"] == 0 and values["untimed_clears"] == 0
           and all(values[key] >= 0 for key in timed))
    if met != (values["result"] == "pass"):
        return None, [f"{path}: the result disagrees with its figures"]
    values["met"] = met
    return values, []


# Every slack must come from a timed path. Reset checks may read none only in
# a unit that has no clear, and untimed clears stand as a failure of their own.
def slack_errors(path, values, slacks):
    errors = []
    clears = values.get("clears")
    for key in slacks:
        if key not in values:
            continue
        value = values[key]
        if value == "unfound":
            errors.append(f"{path}: no {key} path to {clears} clears")
        elif value == "none":
            if clears != 0:
                errors.append(f"{path}: {key} reads none with {clears} clears")
        elif not abs(value) < SLACK_LIMIT:
            errors.append(f"{path}: {key} slack {value} means no timed path")
    return errors


def slack_text(value):
    return value if isinstance(value, str) else f"{value:.1f}"


# ------------------------------------------------------------------------------
# Equivalence verdicts, one exit code per job
# ------------------------------------------------------------------------------
def read_verdicts(path):
    jobs = None
    codes = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if (jobs is None and len(words) == 3 and words[0] == "jobs"
                    and words[1] == FIRST_JOB and words[2] in SECOND_JOBS):
                jobs = words[1:]
            elif jobs and len(words) == 2 and words[0] in jobs and words[1].isdigit():
                codes[words[0]] = int(words[1])
            elif words:
                return None, f"unread verdict line: {line}"
    if jobs is None:
        return None, "no list of equivalence jobs"
    missing = [job for job in jobs if job not in codes]
    if missing:
        return None, f"no equivalence verdict for {', '.join(missing)}"
    failed = [f"{job} exit {code}" for job, code in codes.items() if code != 0]
    if failed:
        return False, "not proved (" + ", ".join(failed) + ")"
    return True, "proved (" + " and ".join(jobs) + ")"


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def table(values):
    rows = [
        ("Unrouted nets", f"{values['open_nets']}"),
        ("Router DRC violations", f"{values['faults']}"),
    ]
    for corner in CORNERS:
        for check in TIMING_CHECKS:
            rows.append((f"{check.capitalize()} slack {corner} (ps)",
                         slack_text(values[f"{check} {corner}"])))
    rows.append(("Asynchronous clears", f"{values['clears']}"))
    rows.append(("Untimed clears", f"{values['untimed_clears']}"))
    rows.append(("Cells", f"{values['cells']}"))
    rows.append(("Area (um2)", f"{values['area']:.1f}"))
    rows.append(("Result", values["result"]))
    for name, value in rows:
        print(f"{name:<26} {value:>12}")


def line(unit, values, errors, proved, equivalence):
    if values is None:
        print(f"{unit}: {'; '.join(errors)}, equivalence {equivalence} fail")
        return False
    passed = values["met"] and proved is True
    slacks = " ".join(
        f"{check} " + " ".join(slack_text(values[f"{check} {corner}"]) for corner in CORNERS)
        for check in TIMING_CHECKS)
    print(f"{unit}: cells {values['cells']} area {values['area']:.1f} um2 "
          f"drc {values['faults']} open {values['open_nets']} "
          f"clears {values['clears']} untimed {values['untimed_clears']} "
          f"{slacks} ps ({'/'.join(CORNERS)}) "
          f"equivalence {equivalence} {'pass' if passed else 'fail'}")
    return passed


def wires_line(unit, proved, equivalence):
    print(f"{unit}: no register or macro, wires only, not laid out, "
          f"equivalence {equivalence} {'pass' if proved is True else 'fail'}")
    return proved is True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report", nargs="?")
    parser.add_argument("--line", metavar="UNIT", help="one summary line for the unit")
    parser.add_argument("--verdicts", help="equivalence exit codes, one job a line")
    parser.add_argument("--wires", action="store_true",
                        help="the unit was not laid out, so only its proof is read")
    args = parser.parse_args()

    if args.line and not args.verdicts:
        sys.exit("pnr: --line needs --verdicts")
    if args.wires:
        if not args.line or args.report:
            sys.exit("pnr: --wires needs --line and takes no report")
        proved, equivalence = read_verdicts(Path(args.verdicts))
        sys.exit(0 if wires_line(args.line, proved, equivalence) else 1)
    if not args.report:
        sys.exit("pnr: no sign-off report named")

    values, errors = read_signoff(Path(args.report))
    if args.line:
        proved, equivalence = read_verdicts(Path(args.verdicts))
        sys.exit(0 if line(args.line, values, errors, proved, equivalence) else 1)

    if values is None:
        for error in errors:
            print(f"pnr: {error}")
        sys.exit(1)
    table(values)
    sys.exit(0 if values["met"] else 1)


if __name__ == "__main__":
    main()
