#!/usr/bin/env python3
"""Nets that cross the boundary of every AXI port in a flat netlist, by pin group of cmb_axi_port."""

import argparse
import gzip
import re
from collections import defaultdict

PORT_INSTANCE = re.compile(r"g_port\[(\d+)\]\.u_axi_port\.(?:(u_\w+)\.)?")
UNIT_INSTANCE = re.compile(r"(?:g_sc\[(\d+)\]\.u_subchannel\.(u_\w+)?|(u_\w+)\.)")

# Flat synthesis names flops and macros after their instance path, but ABC gives the
# combinational cells no names. A cell without a name belongs to a port when every
# register it feeds, or every register that feeds it, is in that port.


def read_liberty(paths):
    """Pin directions, clock pins and sequential cells of every library cell."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        pin = None
        depth = 0
        cell_depth = pin_depth = None
        with opener(path, "rt", errors="replace") as text:
            for line in text:
                stripped = line.strip()
                found = re.match(r"cell\s*\(\s*\"?([\w$]+)\"?\s*\)", stripped)
                if found and cell is None:
                    cell = cells.setdefault(found.group(1), {"pins": {}, "clocks": set(), "sequential": False})
                    cell_depth = depth
                elif cell is not None:
                    found = re.match(r"(pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)", stripped)
                    if found and pin is None:
                        pin = found.group(2)
                        pin_depth = depth
                    elif re.match(r"(ff|latch|ff_bank|latch_bank|statetable|memory)\s*\(", stripped):
                        cell["sequential"] = True
                    elif pin is not None:
                        found = re.match(r"direction\s*:\s*(\w+)", stripped)
                        if found and depth == pin_depth + 1:
                            cell["pins"][pin] = found.group(1)
                        if re.match(r"clock\s*:\s*true", stripped) and depth == pin_depth + 1:
                            cell["clocks"].add(pin)
                depth += line.count("{") - line.count("}")
                if pin is not None and depth <= pin_depth:
                    pin = None
                if cell is not None and depth <= cell_depth:
                    if cell["clocks"]:
                        cell["sequential"] = True
                    cell = None
    return cells


class Unclassified(Exception):
    """A crossing that fits no pin group, with the port cells that may be moved out."""

    def __init__(self, message, cells):
        super().__init__(message)
        self.message = message
        self.cells = cells


TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bBhHdD][0-9a-fA-FxXzZ_]+|\[\d+(?::\d+)?\]|[{},]")


class Netlist:
    def __init__(self, path):
        self.widths = {}
        self.inputs = []
        self.outputs = []
        self.cells = []  # (name, type, [(pin, [bits])])
        self.assigns = []
        with open(path, errors="replace") as text:
            body = text.read()

        # Comments and attributes carry no connection
        body = re.sub(r"/\*.*?\*/|\(\*.*?\*\)|//[^\n]*", "", body, flags=re.S)
        for statement in body.split(";"):
            statement = statement.strip()
            if not statement:
                continue
            head = statement.split(None, 1)[0]
            if head in ("module", "endmodule"):
                if head == "endmodule" and len(statement.split()) > 1:
                    raise SystemExit("port_boundary: more than one module in the netlist")
                continue
            if head in ("input", "output", "wire", "inout"):
                self.declare(head, statement)
            elif head == "assign":
                left, right = statement[len("assign"):].split("=", 1)
                self.assigns.append((self.bits(left), self.bits(right)))
            else:
                self.instance(statement)

    def declare(self, kind, statement):
        found = re.match(r"\w+\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[\w$]+)\s*$", statement)
        if not found:
            raise SystemExit(f"port_boundary: unparsed declaration {statement[:120]!r}")
        name = found.group(3).lstrip("\\")
        width = (int(found.group(1)), int(found.group(2))) if found.group(1) else None
        self.widths[name] = width
        if kind == "input":
            self.inputs.append(name)
        elif kind == "output":
            self.outputs.append(name)

    def expand(self, name):
        width = self.widths.get(name)
        if width is None:
            return [name]
        high, low = width
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]

    def bits(self, expression):
        tokens = TOKEN.findall(expression)
        result = []
        position = 0
        while position < len(tokens):
            token = tokens[position]
            position += 1
            if token in "{},":
                continue
            if "'" in token:
                width = int(token.split("'")[0])
                result.extend([None] * width)
                continue
            name = token.lstrip("\\")
            if position < len(tokens) and tokens[position].startswith("["):
                select = tokens[position][1:-1]
                position += 1
                if ":" in select:
                    high, low = (int(part) for part in select.split(":"))
                    step = -1 if high >= low else 1
                    result.extend(f"{name}[{index}]" for index in range(high, low + step, step))
                else:
                    result.append(f"{name}[{select}]")
            else:
                result.extend(self.expand(name))
        return result

    def instance(self, statement):
        found = re.match(r"(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\((.*)\)\s*$", statement, re.S)
        if not found:
            raise SystemExit(f"port_boundary: unparsed statement {statement[:120]!r}")
        connections = []
        for pin, expression in re.findall(r"\.(\w+)\s*\(((?:[^()]|\\\S+)*)\)", found.group(3)):
            connections.append((pin, self.bits(expression)))
        self.cells.append((found.group(2).lstrip("\\"), found.group(1).lstrip("\\"), connections))


def unit_tag(name):
    """Tag of a named register or macro: the port and its half, the subchannel unit, or the top unit."""
    found = PORT_INSTANCE.match(name)
    if found:
        return f"port{found.group(1)}.{found.group(2) or 'top'}"
    found = UNIT_INSTANCE.match(name)
    if found and found.group(1) is not None:
        return f"sc{found.group(1)}.{found.group(2) or 'top'}"
    if found:
        return found.group(3)
    return "top"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    library = read_liberty(args.liberty)
    netlist = Netlist(args.netlist)

    # Tags are bits of one mask per net
    tags = {}

    def tag_bit(tag):
        if tag not in tags:
            tags[tag] = 1 << len(tags)
        return tags[tag]

    # AXI pins of the block belong to their port, the others to no unit
    valid_width = netlist.widths.get("s_axi_awvalid")
    if not valid_width:
        raise SystemExit("port_boundary: the netlist has no s_axi_awvalid vector")
    ports_in_block = abs(valid_width[0] - valid_width[1]) + 1

    def block_pin_bit(port, index, direction):
        if not port.startswith("s_axi_"):
            return tag_bit(f"block {direction}")
        width = netlist.widths.get(port)
        per_port = (abs(width[0] - width[1]) + 1) // ports_in_block if width else 1
        return tag_bit(f"port{index // per_port}.axi")

    driver = {}
    loads = defaultdict(list)
    block_bit = {}
    for port in netlist.inputs:
        for index, bit in enumerate(reversed(netlist.expand(port))):
            driver[bit] = ("input", port)
            block_bit[bit] = block_pin_bit(port, index, "input")
    for port in netlist.outputs:
        for index, bit in enumerate(reversed(netlist.expand(port))):
            loads[bit].append(("output", port, None, bit))
            block_bit[bit] = block_pin_bit(port, index, "output")

    # Pass-through assignments give one net two names
    alias = {}
    for left, right in netlist.assigns:
        for target, source in zip(left, right):
            if target is not None:
                alias[target] = source if source is not None else "constant"

    def resolve(bit):
        while bit in alias:
            bit = alias[bit]
        return bit

    cell_tag = []
    cell_inputs = []
    cell_outputs = []
    sequential = []
    unnamed = re.compile(r"_\d+_$")
    for index, (name, kind, connections) in enumerate(netlist.cells):
        info = library.get(kind)
        if info is None:
            raise SystemExit(f"port_boundary: cell {name} of type {kind} is in no library")
        is_sequential = info["sequential"]
        sequential.append(is_sequential)
        if is_sequential and unnamed.match(name):
            cell_tag.append(tag_bit("unnamed"))
        else:
            cell_tag.append(tag_bit(unit_tag(name)) if is_sequential else 0)
        inputs = []
        outputs = []
        for pin, bits in connections:
            direction = info["pins"].get(pin)
            if direction is None:
                raise SystemExit(f"port_boundary: pin {pin} of {kind} has no direction")
            clock = pin in info["clocks"]
            for bit in bits:
                if bit is None:
                    continue
                bit = resolve(bit)
                if direction == "output":
                    if bit in driver:
                        raise SystemExit(f"port_boundary: net {bit} has two drivers")
                    driver[bit] = ("cell", index, pin)
                    outputs.append(bit)
                else:
                    loads[bit].append(("cell", index, pin if not clock else None))
                    if not clock:
                        inputs.append(bit)
        cell_inputs.append(inputs)
        cell_outputs.append(outputs)

    for target in alias:
        loads[resolve(target)].extend(loads.pop(target, []))

    # Registers and block ports on the far side of every net, depth first. A leaf is
    # a register, a macro or a block pin. A combinational cell passes on the union of
    # its neighbours.
    def reach(nets, leaf, neighbours):
        mask_of = {}
        for net in nets:
            stack = [net]
            while stack:
                current = stack[-1]
                if current in mask_of:
                    stack.pop()
                    continue
                following = neighbours(current)
                pending = [bit for bit in following if bit not in mask_of]
                if pending:
                    stack.extend(pending)
                    continue
                mask = leaf(current)
                for bit in following:
                    mask |= mask_of[bit]
                mask_of[current] = mask
                stack.pop()
        return mask_of

    # Forward, by driver
    def source_leaf(net):
        source = driver.get(net)
        if source is None:
            return 0
        if source[0] == "input":
            return block_bit[net]
        return cell_tag[source[1]] if sequential[source[1]] else 0

    def source_inputs(net):
        source = driver.get(net)
        if source is None or source[0] == "input" or sequential[source[1]]:
            return []
        return cell_inputs[source[1]]

    # Backward, by loads. A clock pin ends the path without a tag.
    def load_leaf(net):
        mask = 0
        for load in loads.get(net, []):
            if load[0] == "output":
                mask |= block_bit[load[3]]
            elif load[2] is not None and sequential[load[1]]:
                mask |= cell_tag[load[1]]
        return mask

    def load_outputs(net):
        return [bit for load in loads.get(net, [])
                if load[0] == "cell" and load[2] is not None and not sequential[load[1]]
                for bit in cell_outputs[load[1]]]

    fanin = reach(list(driver), source_leaf, source_inputs)
    fanout = reach(list(loads), load_leaf, load_outputs)

    # Ports and their tags
    port_mask = defaultdict(int)
    for tag, bit in tags.items():
        found = re.match(r"port(\d+)\.", tag)
        if found:
            port_mask[int(found.group(1))] |= bit
    if not port_mask:
        raise SystemExit("port_boundary: no register of any cmb_axi_port instance in the netlist")
    all_ports = 0
    for mask in port_mask.values():
        all_ports |= mask

    def port_of(mask):
        if mask == 0 or mask & ~all_ports:
            return -1
        for port, bits in port_mask.items():
            if mask & ~bits == 0:
                return port
        return -1

    def names(mask):
        return sorted(tag for tag, bit in tags.items() if mask & bit)

    # Cells of each port: its registers and macros, and unnamed cells that only feed it
    # or are only fed by it
    member = []
    rule = []
    for index, (name, _, _) in enumerate(netlist.cells):
        if sequential[index]:
            found = PORT_INSTANCE.match(name)
            member.append(int(found.group(1)) if found else -1)
            rule.append(None)
            continue
        out_mask = 0
        for bit in cell_outputs[index]:
            out_mask |= fanout.get(bit, 0)
        in_mask = 0
        for bit in cell_inputs[index]:
            in_mask |= fanin.get(bit, 0)
        by_load = port_of(out_mask)
        by_source = port_of(in_mask)
        if by_load >= 0 and by_source >= 0 and by_load != by_source:
            raise SystemExit(f"port_boundary: cell {name} joins port {by_source} to port {by_load}")
        member.append(by_load if by_load >= 0 else by_source)
        rule.append("both" if by_load >= 0 and by_source >= 0 else "load" if by_load >= 0 else "source")

    def half(mask, port):
        return {tag.split(".", 1)[1] for tag in names(mask & port_mask[port])}

    def inside_loads(net, port):
        mask = 0
        for load in loads.get(net, []):
            if load[0] == "cell" and load[2] is not None and member[load[1]] == port:
                index = load[1]
                if sequential[index]:
                    mask |= cell_tag[index]
                else:
                    for bit in cell_outputs[index]:
                        mask |= fanout.get(bit, 0)
        return half(mask, port)

    def input_group(net, port):
        source = driver.get(net)
        if source is None:
            return None
        if source[0] == "input":
            if source[1] in ("rst_n", "por_n"):
                return "rst_n"
            if not source[1].startswith("s_axi_"):
                raise SystemExit(f"port_boundary: block input {source[1]} enters port {port}")
            return source[1]
        units = set(names(fanin.get(net, 0) & ~port_mask[port]))
        units = {re.sub(r"^port\d+\.\w+$", "port", re.sub(r"^sc\d+\.", "sc.", unit)) for unit in units}
        inside = inside_loads(net, port)
        if not units:
            return None
        if units <= {"u_reset_sync", "u_por_sync"}:
            return "rst_n"
        read = "u_rd" in inside and "u_wr" not in inside
        write = "u_wr" in inside and "u_rd" not in inside
        if units & {"sc.u_port_arb", "u_bw_cap"}:
            if read:
                return "arb_port_rd_ready"
            if write:
                return "arb_port_wr_ready"
        elif "sc.u_datapath" in units:
            if read:
                return "dp_port_ret"
            if write:
                return "dp_port_fetch_req"
        elif units == {"u_regs"}:
            return "cfg"
        cells = [load[1] for load in loads[net]
                 if load[0] == "cell" and load[2] is not None and member[load[1]] == port]
        raise Unclassified(f"port_boundary: net {net} enters port {port} from {sorted(units)} "
                           f"into {sorted(inside)}, which is no pin group",
                           cells if all(rule[index] == "load" for index in cells) else [])

    def output_group(net, port, outside):
        ports = {load[1] for load in outside if load[0] == "output"}
        if ports:
            if len(ports) > 1 or not next(iter(ports)).startswith("s_axi_"):
                raise SystemExit(f"port_boundary: net {net} leaves port {port} to {sorted(ports)}")
            return next(iter(ports))
        mask = 0
        for load in outside:
            index = load[1]
            if sequential[index]:
                mask |= cell_tag[index]
            else:
                for bit in cell_outputs[index]:
                    mask |= fanout.get(bit, 0)
        units = {re.sub(r"^sc\d+\.", "sc.", unit) for unit in names(mask & ~port_mask[port])}
        inside = half(fanin.get(net, 0), port)
        if "sc.u_port_arb" in units:
            if "u_rd" in inside and "u_wr" not in inside:
                return "port_arb_rd"
            if "u_wr" in inside and "u_rd" not in inside:
                return "port_arb_wr"
        elif "sc.u_datapath" in units:
            if "u_wr" in inside and "u_rd" not in inside:
                return "port_dp_fetch_data"
        elif units and units <= {"u_init_power", "u_regs", "u_scrub", "top", "block output"}:
            return "port_idle"
        source = driver[net][1]
        movable = rule[source] == "source" and {"u_rd", "u_wr"} <= inside
        raise Unclassified(f"port_boundary: net {net} leaves port {port} from {sorted(inside)} "
                           f"to {sorted(units)}, which is no pin group", [source] if movable else [])

    def find_crossings():
        crossings = []
        counts = defaultdict(int)
        faults = []
        for net in sorted(set(driver) | set(loads)):
            crossings.extend(net_crossings(net, faults))
        for direction, port, group, net, targets in crossings:
            counts[(direction, group, port)] += 1
        return crossings, counts, faults

    def net_crossings(net, faults):
        found = []
        source = driver.get(net)
        source_port = member[source[1]] if source and source[0] == "cell" else -1
        entered = set()
        outside = []
        for load in loads.get(net, []):
            if load[0] == "output":
                outside.append(load)
                continue
            if load[2] is None:
                continue
            load_port = member[load[1]]
            if load_port != source_port:
                if load_port >= 0:
                    entered.add(load_port)
                outside.append(load)
        for port in sorted(entered):
            try:
                group = input_group(net, port)
            except Unclassified as fault:
                faults.append(fault)
                continue
            if group is not None:
                targets = sorted({netlist.cells[load[1]][0] for load in loads[net]
                                  if load[0] == "cell" and load[2] is not None and member[load[1]] == port})
                found.append(("input", port, group, net, targets))
        if source_port >= 0 and outside:
            try:
                group = output_group(net, source_port, outside)
            except Unclassified as fault:
                faults.append(fault)
                return found
            targets = ["@output" if load[0] == "output" else netlist.cells[load[1]][0] for load in outside]
            found.append(("output", source_port, group, net, targets))
        return found

    # Synthesis can pull the first gates of a neighbouring unit into a port's cone. The
    # arbiter compares the QoS of a port's read and write heads, and that comparator
    # sees only the port's own pins, so the source rule counts it in the port. The last
    # gate of a grant can feed only the port's FIFO, so the load rule counts it in. The
    # crossing at such a gate fits no pin group, so we move the gate out of the port once
    # and classify again, and anything that still fits no group stops the run.
    crossings, counts, faults = find_crossings()
    moved = []
    if faults:
        for fault in faults:
            if not fault.cells:
                raise SystemExit(fault.message)
            for index in fault.cells:
                if member[index] >= 0:
                    member[index] = -1
                    moved.append(index)
        crossings, counts, faults = find_crossings()
        if faults:
            raise SystemExit(faults[0].message)

    with open(args.output, "w") as table:
        for direction, port, group, net, targets in sorted(crossings, key=lambda c: c[:4]):
            table.write("\t".join([direction, str(port), group, net] + targets) + "\n")

    # Summary: crossings of every group on every port, and the cells each port holds
    ports = sorted(port_mask)
    cells = defaultdict(int)
    for port in member:
        cells[port] += 1
    print("port_boundary: cells per port " + ", ".join(f"{port}: {cells[port]}" for port in ports))
    if moved:
        print(f"port_boundary: {len(moved)} cells moved out of their port: "
              + ", ".join(sorted(netlist.cells[index][0] for index in moved)))
    for direction, group in sorted({(key[0], key[1]) for key in counts}):
        figures = ", ".join(str(counts[(direction, group, port)]) for port in ports)
        print(f"port_boundary: {direction} {group}: {figures}")


if __name__ == "__main__":
    main()
