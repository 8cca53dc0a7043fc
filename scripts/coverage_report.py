#!/usr/bin/env python3
"""RTL line and branch coverage and test-plan cover points from a Verilator coverage file."""

import argparse
import os
import re
import sys
from collections import defaultdict

COVER_FILE = "dv/tb/cmb_cover.sv"
# Cover points of the two-channel cases exist only in the build of that name
DUAL_PREFIX = "cov_dual_"
DUAL_BUILD = "dual"


def parse_data(path, problems):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if number == 1 and text.startswith("# SystemC::Coverage-"):
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                problems.append(f"{path}:{number}: unparsed line: {text.strip()[:80]}")
                continue
            fields = {}
            for part in match.group(1).split("\x01"):
                if "\x02" in part:
                    key, value = part.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def declared_cover_points(problems):
    try:
        with open(COVER_FILE, encoding="utf-8") as handle:
            return set(re.findall(r"^\s*(cov_\w+)\s*:\s*$", handle.read(), re.M))
    except OSError as error:
        problems.append(f"cannot read the test plan's cover points: {error}")
        return set()


def line_set(spec, default):
    lines = set()
    if not spec:
        return {default}
    for item in spec.split(","):
        if "-" in item:
            first, last = item.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif item:
            lines.add(int(item))
    return lines or {default}


def rtl_file(path):
    norm = os.path.normpath(path)
    return os.path.basename(os.path.dirname(norm)) == "rtl" and norm.endswith(".sv")


def read_exclusions(path):
    ranges = []
    problems = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            match = re.match(r"^(\S+\.sv):(\d+)(?:-(\d+))?$", parts[0])
            if not match:
                problems.append(f"{path}:{number}: expected file:first-last, got '{parts[0]}'")
                continue
            if len(parts) < 2 or len(parts[1].strip()) < 10:
                problems.append(f"{path}:{number}: exclusion of {parts[0]} has no reason")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            ranges.append((os.path.normpath(match.group(1)), first, last, parts[1].strip(), number))
    return ranges, problems


def excluded_by(ranges, name, line):
    for index, (path, first, last, _, _) in enumerate(ranges):
        if path == name and first <= line <= last:
            return index
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Verilator 5.052 --coverage-line writes these points. An if with an else gets line points
# for both arms, an if without one gets branch points, where the implicit else has no line
# range, and the then-arm of an if whose else is another if is a line point named elsif.
# A case item is a line point, and the arms of ?: are branch points.
STATEMENTS = {"block", "case", "if", "else", "elsif"}
ARMS = {"case", "if", "else", "elsif", "cond_then", "cond_else"}
KINDS = {("line", "block"), ("line", "case"), ("line", "if"), ("line", "else"), ("line", "elsif"),
         ("branch", "if"), ("branch", "else"), ("branch", "cond_then"), ("branch", "cond_else")}


def measure(points, ranges, used, problems):
    """Line and branch states of the RTL in one build's points."""
    code = defaultdict(int)
    code_lines = {}
    for point in points:
        name = os.path.normpath(point.get("f", ""))
        kind = point.get("t", "")
        if kind not in ("line", "branch") or not rtl_file(name):
            continue
        if (kind, point.get("o", "")) not in KINDS:
            problems.append(f"{name}:{point.get('l')}: unknown {kind} point '{point.get('o', '')}'")
            continue
        line = int(point.get("l", 0))
        key = (name, line, int(point.get("n", 0)), point.get("o", ""), kind)
        code[key] += point["count"]
        # The implicit else of an if has no statements and so no lines
        code_lines[key] = line_set(point.get("S", ""), line) if "S" in point else set()

    # Lines: a source line of a statement block is covered when every block containing it ran
    line_state = {}
    for key, count in code.items():
        if key[3] not in STATEMENTS:
            continue
        for line in code_lines[key]:
            index = excluded_by(ranges, key[0], line)
            if index is not None:
                used[index] += 1
                continue
            where = (key[0], line)
            line_state[where] = line_state.get(where, True) and count > 0

    # Branches: every arm of every if and ?:, the implicit else included, and every case item
    branch_state = {}
    for key, count in code.items():
        if key[3] not in ARMS:
            continue
        index = excluded_by(ranges, key[0], key[1])
        if index is not None:
            used[index] += 1
            continue
        branch_state[key] = count > 0
    return line_state, branch_state


def print_arms(branch_state):
    groups = {"if and else": ("if", "else", "elsif"), "case items": ("case",), "?: arms": ("cond_then", "cond_else")}
    parts = []
    for label, names in groups.items():
        arms = [hit for key, hit in branch_state.items() if key[3] in names]
        parts.append(f"{label} {sum(arms)}/{len(arms)}")
    print(f"{'branch arms':<22}" + ", ".join(parts))


def print_units(build, line_state, branch_state):
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), hit in line_state.items():
        per_unit[name][0] += hit
        per_unit[name][1] += 1
    for key, hit in branch_state.items():
        per_unit[key[0]][2] += hit
        per_unit[key[0]][3] += 1

    print(f"{build} build:")
    print(f"{'unit':<22}{'lines':>22}{'branches':>22}")
    totals = [0, 0, 0, 0]
    for name in sorted(per_unit):
        lh, lt, bh, bt = per_unit[name]
        totals = [a + b for a, b in zip(totals, per_unit[name])]
        unit = os.path.splitext(os.path.basename(name))[0]
        print(f"{unit:<22}{percent(lh, lt):>9.1f}% {lh:>5}/{lt:<5}{percent(bh, bt):>9.1f}% {bh:>5}/{bt:<5}")
    lh, lt, bh, bt = totals
    print(f"{'total':<22}{percent(lh, lt):>9.1f}% {lh:>5}/{lt:<5}{percent(bh, bt):>9.1f}% {bh:>5}/{bt:<5}")
    print_arms(branch_state)
    return totals


def write_uncovered(path, states):
    with open(path, "w", encoding="utf-8") as out:
        out.write("# Uncovered RTL lines and branch arms per build, written by scripts/coverage_report.py\n")
        sources = {}
        for build, (line_state, branch_state) in states.items():
            missing = sorted({(n, l, "line") for (n, l), hit in line_state.items() if not hit}
                             | {(k[0], k[1], k[3]) for k, hit in branch_state.items() if not hit})
            for name, line, what in missing:
                if name not in sources:
                    try:
                        with open(name, encoding="utf-8") as handle:
                            sources[name] = handle.read().splitlines()
                    except OSError:
                        sources[name] = []
                text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
                out.write(f"{build}: {name}:{line}: {what}: {text}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, action="append", metavar="BUILD=FILE",
                        help="merged coverage data of one build, given once per build")
    parser.add_argument("--exclusions", required=True, help="file:first-last reason, one a line")
    parser.add_argument("--min", type=float, default=90.0, help="line and branch threshold in percent")
    parser.add_argument("--uncovered", help="write every uncovered line and branch here")
    args = parser.parse_args()

    checks = []
    data_problems = []
    ranges, problems = read_exclusions(args.exclusions)
    for problem in problems:
        print(f"ERROR {problem}")
    used = [0] * len(ranges)

    # Points of one source location are merged over instances and benches, per build
    states = {}
    cover = {}
    for item in args.data:
        build, _, path = item.partition("=")
        if not path or not os.path.exists(path):
            data_problems.append(f"no data file for the {build} build ({path or 'none given'})")
            continue
        points = parse_data(path, data_problems)
        cover[build] = defaultdict(int)
        for point in points:
            if point.get("t", "") == "user" and os.path.normpath(point.get("f", "")) == os.path.normpath(COVER_FILE):
                cover[build][point.get("o", "?")] += point["count"]
        states[build] = measure(points, ranges, used, data_problems)
    # A unit that one build measures and another lacks points to a missing or partial data file
    units = {build: {key[0] for key in line_state} | {key[0] for key in branch_state}
             for build, (line_state, branch_state) in states.items()}
    for build, names in units.items():
        for name in sorted(set().union(*units.values()) - names):
            data_problems.append(f"{name} has no points in the {build} build")
    for problem in data_problems:
        print(f"ERROR {problem}")

    for build, (line_state, branch_state) in states.items():
        lh, lt, bh, bt = print_units(build, line_state, branch_state)
        checks.append((f"lines {build}", lt > 0 and percent(lh, lt) >= args.min,
                       f"{percent(lh, lt):.1f}% of {lt}, need {args.min:g}%"))
        checks.append((f"branches {build}", bt > 0 and percent(bh, bt) >= args.min,
                       f"{percent(bh, bt):.1f}% of {bt}, need {args.min:g}%"))
    print(f"excluded: {len(ranges)} ranges")

    for index, (path, first, last, _, number) in enumerate(ranges):
        if not used[index]:
            problems.append(f"{args.exclusions}:{number}: {path}:{first}-{last} excludes no coverage point")
            print(f"ERROR {problems[-1]}")

    if args.uncovered:
        write_uncovered(args.uncovered, states)

    # Every build's data must hold each cover property of its build, hit or not. A common
    # point must be hit on some build, and a two-channel point on the two-channel build.
    plan_problems = []
    declared = declared_cover_points(plan_problems)
    builds = list(cover)
    print(f"cover points, {', '.join(builds)}:")
    required = []
    for label in sorted(declared | {label for counts in cover.values() for label in counts}):
        dual_only = label.startswith(DUAL_PREFIX)
        states_text = []
        for build in builds:
            counts = cover[build]
            expected = label in declared and (not dual_only or build == DUAL_BUILD)
            if label not in counts:
                states_text.append(f"{build} MISSING" if expected else f"{build} -")
                if expected:
                    plan_problems.append(f"cover point {label} missing from the {build} data")
            else:
                states_text.append(f"{build} hit {counts[label]}" if counts[label] else f"{build} NOT HIT")
                if label not in declared:
                    plan_problems.append(f"cover point {label} of the {build} data not found in {COVER_FILE}")
                elif not expected:
                    plan_problems.append(f"two-channel cover point {label} in the {build} data")
        if label in declared and (not dual_only or DUAL_BUILD in builds):
            where = [DUAL_BUILD] if dual_only else builds
            required.append((label, any(cover[build].get(label) for build in where)))
        print(f"  {label:<28} " + ", ".join(states_text))
    for problem in plan_problems:
        print(f"ERROR {problem}")
    data_problems += plan_problems

    checks += [
        ("data", not data_problems and len(states) == len(args.data),
         f"{len(states)} of {len(args.data)} builds read, {len(data_problems)} problems"),
        ("cover points", bool(declared) and len(states) == len(args.data) and all(hit for _, hit in required),
         f"{sum(hit for _, hit in required)} of {len(required)} hit"),
        ("exclusions", not problems, f"{len(ranges)} ranges, {len(problems)} problems"),
    ]
    passed = 0
    failed = 0
    for name, ok, detail in checks:
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
        passed += ok
        failed += not ok
    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
