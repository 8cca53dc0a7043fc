#!/usr/bin/env python3
"""Setup slack at the slow corner and hold slack at the fast corner of a timing report.

The clock is ideal before layout, so only setup decides. Hold is reported and
signed off after clock tree synthesis in make pnr.
"""
import re
import sys

SECTIONS = [
    "Worst setup slack (ps)",
    "Worst hold slack at the fast corner (ps)",
    "Worst hold slack at the slow corner (ps)",
    "Total negative setup slack (ps)",
    "Worst setup path",
    "Ten worst setup endpoints",
    "Worst hold path at the fast corner",
]


def figure(text, title):
    found = re.search(r"== " + re.escape(title) + r"\n(-?[0-9.]+)\n", text)
    return float(found.group(1)) if found else None


def endpoints(text, title):
    path = re.search(r"== " + re.escape(title) + r"\n(.*?)(?:\n== |\Z)", text, re.S)
    start = re.search(r"Startpoint: (\S+)", path.group(1)) if path else None
    end = re.search(r"Endpoint: (\S+)", path.group(1)) if path else None
    return (start.group(1), end.group(1)) if start and end else None


def main():
    name, report = sys.argv[1], sys.argv[2]
    try:
        text = open(report).read()
    except OSError as error:
        sys.exit(f"sta {name}: no report ({error})")
    missing = [s for s in SECTIONS if f"== {s}" not in text]
    if missing:
        sys.exit(f"sta {name}: report lacks {', '.join(missing)}")
    setup = figure(text, "Worst setup slack (ps)")
    hold = figure(text, "Worst hold slack at the fast corner (ps)")
    setup_path = endpoints(text, "Worst setup path")
    hold_path = endpoints(text, "Worst hold path at the fast corner")
    if setup is None or hold is None or not setup_path or not hold_path:
        sys.exit(f"sta {name}: no worst slack or path in {report}")
    verdict = "PASS" if setup >= 0 else "FAIL"
    print(f"sta {name}: worst setup slack {setup:.1f} ps (slow corner) from {setup_path[0]} "
          f"to {setup_path[1]}: {verdict}")
    print(f"sta {name}: worst hold slack {hold:.1f} ps (fast corner, ideal clock, not checked "
          f"before layout) from {hold_path[0]} to {hold_path[1]}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
