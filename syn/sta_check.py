#!/usr/bin/env python3
"""Worst setup slack of a static timing report, which must hold every section."""
import re
import sys

SECTIONS = [
    "Worst setup slack (ps)",
    "Worst hold slack (ps)",
    "Total negative setup slack (ps)",
    "Worst setup path",
    "Ten worst setup endpoints",
    "Worst hold path",
]


def main():
    name, report = sys.argv[1], sys.argv[2]
    text = open(report).read()
    missing = [s for s in SECTIONS if f"== {s}" not in text]
    if missing:
        sys.exit(f"sta {name}: report lacks {', '.join(missing)}")
    slack = re.search(r"== Worst setup slack \(ps\)\n(-?[0-9.]+)", text)
    path = re.search(r"== Worst setup path\n(.*?)\n== ", text, re.S)
    start = re.search(r"Startpoint: (\S+)", path.group(1)) if path else None
    end = re.search(r"Endpoint: (\S+)", path.group(1)) if path else None
    if not (slack and start and end):
        sys.exit(f"sta {name}: no worst setup slack or path in {report}")
    worst = float(slack.group(1))
    verdict = "PASS" if worst >= 0 else "FAIL"
    print(f"sta {name}: worst setup slack {worst:.1f} ps from {start.group(1)} to {end.group(1)}: {verdict}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
