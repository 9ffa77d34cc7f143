#!/usr/bin/env python3
# ==============================================================================
# sim_verdict.py : verdict of the Poppy runs from their status files
# ==============================================================================
"""Reads the status files that Poppy writes with --status and --status-ended
(SIM_STATUS_DIR in tools.mk) and prints one verdict for the folder.

A status file holds "ran N" (N errors reported: $error, a failed assertion,
$fatal) or "refused" (the sources did not compile), then how the run ended
(finish, fatal, idle, stop, timeout, refused) and when. A run still going, or
killed from outside, holds "stopped N" alone.

Verdicts, first match wins:
  failed      a testbench reported an error or ended in $fatal
  refused     a compile was refused
  unfinished  a run did not reach $finish ($stop, no events left, a time
              limit, a crash)
  unread      a status file could not be read
  none        no status file
  passed      every run ended with no error
"""

import sys
from pathlib import Path

ENDINGS = {"finish", "fatal", "idle", "stop", "timeout", "refused"}


def read_status(path):
    """Returns (verdict, detail) for one status file."""
    lines = [line.split() for line in path.read_text(errors="replace").splitlines() if line.strip()]
    if len(lines) != 2:
        if lines and lines[0][0] == "stopped":
            return "unfinished", f"{path.name}: run did not end"
        return "unread", f"{path.name}: {len(lines)} lines"
    head, ended = lines
    if len(ended) != 2 or ended[0] not in ENDINGS:
        return "unread", f"{path.name}: ending {' '.join(ended)!r}"
    how = ended[0]
    if head == ["refused"]:
        return "refused", f"{path.name}: compile refused"
    if len(head) != 2 or head[0] not in ("ran", "stopped") or not head[1].isdigit():
        return "unread", f"{path.name}: status {' '.join(head)!r}"
    errors = int(head[1])
    if head[0] == "ran" and (errors > 0 or how == "fatal"):
        return "failed", f"{errors} errors, ended by {how}"
    if head[0] == "ran" and how == "finish":
        return "passed", f"{path.name}: ended by {how}"
    return "unfinished", f"{path.name}: ended by {how}"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: sim_verdict.py STATUS_DIR")
    folder = Path(sys.argv[1])
    files = sorted(folder.iterdir()) if folder.is_dir() else []
    results = [read_status(path) for path in files if path.is_file()]
    for verdict in ("failed", "refused", "unfinished", "unread"):
        found = [detail for kind, detail in results if kind == verdict]
        if found:
            print(verdict, found[0])
            return
    if not results:
        print("none", f"no status file in {folder}")
        return
    print("passed", f"{len(results)} runs")


if __name__ == "__main__":
    main()
