#!/usr/bin/env python3
# ==============================================================================
# pnr_summary.py : layout sign-off summary, fails on a missing section
# ==============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_summary.py SIGNOFF_REPORT")
    path = Path(sys.argv[1])
    if not path.is_file():
        sys.exit(f"pnr: missing report {path}")

    values = {}
    unread = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup", "hold") and len(words) == 3:
            values[f"{words[0]} {words[1]}"] = float(words[2])
        elif words[0] in ("faults", "open_nets", "cells") and len(words) == 2:
            values[words[0]] = int(words[1])
        elif words[0] == "area_um2" and len(words) == 2:
            values["area"] = float(words[1])
        elif words[0] == "result" and len(words) == 2:
            values["result"] = words[1]
        elif words[0] != "open":
            unread.append(line)

    # Every section must be there, and every line must be understood
    needed = [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    needed += ["faults", "open_nets", "cells", "area", "result"]
    missing = [key for key in needed if key not in values]
    if missing or unread:
        for line in unread:
            print(f"pnr: unread line: {line}")
        sys.exit(f"pnr: {path} lacks {', '.join(missing) or 'nothing'}"
                 f"{' and has unread lines' if unread else ''}")

    # Summary
    rows = [
        ("Unrouted nets", f"{values['open_nets']}"),
        ("Router DRC violations", f"{values['faults']}"),
    ]
    for corner in CORNERS:
        rows.append((f"Setup slack {corner} (ps)", f"{values['setup ' + corner]:.1f}"))
        rows.append((f"Hold slack {corner} (ps)", f"{values['hold ' + corner]:.1f}"))
    rows.append(("Cells", f"{values['cells']}"))
    rows.append(("Area (um2)", f"{values['area']:.1f}"))
    for name, value in rows:
        print(f"{name:<26} {value:>12}")

    met = (values["open_nets"] == 0 and values["faults"] == 0
           and all(values[key] >= 0 for key in needed if key.startswith(("setup", "hold"))))
    if met != (values["result"] == "pass"):
        sys.exit("pnr: the report's result disagrees with its figures")
    print(f"{'Result':<26} {values['result']:>12}")
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
