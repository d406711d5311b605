#!/usr/bin/env python3
"""Check that every signal crossing a unit boundary of the linked top leaves a register and
meets at most one level of logic before the next register.

usage: syn/check_boundary.py --linked LINKED.v --top ldb_top --out REPORT LIBERTY...

The units are the block instances of the top. A buffer or an inverter is not counted as a
level of logic. A top-level port counts as a register outside the block, as the port budget
of the constraints assumes.
"""

import argparse
import gzip
import re
import sys
from collections import defaultdict

LIMIT = 3
CONSTANT = re.compile(r"^\d+'[bh][0-9a-fA-FxXzZ]+$")
NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?" + NAME + r"\s*;")
WIRE_DECL = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s+)?" + NAME + r"\s*;")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;\s*$")
INSTANCE = re.compile(r"^\s*" + NAME + r"\s+" + NAME + r"\s*\(\s*$")
BIT = re.compile(NAME + r"(?:\s*\[(\d+)(?::(\d+))?\])?")
LIB_CELL = re.compile(r"cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIB_PIN = re.compile(r"(pin|bus)\s*\(\s*\"?([\w$\[\]]+)\"?\s*\)")
LIB_STATE = re.compile(r"(ff|latch|ff_bank|latch_bank|memory|statetable)\s*\(")
LIB_DIRECTION = re.compile(r"direction\s*:\s*(\w+)")
LIB_FUNCTION = re.compile(r"function\s*:\s*\"([^\"]*)\"")
LIB_CLOCK = re.compile(r"clock\s*:\s*true")


class ParseError(Exception):
    pass


def read_liberty(paths):
    """Cell name to (kind, input pins, output pins); kind is seq, buffer, tie or logic."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as text:
            cell = None
            depth = 0
            cell_depth = 0
            pin = None
            pin_depth = 0
            for line in text:
                stripped = line.strip()
                match = LIB_CELL.match(stripped) if stripped.startswith("cell") else None
                if match and cell is None:
                    cell = {"name": match.group(1), "inputs": set(), "outputs": {}, "seq": False}
                    cell_depth = depth
                elif cell is not None:
                    match = LIB_PIN.match(stripped) if stripped[:1] in ("p", "b") else None
                    if match and pin is None:
                        pin = {"name": match.group(2), "direction": None, "function": None}
                        pin_depth = depth
                    elif stripped[:1] in ("f", "l", "m", "s") and LIB_STATE.match(stripped):
                        cell["seq"] = True
                    elif pin is not None:
                        if stripped.startswith("direction"):
                            pin["direction"] = LIB_DIRECTION.match(stripped).group(1)
                        elif stripped.startswith("function"):
                            pin["function"] = LIB_FUNCTION.match(stripped).group(1).replace(" ", "")
                        elif stripped.startswith("clock") and LIB_CLOCK.match(stripped):
                            cell["seq"] = True
                depth += line.count("{") - line.count("}")
                if pin is not None and depth <= pin_depth:
                    if pin["direction"] == "input":
                        cell["inputs"].add(pin["name"])
                    elif pin["direction"] in ("output", "inout"):
                        cell["outputs"][pin["name"]] = pin["function"]
                    pin = None
                if cell is not None and depth <= cell_depth:
                    cells[cell["name"]] = classify(cell)
                    cell = None
    if not cells:
        raise ParseError("no cells in the Liberty files")
    return cells


def classify(cell):
    inputs, outputs = cell["inputs"], cell["outputs"]
    if cell["seq"]:
        kind = "seq"
    elif not inputs and all(function in ("0", "1") for function in outputs.values()):
        kind = "tie"
    elif len(inputs) == 1 and len(outputs) == 1:
        (source,) = inputs
        function = next(iter(outputs.values())) or ""
        kind = "buffer" if function.strip("()") in (source, "!" + source) else "logic"
    else:
        kind = "logic"
    return kind, inputs, set(outputs)


def split_bits(text, widths):
    """The bits of a connection, most significant first."""
    text = text.strip()
    if text in widths:
        high, low = widths[text]
        return [f"{text}[{i}]" for i in range(high, low - 1, -1)]
    if text.endswith("]") and ":" not in text and " " not in text and text[0] != "\\":
        return [text]
    if text.isidentifier():
        return [text]
    if text.startswith("{"):
        if not text.endswith("}"):
            raise ParseError(f"unclosed concatenation {text[:60]}")
        bits = []
        for part in text[1:-1].split(","):
            bits.extend(split_bits(part, widths))
        return bits
    if text == "":
        return []
    if CONSTANT.match(text):
        width = int(text.split("'")[0])
        return ["1'b0"] * width
    match = BIT.fullmatch(text)
    if not match:
        raise ParseError(f"cannot read the connection {text[:60]}")
    name, high, low = match.group(1), match.group(2), match.group(3)
    if high is None:
        if name in widths:
            high, low = widths[name]
            return [f"{name}[{i}]" for i in range(high, low - 1, -1)]
        return [name]
    if low is None:
        return [f"{name}[{high}]"]
    step = -1 if int(high) >= int(low) else 1
    return [f"{name}[{i}]" for i in range(int(high), int(low) + step, step)]


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.direction = {}
        self.widths = {}
        self.instances = []
        self.drivers = {}
        self.loads = defaultdict(list)
        self.forward = {}
        self.backward = {}
        self.bits = {}
        self.position = {}

    def port_bits(self, port):
        if port not in self.bits:
            self.bits[port] = self.expand(port)
            self.position[port] = {bit: index for index, bit in enumerate(self.bits[port])}
        return self.bits[port]

    def expand(self, port):
        if port in self.widths:
            high, low = self.widths[port]
            return [f"{port}[{i}]" for i in range(high, low - 1, -1)]
        return [port]


def read_netlist(path, cells):
    """Yield one module at a time, so that each can be summed up and dropped."""
    with open(path) as text:
        module = None
        header = ""
        instance = None
        for number, line in enumerate(text, 1):
            if module is None:
                if line.startswith("module ") or header:
                    header += line
                    if ";" in line:
                        name = re.match(r"module\s+" + NAME, header).group(1)
                        module = Module(name)
                        header = ""
                continue
            stripped = line.strip()
            try:
                if instance is not None:
                    if stripped == ");":
                        finish_instance(module, instance, cells)
                        instance = None
                        continue
                    open_at = stripped.find("(")
                    close_at = stripped.rfind(")")
                    if not stripped.startswith(".") or open_at < 0 or close_at < open_at:
                        raise ParseError("cannot read the pin connection")
                    instance[2].append((stripped[1:open_at].strip(), stripped[open_at + 1:close_at]))
                    continue
                if stripped.startswith("endmodule"):
                    yield module
                    module = None
                    continue
                if not stripped or stripped.startswith("//") or stripped.startswith("/*"):
                    continue
                match = PORT_DECL.match(line)
                if match:
                    direction, high, low, name = match.groups()
                    module.ports.append(name)
                    module.direction[name] = direction
                    if high is not None:
                        module.widths[name] = (int(high), int(low))
                    continue
                match = WIRE_DECL.match(line)
                if match:
                    high, low, name = match.groups()
                    if high is not None:
                        module.widths[name] = (int(high), int(low))
                    continue
                match = ASSIGN.match(line)
                if match:
                    left = split_bits(match.group(1), module.widths)
                    right = split_bits(match.group(2), module.widths)
                    if len(left) != len(right):
                        raise ParseError("assignment of unequal widths")
                    for target, source in zip(left, right):
                        module.instances.append(("=", "assign", {"A": [source], "Y": [target]}))
                        index = len(module.instances) - 1
                        add_load(module, source, index, "A")
                        add_driver(module, target, index, "Y")
                    continue
                match = INSTANCE.match(line)
                if match:
                    instance = [match.group(1), match.group(2), []]
                    continue
                raise ParseError("cannot read the line")
            except ParseError as error:
                raise ParseError(f"{path}:{number}: {error}: {stripped[:80]}") from None
        if module is not None or instance is not None:
            raise ParseError(f"{path}: the file ends inside a module")


def add_load(module, bit, index, pin):
    if bit != "1'b0":
        module.loads[bit].append((index, pin))


def add_driver(module, bit, index, pin):
    if bit in module.drivers:
        raise ParseError(f"{bit} has two drivers")
    module.drivers[bit] = (index, pin)


def finish_instance(module, instance, cells):
    kind, name, connections = instance
    pins = {}
    for pin, text in connections:
        pins[sys.intern(pin)] = tuple(sys.intern(bit) for bit in split_bits(text, module.widths))
    # names are kept for the instances of the top only, to save memory on large blocks
    module.instances.append((sys.intern(kind), name if kind in modules_done else None, pins))
    index = len(module.instances) - 1
    known = modules_done.get(kind)
    for pin, bits in pins.items():
        if known is not None:
            if pin not in known.direction:
                raise ParseError(f"{kind} has no port {pin}")
            output = known.direction[pin] == "output"
            ports = known.port_bits(pin)
            if len(ports) != len(bits):
                raise ParseError(f"port {pin} of {kind} is connected with {len(bits)} bits")
            for port, bit in zip(ports, bits):
                (add_driver if output else add_load)(module, bit, index, port)
        elif kind in cells:
            _, inputs, outputs = cells[kind]
            if pin in outputs:
                for bit in bits:
                    add_driver(module, bit, index, pin)
            elif pin in inputs:
                for bit in bits:
                    add_load(module, bit, index, pin)
            else:
                raise ParseError(f"{kind} has no pin {pin}")
        else:
            raise ParseError(f"{kind} is neither a cell nor a module read before")


modules_done = {}


def cell_kind(cells, kind):
    if kind == "=":
        return "buffer"
    return cells[kind][0]


def forward(module, bit, cells):
    """Logic levels from a bit to the registers it reaches in the module and below, and the
    output ports it reaches with the levels on the way, both capped at LIMIT."""
    memo = module.forward
    if bit in memo:
        return memo[bit]
    memo[bit] = (LIMIT, {})
    inner = -1
    exits = {}
    if module.direction.get(bit.split("[")[0]) == "output" and bit in module.port_set:
        exits[bit] = 0
    for index, pin in module.loads.get(bit, ()):
        kind, _, pins = module.instances[index]
        child = modules_done.get(kind)
        if child is not None:
            child_inner, child_exits = forward(child, pin, cells)
            inner = max(inner, child_inner)
            for out, depth in child_exits.items():
                net = child_output_net(module, index, out)
                if net is None:
                    continue
                sub_inner, sub_exits = walk_step(forward, module, net, cells, depth)
                inner = max(inner, sub_inner)
                merge(exits, sub_exits)
            continue
        what = cell_kind(cells, kind)
        if what == "seq":
            inner = max(inner, 0)
            continue
        step = 0 if what == "buffer" else 1
        for out_pin in output_pins(kind, pins, cells):
            for net in pins[out_pin]:
                sub_inner, sub_exits = walk_step(forward, module, net, cells, step)
                inner = max(inner, sub_inner)
                merge(exits, sub_exits)
    memo[bit] = (inner, exits)
    return memo[bit]


def walk_step(walk, module, net, cells, step):
    """One walk (forward or backward) from a net, with step levels added on the way, capped at
    LIMIT."""
    if step >= LIMIT:
        return LIMIT, {}
    inner, ends = walk(module, net, cells)
    if inner >= 0:
        inner = min(LIMIT, inner + step)
    return inner, {port: min(LIMIT, depth + step) for port, depth in ends.items()}


def backward(module, bit, cells):
    """Logic levels from the registers that drive a bit, in the module and below, and the input
    ports it is driven from with the levels on the way, both capped at LIMIT."""
    memo = module.backward
    if bit in memo:
        return memo[bit]
    memo[bit] = (LIMIT, {})
    inner = -1
    entries = {}
    if bit == "1'b0":
        inner = 0
    elif bit in module.port_set and module.direction.get(bit.split("[")[0]) == "input":
        entries[bit] = 0
    elif bit not in module.drivers:
        raise ParseError(f"{module.name}: {bit} has no driver")
    else:
        index, pin = module.drivers[bit]
        kind, _, pins = module.instances[index]
        child = modules_done.get(kind)
        if child is not None:
            child_inner, child_entries = backward(child, pin, cells)
            inner = child_inner
            for port, depth in child_entries.items():
                net = child_input_net(module, index, port)
                sub_inner, sub_entries = walk_step(backward, module, net, cells, depth)
                inner = max(inner, sub_inner)
                merge(entries, sub_entries)
        else:
            what = cell_kind(cells, kind)
            if what in ("seq", "tie"):
                inner = 0
            else:
                step = 0 if what == "buffer" else 1
                for in_pin in input_pins(kind, pins, cells):
                    for net in pins[in_pin]:
                        sub_inner, sub_entries = walk_step(backward, module, net, cells, step)
                        inner = max(inner, sub_inner)
                        merge(entries, sub_entries)
    memo[bit] = (inner, entries)
    return memo[bit]


def merge(into, other):
    for key, depth in other.items():
        into[key] = max(into.get(key, -1), depth)


def output_pins(kind, pins, cells):
    if kind == "=":
        return ["Y"]
    return [pin for pin in pins if pin in cells[kind][2]]


def input_pins(kind, pins, cells):
    if kind == "=":
        return ["A"]
    return [pin for pin in pins if pin in cells[kind][1]]


def child_output_net(module, index, port_bit):
    return child_net(module, index, port_bit)


def child_input_net(module, index, port_bit):
    net = child_net(module, index, port_bit)
    return "1'b0" if net is None else net


def child_net(module, index, port_bit):
    kind, _, pins = module.instances[index]
    child = modules_done[kind]
    port = port_bit.split("[")[0]
    if port not in pins:
        return None
    child.port_bits(port)
    return pins[port][child.position[port][port_bit]]


def summarize(module, cells, is_top):
    module.port_set = set()
    for port in module.ports:
        module.port_set.update(module.port_bits(port))
    if is_top:
        return
    for port in module.ports:
        for bit in module.port_bits(port):
            if module.direction[port] == "input":
                forward(module, bit, cells)
            else:
                backward(module, bit, cells)


def check_top(top, cells):
    """One line per boundary bit that breaks the rule."""
    problems = []
    for index, (kind, name, pins) in enumerate(top.instances):
        unit = modules_done.get(kind)
        if unit is None:
            continue
        for port in unit.ports:
            for port_bit, net in zip(unit.port_bits(port), pins.get(port, [])):
                if unit.direction[port] == "output":
                    inner, entries = backward(unit, port_bit, cells)
                    depth = max([inner] + list(entries.values()))
                    if depth > 0:
                        problems.append((name, port_bit, "output", depth))
                elif port != "clk":
                    inner, entries = backward(top, net, cells)
                    before = max([inner] + list(entries.values()))
                    inner, exits = forward(unit, port_bit, cells)
                    after = inner
                    for out, depth in exits.items():
                        out_net = child_output_net(top, index, out)
                        if out_net is None:
                            continue
                        onward, top_exits = walk_step(forward, top, out_net, cells, depth)
                        after = max(after, onward, *[d for d in top_exits.values()] or [-1])
                    if max(before, 0) + max(after, 0) > 1:
                        problems.append((name, port_bit, "input", max(before, 0) + max(after, 0)))
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--linked", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()
    sys.setrecursionlimit(1000000)

    try:
        cells = read_liberty(args.liberty)
        top = None
        for module in read_netlist(args.linked, cells):
            if module.name in modules_done:
                raise ParseError(f"module {module.name} is defined twice")
            summarize(module, cells, module.name == args.top)
            if module.name == args.top:
                top = module
            else:
                # only the port summaries of a block are kept
                module.instances = None
                module.drivers = None
                module.loads = None
                module.forward = {bit: value for bit, value in module.forward.items() if bit in module.port_set}
                module.backward = {bit: value for bit, value in module.backward.items() if bit in module.port_set}
            modules_done[module.name] = module
        if top is None:
            raise ParseError(f"no module {args.top} in {args.linked}")
        problems = check_top(top, cells)
    except ParseError as error:
        sys.exit(f"boundary: {error}")

    # bits of one port are reported together
    grouped = defaultdict(list)
    for name, bit, side, depth in problems:
        grouped[(name, bit.split("[")[0], side)].append(depth)
    with open(args.out, "w") as report:
        report.write("instance port side bits levels\n")
        for (name, port, side), depths in sorted(grouped.items()):
            levels = "3+" if max(depths) >= LIMIT else str(max(depths))
            report.write(f"{name.strip()} {port} {side} {len(depths)} {levels}\n")
    print(open(args.out).read(), end="")
    if problems:
        print(f"boundary: {len(grouped)} ports of the units break the register rule")
        sys.exit(1)
    print("boundary: every port of the units is registered")


if __name__ == "__main__":
    main()
