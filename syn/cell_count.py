#!/usr/bin/env python3
"""Cell count of a synthesized build against its limit, SRAM macros excluded."""
import re
import sys

LIMITS = {"server": 250000, "edge": 130000}


def main():
    build, report = sys.argv[1], sys.argv[2]
    text = open(report).read()
    hierarchy = text.split("=== design hierarchy ===")
    if len(hierarchy) < 2:
        sys.exit(f"{report}: no design hierarchy section")
    top = re.search(r"^\s+(\d+)\s+\S+\s+cmb_ddrc\s*$", hierarchy[1], re.M)
    if not top:
        sys.exit(f"{report}: no cell count for cmb_ddrc")
    total = int(top.group(1))
    macros = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\S+\s+fakeram\w+\s*$", hierarchy[0], re.M))
    cells = total - macros
    limit = LIMITS[build]
    verdict = "PASS" if cells < limit else "FAIL"
    print(f"synth {build}: {cells} cells without {macros} SRAM macros, limit {limit}: {verdict}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
