#!/usr/bin/env python3
# ==============================================================================
# cover_report.py : RTL line, branch and cover point summary
# ==============================================================================
"""Read merged coverage databases and report the RTL's line and branch
coverage per file, the exclusions applied and the test plan cover points.
Exits non-zero below the thresholds or when a cover point was never hit."""

import argparse
import os
import re
import sys
from collections import defaultdict

# ------------------------------------------------------------------------------
# Coverage database
# ------------------------------------------------------------------------------
POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(paths):
    """Coverage points of every database, keyed by their full key string."""
    points = defaultdict(int)
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = POINT_RE.match(line)
                if match:
                    points[match.group(1)] += int(match.group(2))
    return points


def fields(key):
    """Key and value pairs of one point."""
    result = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            result[name] = value
    return result


def point_lines(info):
    """Source lines a point stands for."""
    first = int(info.get("l", "0"))
    span = info.get("S", "")
    lines = set()
    for part in span.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    if not lines:
        lines.add(first)
    return lines


# ------------------------------------------------------------------------------
# Exclusions
# ------------------------------------------------------------------------------
def function_lines(path, name):
    """First and last line of function NAME in the source file, or None."""
    start = None
    pattern = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    try:
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                if start is None and pattern.search(line):
                    start = number
                elif start is not None and re.search(r"\bendfunction\b", line):
                    return start, number
    except OSError:
        return None
    return None


def text_lines(path, pattern):
    """Every line holding PATTERN, spaces ignored on both sides."""
    found = []
    try:
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                if pattern in re.sub(r"\s+", "", line):
                    found.append(number)
    except OSError:
        pass
    return found


def read_exclusions(path, root):
    """Entries FILE WHERE KIND REASON. WHERE is a line, a range (120-130),
    function:NAME for the whole of a function or text:TEXT+N for every line
    holding TEXT (spaces removed) and N lines after it. KIND is line, branch or
    both."""
    entries = []
    errors = []
    if not path or not os.path.exists(path):
        return entries, errors
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            parts = text.split(None, 3)
            where = f"{path}:{number}"
            if len(parts) < 4 or parts[2] not in ("line", "branch", "both"):
                errors.append(f"{where}: needs FILE WHERE KIND REASON")
                continue
            if parts[1].startswith("text:"):
                pattern, extra = re.match(r"^(.*?)(?:\+(\d+))?$", parts[1][5:]).groups()
                found = text_lines(os.path.join(root, parts[0]), pattern)
                if not found:
                    errors.append(f"{where}: no line holds {pattern} in {parts[0]}")
                    continue
                spans = [(line, line + int(extra or 0)) for line in found]
            elif parts[1].startswith("function:"):
                span = function_lines(os.path.join(root, parts[0]), parts[1][9:])
                if span is None:
                    errors.append(f"{where}: no {parts[1]} in {parts[0]}")
                    continue
                spans = [span]
            else:
                low, _, high = parts[1].partition("-")
                spans = [(int(low), int(high or low))]
            for low, high in spans:
                entries.append({
                    "file": parts[0],
                    "what": parts[1],
                    "low": low,
                    "high": high,
                    "kind": parts[2],
                    "reason": parts[3],
                    "used": 0,
                    "where": where,
                })
    return entries, errors


def excluded(entries, path, line, kind):
    for entry in entries:
        if (entry["file"] == path and entry["low"] <= line <= entry["high"]
                and entry["kind"] in (kind, "both")):
            entry["used"] += 1
            return True
    return False


# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------
def relative(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


def read_known_unhit(path):
    """Cover points listed as not reached yet, each with its reason."""
    known = {}
    if not path:
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                raise SystemExit(f"cover_report: {name} has no reason in {path}")
            known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("databases", nargs="+")
    parser.add_argument("--root", default=".")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--skip", action="append", default=[],
                        help="RTL file left out of the totals")
    parser.add_argument("--exclusions")
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--cover-module", default="dmd_cover")
    parser.add_argument("--cover-expect", type=int, default=1,
                        help="least number of cover points expected")
    parser.add_argument("--uncovered", help="file for the list of missed lines")
    parser.add_argument("--known-unhit",
                        help="cover points that no case reaches yet, one per line with a reason")
    parser.add_argument("--worst", type=int, default=4)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    points = read_points(args.databases)
    entries, failures = read_exclusions(args.exclusions, root)

    # Per file: line -> hit, and branch point -> hit
    line_hit = defaultdict(dict)
    branch_hit = defaultdict(dict)
    cover_hits = {}
    for key, count in points.items():
        info = fields(key)
        path = relative(info.get("f", ""), root)
        page = info.get("page", "")
        kind = page.split("/", 1)[0]
        if kind == "v_user":
            if args.cover_module in info.get("h", "") or \
                    os.path.basename(path).startswith(args.cover_module):
                # Points of one source line share a count, so the label names them
                name = f"{info.get('o', '')} (line {info.get('l', '')})"
                cover_hits[name] = cover_hits.get(name, 0) + count
            continue
        if not path.startswith(args.rtl) or path in args.skip:
            continue
        if kind == "v_line":
            for line in point_lines(info):
                line_hit[path][line] = line_hit[path].get(line, 0) or count
                if count:
                    line_hit[path][line] = count
        elif kind == "v_branch":
            where = (int(info.get("l", "0")), info.get("n", ""), info.get("o", ""))
            branch_hit[path][where] = branch_hit[path].get(where, 0) + count

    # Apply the exclusions
    rows = []
    missed = {}
    total = [0, 0, 0, 0]
    for path in sorted(set(line_hit) | set(branch_hit)):
        lines = {line: hit for line, hit in line_hit[path].items()
                 if not excluded(entries, path, line, "line")}
        branches = {where: hit for where, hit in branch_hit[path].items()
                    if not excluded(entries, path, where[0], "branch")}
        line_count = len(lines)
        line_cov = sum(1 for hit in lines.values() if hit)
        branch_count = len(branches)
        branch_cov = sum(1 for hit in branches.values() if hit)
        rows.append((path, line_cov, line_count, branch_cov, branch_count))
        total[0] += line_cov
        total[1] += line_count
        total[2] += branch_cov
        total[3] += branch_count
        missed[path] = (sorted(line for line, hit in lines.items() if not hit),
                        sorted(where for where, hit in branches.items() if not hit))

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    print(f"{'File':<28} {'Lines':>13} {'%':>6}  {'Branches':>11} {'%':>6}")
    for path, line_cov, line_count, branch_cov, branch_count in rows:
        print(f"{os.path.basename(path):<28} {line_cov:>6}/{line_count:<6} "
              f"{percent(line_cov, line_count):6.1f}  {branch_cov:>5}/{branch_count:<5} "
              f"{percent(branch_cov, branch_count):6.1f}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'Total':<28} {total[0]:>6}/{total[1]:<6} {line_total:6.1f}  "
          f"{total[2]:>5}/{total[3]:<5} {branch_total:6.1f}")

    # Missed lines and branches, worst files first
    def grouped(numbers):
        spans = []
        for number in numbers:
            if spans and number == spans[-1][1] + 1:
                spans[-1][1] = number
            else:
                spans.append([number, number])
        return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)

    order = sorted(rows, key=lambda row: (len(missed[row[0]][0]) + len(missed[row[0]][1])),
                   reverse=True)
    report = []
    for path, *_ in order:
        lines, branches = missed[path]
        if not lines and not branches:
            continue
        report.append(f"{path}")
        if lines:
            report.append(f"  lines    {grouped(lines)}")
        if branches:
            report.append("  branches " + ", ".join(
                f"{line}:{comment or 'branch'}" for line, _, comment in branches))
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            handle.write("\n".join(report) + "\n")
    print()
    print(f"Missed, worst {args.worst} files:")
    shown = 0
    for line in report:
        if not line.startswith(" "):
            shown += 1
            if shown > args.worst:
                break
        print(f"  {line}")

    # Exclusions
    print()
    for entry in entries:
        print(f"Excluded {entry['file']} {entry['what']} (lines {entry['low']}-{entry['high']}) "
              f"{entry['kind']}, {entry['used']} points: {entry['reason']}")
        if not entry["used"]:
            print(f"  warning: {entry['where']} matches no point")

    # Cover points
    print()
    never = sorted(name for name, hits in cover_hits.items() if not hits)
    print(f"Cover points: {len(cover_hits) - len(never)} of {len(cover_hits)} hit")
    for name in sorted(cover_hits):
        print(f"  {cover_hits[name]:>9}  {name}")
    if len(cover_hits) < args.cover_expect:
        failures.append(f"only {len(cover_hits)} cover points in the database, "
                        f"{args.cover_expect} expected")
    known = read_known_unhit(args.known_unhit)
    for name in never:
        label = name.split(" (line", 1)[0]
        if label in known:
            print(f"KNOWN unhit cover point: {label}: {known[label]}")
        else:
            failures.append(f"cover point never hit: {name}")
    for label in sorted(known):
        if not any(name.split(" (line", 1)[0] == label for name in never):
            print(f"NOTE: cover point {label} is listed as unhit but was hit "
                  "or does not exist: take it off the list")

    if line_total < args.line_min:
        failures.append(f"line coverage {line_total:.1f}% below {args.line_min}%")
    if branch_total < args.branch_min:
        failures.append(f"branch coverage {branch_total:.1f}% below {args.branch_min}%")
    if not rows:
        failures.append("no RTL coverage points found")

    print()
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        return 1
    print(f"PASS coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"{len(cover_hits) - len(never)} of {len(cover_hits)} cover points hit, "
          f"{len(never)} listed as not reached")
    return 0


if __name__ == "__main__":
    sys.exit(main())
