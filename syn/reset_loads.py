#!/usr/bin/env python3
"""Count the asynchronous reset pins that each reset net of a block netlist reaches.

usage: syn/reset_loads.py NETLIST LIBERTY...

A reset net is followed back through buffers and inverters to the net that drives it (a port
or a register output), and the clear and preset pins of the registers below it are counted
there. A reset input of a unit kept as a black box counts as one block load. Pins held by a
tie cell are left out.
"""

import gzip
import re
import sys
from collections import defaultdict

sys.path.insert(0, __file__.rsplit("/", 1)[0])
from check_boundary import read_liberty  # noqa: E402

INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\s*\((.*)\)\s*,?\s*$")
CELL = re.compile(r"cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
ASYNC = re.compile(r"(clear|preset)\s*:\s*\"([^\"]*)\"")
BLOCK_RESET = ("rst_n",)


def async_pins(paths):
    """Cell name to the pins named in the clear and preset of its registers."""
    pins = defaultdict(set)
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as text:
            cell = None
            for line in text:
                match = CELL.search(line)
                if match:
                    cell = match.group(1)
                    continue
                match = ASYNC.search(line)
                if match and cell is not None:
                    pins[cell].update(re.findall(r"[A-Za-z_]\w*", match.group(2)))
    return pins


def read_instances(path):
    instances = []
    with open(path) as text:
        current = None
        for line in text:
            if current is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    current = (match.group(1), match.group(2), {})
                continue
            if line.strip() == ");":
                instances.append(current)
                current = None
                continue
            match = PIN.match(line)
            if match:
                current[2][match.group(1)] = match.group(2).strip()
    return instances


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip().splitlines()[2])
        return 2
    netlist, libraries = sys.argv[1], sys.argv[2:]
    cells = read_liberty(libraries)
    resets = async_pins(libraries)
    instances = read_instances(netlist)

    # drivers through buffers and inverters, and tie nets
    through = {}
    tied = set()
    for kind, _, pins in instances:
        if kind not in cells:
            continue
        role, inputs, outputs = cells[kind]
        if role == "buffer":
            (source,) = inputs
            (sink,) = outputs
            if source in pins and sink in pins:
                through[pins[sink]] = pins[source]
        elif role == "tie":
            tied.update(pins[pin] for pin in outputs if pin in pins)

    def root(net):
        seen = 0
        while net in through and seen < 64:
            net = through[net]
            seen += 1
        return net

    register_pins = defaultdict(int)
    block_loads = defaultdict(int)
    for kind, _, pins in instances:
        if kind in cells:
            for pin in resets.get(kind, ()):
                if pin in pins:
                    net = root(pins[pin])
                    if net not in tied and not net.startswith("1'b"):
                        register_pins[net] += 1
        else:
            for pin in BLOCK_RESET:
                if pin in pins:
                    block_loads[root(pins[pin])] += 1

    nets = sorted(set(register_pins) | set(block_loads),
                  key=lambda net: -(register_pins[net] + block_loads[net]))
    print(f"{'reset net':60s} {'register pins':>14s} {'block loads':>12s}")
    for net in nets:
        print(f"{net:60s} {register_pins[net]:14d} {block_loads[net]:12d}")
    print(f"total {sum(register_pins.values())} register pins on {len(nets)} nets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
