#!/usr/bin/env python3
"""Cells of every module instance of a synthesized build, submodules included, SRAM macros excluded."""
import re
import sys


def parse(report):
    text = open(report).read().split("=== design hierarchy ===")[0]
    modules = {}
    for name, body in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", text, re.M | re.S):
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells\s*$", body, re.M)
        types = re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)\s*$", body, re.M)
        modules[name] = (int(cells.group(1)) if cells else 0, [(int(n), t) for n, t in types])
    return modules


def inclusive(modules, name, memo):
    if name in memo:
        return memo[name]
    local, types = modules[name]
    total = local
    for count, cell in types:
        if cell in modules:
            total += count * (inclusive(modules, cell, memo) - 1)
        elif cell.startswith("fake"):
            total -= count
    memo[name] = total
    return total


def main():
    report = sys.argv[1]
    modules = parse(report)
    if not modules:
        sys.exit(f"{report}: no module statistics")
    memo = {}
    rows = sorted(((name.split("$", 1)[-1] if "$" in name else name, name.split("$", 1)[0],
                    inclusive(modules, name, memo)) for name in modules), key=lambda r: r[0])
    for path, unit, cells in rows:
        print(f"{cells:9d}  {unit:24s} {path}")


if __name__ == "__main__":
    main()
