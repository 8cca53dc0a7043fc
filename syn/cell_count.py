#!/usr/bin/env python3
"""Cell count of a synthesized build against its limit, or of one unit, SRAM macros excluded."""
import re
import sys

LIMITS = {"server": 250000, "edge": 130000, "dual": 500000}

CELLS = r"^\s+(\d+)\s+\S+\s+cells\n"
CELL_TYPE = r"^\s+(\d+)\s+\S+\s+(\S+)\n"


def read(report):
    try:
        return open(report).read()
    except OSError as error:
        sys.exit(f"{report}: no synthesis report ({error})")


def flat_count(report, top):
    # The whole build is counted from the flat netlist, so the report must hold the
    # top alone, and its cell types must add up to its cell count
    text = read(report)
    modules = re.findall(r"^=== (.+) ===$", text, re.M)
    if modules != [top]:
        sys.exit(f"{report}: not a flat netlist of {top} ({len(modules)} sections)")
    found = re.search(CELLS + r"((?:" + CELL_TYPE[1:] + r")+)", text.split(f"=== {top} ===")[1], re.M)
    if not found:
        sys.exit(f"{report}: no cell count for {top}")
    total = int(found.group(1))
    types = [(int(n), name) for n, name in re.findall(CELL_TYPE, found.group(2), re.M)]
    if sum(n for n, _ in types) != total:
        sys.exit(f"{report}: cell types of {top} do not add up to {total}")
    macros = sum(n for n, name in types if name.startswith(("fakeram", "fakeregfile")))
    return total - macros, macros


def unit_count(report, top):
    text = read(report)
    parts = text.split("=== design hierarchy ===")
    if len(parts) == 2:
        found = re.search(r"^\s+(\d+)\s+\S+\s+" + re.escape(top) + r"\s*$", parts[1], re.M)
    else:
        # A top without submodules has no hierarchy section, only its own block
        block = text.split(f"=== {top} ===")
        found = re.search(CELLS, block[1], re.M) if len(block) == 2 else None
    if not found:
        sys.exit(f"{report}: no cell count for {top}")
    total = int(found.group(1))
    macros = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\S+\s+fake(?:ram|regfile)\w+\s*$", parts[0], re.M))
    return total - macros, macros


def main():
    if sys.argv[1] == "--unit":
        unit, build, report = sys.argv[2:5]
        cells, macros = unit_count(report, "cmb_ddrc")
        print(f"synth-unit {build} {unit}: {cells} cells without {macros} SRAM/regfile macros")
        return
    build, report = sys.argv[1], sys.argv[2]
    cells, macros = flat_count(report, "cmb_ddrc")
    limit = LIMITS[build]
    verdict = "PASS" if cells < limit else "FAIL"
    print(f"synth {build}: {cells} cells (flat netlist) without {macros} SRAM/regfile macros, "
          f"limit {limit}: {verdict}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
