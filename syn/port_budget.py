#!/usr/bin/env python3
"""Check the pin budgets of syn/port_budget.txt against the nets between laid-out units."""

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

# Glue cells that Yosys leaves between units, walked through bit to bit
COMBINATIONAL = {
    "$and", "$or", "$xor", "$xnor", "$not", "$logic_and", "$logic_or", "$logic_not",
    "$reduce_and", "$reduce_or", "$reduce_xor", "$reduce_bool", "$eq", "$ne", "$mux",
    "$pmux", "$add", "$sub", "$shl", "$shr", "$lt", "$le", "$gt", "$ge", "$pos", "$bmux",
}
FLOPS = {"$dff", "$adff", "$aldff", "$dffe", "$adffe", "$sdff", "$sdffe", "$dffsr"}
IGNORED = {"$scopeinfo"}


class BudgetError(Exception):
    pass


def parse_bits(text):
    bits = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        bits.update(range(int(low), int(high or low) + 1))
    return bits


class Budget:
    """Port delays in ps of one unit pin, as syn/constraints.sdc sets them."""

    def __init__(self, path):
        self.period = None
        self.block = {}
        self.rows = defaultdict(list)
        self.used = set()
        for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            where = f"{path}:{number}"
            if line[0] == "period":
                self.period = float(line[1])
            elif line[0] == "block":
                self.block[line[1]] = (float(line[2]), float(line[3]))
            elif line[0] == "pin":
                name, share = line[1], float(line[2])
                rest = line[3:]
                bits = None
                if rest and rest[0].startswith("bits="):
                    bits = parse_bits(rest.pop(0)[5:])
                if not 0.0 < share < 1.0:
                    raise BudgetError(f"{where}: share {share} of {name} is outside the period")
                # A share outside 0.30 to 0.70 leaves one side less than the block rule
                if not 0.30 <= share <= 0.70 and not rest:
                    raise BudgetError(f"{where}: share {share} of {name} needs a reason")
                self.rows[name].append((bits, share, number))
            else:
                raise BudgetError(f"{where}: unknown row {line[0]}")
        if self.period is None or set(self.block) != {"input", "output"}:
            raise BudgetError(f"{path}: needs period, block input and block output rows")

    def share(self, port, bit):
        found = None
        for bits, share, number in self.rows.get(port, []):
            if bits is None or bit in bits:
                # Rows with bits override the row without
                if found is None or bits is not None:
                    found = (share, number)
        if found is not None:
            self.used.add((port, found[1]))
        return None if found is None else found[0]

    def delays(self, port, bit, direction):
        """(max, min, listed) of one pin bit, in ps."""
        share = self.share(port, bit)
        if share is None:
            high, low = self.block[direction]
            return high * self.period, low * self.period, False
        if direction == "input":
            return share * self.period, 0.0, True
        return (1.0 - share) * self.period, 0.0, True


def read_fragment(path):
    """Pin delays of the two-channel AXI port: {(direction, pattern): (max, min)}."""
    delays = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"cmb_port_delay\s+(input|output)\s+(\{[^}]*\}|\S+)\s+(\S+)\s+(\S+)", line)
        if match:
            direction, pins, high, low = match.groups()
            for pin in pins.strip("{}").split():
                delays[(direction, pin)] = (float(high), float(low))
    return delays


class Design:
    """Bit-level connections of the top after flattening, with the units as cells."""

    def __init__(self, json_path, units):
        top = json.loads(Path(json_path).read_text())["modules"]["cmb_ddrc"]
        self.names = {}
        for name, net in top["netnames"].items():
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int) and (bit not in self.names or name.count(".") == 0):
                    self.names[bit] = f"{name}[{index}]"
        self.drivers = defaultdict(list)
        self.loads = defaultdict(list)
        self.unit_pins = []
        for port, info in top["ports"].items():
            for index, bit in enumerate(info["bits"]):
                if info["direction"] == "input":
                    self.drivers[bit].append(("block", port, index))
                else:
                    self.loads[bit].append(("block", port, index))
        for cell_name, cell in top["cells"].items():
            kind = cell["type"]
            module = kind.split("$", 1)[0] if not kind.startswith("$") else kind
            if kind in IGNORED:
                continue
            if module in units:
                instance = kind.split("$", 1)[1] if "$" in kind else cell_name
                instance = instance.removeprefix("cmb_ddrc.")
                for port, bits in cell["connections"].items():
                    direction = cell["port_directions"][port]
                    for index, bit in enumerate(bits):
                        pin = (module, instance, port, index, direction)
                        self.unit_pins.append((pin, bit))
                        if direction == "input":
                            self.loads[bit].append(("unit", pin))
                        else:
                            self.drivers[bit].append(("unit", pin))
            elif kind in COMBINATIONAL:
                outputs = [b for p, bits in cell["connections"].items()
                           if cell["port_directions"][p] == "output" for b in bits]
                inputs = [b for p, bits in cell["connections"].items()
                          if cell["port_directions"][p] == "input" for b in bits]
                for bit in outputs:
                    self.drivers[bit].append(("glue", inputs))
                for bit in inputs:
                    self.loads[bit].append(("glue", outputs))
            elif kind in FLOPS:
                for bit in cell["connections"]["Q"]:
                    self.drivers[bit].append(("flop", cell_name))
                for port in ("D", "AD"):
                    for bit in cell["connections"].get(port, []):
                        self.loads[bit].append(("flop", cell_name))
            else:
                raise BudgetError(f"top-level cell {cell_name} of type {kind} is not handled")

    def sources(self, bit, seen=None):
        """Unit output pins, block inputs, flops and constants that drive a bit."""
        seen = set() if seen is None else seen
        if not isinstance(bit, int):
            return [("constant", bit)]
        if bit in seen:
            return []
        seen.add(bit)
        found = []
        if not self.drivers[bit]:
            found.append(("undriven", self.names.get(bit, str(bit))))
        for driver in self.drivers[bit]:
            if driver[0] == "glue":
                for source in driver[1]:
                    found += self.sources(source, seen)
            else:
                found.append(driver)
        return found

    def sinks(self, bit, seen=None):
        """Unit input pins, block outputs and flops that a bit reaches."""
        seen = set() if seen is None else seen
        if not isinstance(bit, int) or bit in seen:
            return []
        seen.add(bit)
        found = []
        for load in self.loads[bit]:
            if load[0] == "glue":
                for sink in load[1]:
                    found += self.sinks(sink, seen)
            else:
                found.append(load)
        return found


def pin_name(pin):
    module, instance, port, _, _ = pin
    return f"{instance}.{port} ({module})"


def check_build(design, budget, fragment):
    period = budget.period
    block_in = budget.block["input"]
    block_out = budget.block["output"]
    failures = defaultdict(set)
    nets = set()

    def delays(pin):
        module, _, port, index, direction = pin
        high, low, listed = budget.delays(port, index, direction)
        # The two-channel AXI port takes the stricter of its fragment and the table
        if fragment is not None and module == "cmb_axi_port" and (direction, port) in fragment:
            fragment_high, fragment_low = fragment[(direction, port)]
            high, low = max(high, fragment_high), min(low, fragment_low)
        return high, low, listed

    def fail(text, pin):
        failures[text].add(pin[3])

    for pin, bit in design.unit_pins:
        module, _, port, _, direction = pin
        if port == "clk":
            continue
        high, low, listed = delays(pin)
        if direction == "output":
            for sink in design.sinks(bit):
                if sink[0] == "block" and (high < block_out[0] * period or low > block_out[1] * period):
                    fail(f"{pin_name(pin)} to block pin {sink[1]}: looser than the block rule", pin)
                elif sink[0] == "flop":
                    fail(f"{pin_name(pin)}: cannot place its net, it ends in top-level flop {sink[1]}", pin)
            continue
        for source in design.sources(bit):
            if source[0] == "unit":
                driver = source[1]
                out_high, out_low, _ = delays(driver)
                nets.add((driver[0], driver[2], module, port))
                if out_high + high < period:
                    fail(f"{pin_name(driver)} to {pin_name(pin)}: output max {out_high:.0f} + "
                         f"input max {high:.0f} < {period:.0f} ps", pin)
                if low + out_low > 0:
                    fail(f"{pin_name(driver)} to {pin_name(pin)}: input min {low:.0f} ps is later "
                         f"than the {0.0 - out_low:.0f} ps that output min guarantees", pin)
            elif source[0] == "block":
                if high < block_in[0] * period or low > block_in[1] * period:
                    fail(f"{pin_name(pin)} from block pin {source[1]}: looser than the block rule", pin)
            elif source[0] == "flop":
                nets.add(("top", source[1], module, port))
                if not listed:
                    fail(f"{pin_name(pin)} from top-level flop {source[1]}: no budget row", pin)
            elif source[0] == "undriven":
                fail(f"{pin_name(pin)}: cannot place its net, {source[1]} is undriven", pin)
    report = [f"{text} ({len(bits)} bits)" for text, bits in sorted(failures.items())]
    return nets, report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--budget", required=True, type=Path)
    parser.add_argument("--fragment", type=Path, help="pin delays of the two-channel AXI port")
    parser.add_argument("--units", required=True, help="laid-out units, space separated")
    parser.add_argument("--nets", action="store_true", help="list the nets between units")
    parser.add_argument("builds", nargs="+", help="build=connections.json")
    args = parser.parse_args()

    units = set(args.units.split())
    try:
        budget = Budget(args.budget)
        fragment = read_fragment(args.fragment) if args.fragment else None
        failed = 0
        for entry in args.builds:
            build, _, json_path = entry.partition("=")
            design = Design(json_path, units)
            missing = units - {pin[0] for pin, _ in design.unit_pins}
            if missing:
                raise BudgetError(f"no instance of {', '.join(sorted(missing))} in the {build} build")
            nets, failures = check_build(design, budget, fragment if build == "dual" else None)
            if args.nets:
                for net in sorted(nets):
                    print(f"budget-check {build}: net {net[0]}.{net[1]} to {net[2]}.{net[3]}")
            for failure in failures[:40]:
                print(f"budget-check {build}: FAIL {failure}")
            if len(failures) > 40:
                print(f"budget-check {build}: ... {len(failures) - 40} more")
            print(f"budget-check {build}: {len(nets)} nets into units checked, {len(failures)} failures")
            failed += bool(failures)
        unused = [f"{name} (line {number})" for name, rows in budget.rows.items()
                  for _, _, number in rows if (name, number) not in budget.used]
        if unused:
            print(f"budget-check: FAIL rows that match no unit pin: {', '.join(unused)}")
            failed += 1
    except (BudgetError, OSError, KeyError, json.JSONDecodeError) as error:
        print(f"budget-check: ERROR {error}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
