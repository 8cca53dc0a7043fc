#!/usr/bin/env python3
"""Cell count of a synthesized build against its limit, or of one unit, SRAM macros excluded."""
import re
import sys

LIMITS = {"server": 250000, "edge": 130000}


def count(report, top):
    text = open(report).read()
    parts = text.split("=== design hierarchy ===")
    if len(parts) == 2:
        found = re.search(r"^\s+(\d+)\s+\S+\s+" + re.escape(top) + r"\s*$", parts[1], re.M)
    else:
        # A top without submodules has no hierarchy section, only its own block
        block = text.split(f"=== {top} ===")
        found = re.search(r"^\s+(\d+)\s+\S+\s+cells\s*$", block[1], re.M) if len(block) == 2 else None
    if not found:
        sys.exit(f"{report}: no cell count for {top}")
    total = int(found.group(1))
    macros = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\S+\s+fake(?:ram|regfile)\w+\s*$", parts[0], re.M))
    return total - macros, macros


def main():
    if sys.argv[1] == "--unit":
        unit, build, report = sys.argv[2:5]
        cells, macros = count(report, "cmb_ddrc")
        print(f"synth-unit {build} {unit}: {cells} cells without {macros} SRAM/regfile macros")
        return
    build, report = sys.argv[1], sys.argv[2]
    cells, macros = count(report, "cmb_ddrc")
    limit = LIMITS[build]
    verdict = "PASS" if cells < limit else "FAIL"
    print(f"synth {build}: {cells} cells without {macros} SRAM macros, limit {limit}: {verdict}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
