#!/usr/bin/env python3
"""Check the linked netlist of the top and sum its cells over every instance."""

import argparse
import re
import sys
from pathlib import Path

CELL_SUFFIX = "_ASAP7_75t_R"
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")


def read_netlist(path):
    modules = {}
    current = None
    with open(path) as text:
        for line in text:
            if line.startswith("module "):
                current = line.split()[1].split("(")[0]
                if current in modules:
                    sys.exit(f"link: module {current} is defined twice in {path}")
                modules[current] = {}
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("input", "output", "inout", "wire", "assign"):
                    kind = match.group(1)
                    modules[current][kind] = modules[current].get(kind, 0) + 1
    return modules


def read_blocks(path):
    blocks = {}
    for line in Path(path).read_text().splitlines():
        try:
            module, lanes, cells, area, wns, sta_wns, start, end = line.split(" ", 7)
            blocks[module] = {"lanes": int(lanes), "cells": int(cells), "area": float(area),
                              "wns": int(wns), "sta_wns": sta_wns, "start": start, "end": end}
        except ValueError:
            sys.exit(f"link: cannot parse the line '{line}' of {path}")
    return blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--linked", required=True)
    parser.add_argument("--blocks", required=True)
    parser.add_argument("--top-timing", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("macros", nargs="*")
    args = parser.parse_args()

    modules = read_netlist(args.linked)
    blocks = read_blocks(args.blocks)
    macros = set(args.macros)

    # every instance is a library cell, a macro or a block of the tree
    problems = []
    for module in blocks:
        if module not in modules:
            problems.append(f"block {module} has no netlist in the linked file")
    for module, kinds in modules.items():
        if module not in blocks:
            problems.append(f"module {module} of the linked file is no block of the tree")
        for kind in kinds:
            if kind in modules or kind in macros or kind.endswith(CELL_SUFFIX):
                continue
            problems.append(f"{module} instantiates {kind}, which is neither a cell nor a block")
    if "ldb_top" not in modules:
        problems.append("the linked file has no ldb_top")
    for module, block in blocks.items():
        if block["lanes"] != args.lanes:
            problems.append(f"{module} was built at LANES={block['lanes']}, not {args.lanes}")
    if problems:
        for problem in problems:
            print(f"link: {problem}")
        sys.exit(1)

    # cells of the whole design, each block counted once per instance
    flat = {}

    def flat_cells(module):
        if module not in flat:
            kinds = modules[module]
            total = blocks[module]["cells"]
            for kind, count in kinds.items():
                if kind in modules:
                    total += count * (flat_cells(kind) - 1)
            flat[module] = total
        return flat[module]

    uses = {module: 0 for module in modules}

    def count_uses(module, times):
        uses[module] += times
        for kind, count in modules[module].items():
            if kind in modules:
                count_uses(kind, times * count)

    count_uses("ldb_top", 1)

    timing = Path(args.top_timing) / "result.txt"
    if not timing.is_file():
        sys.exit(f"link: no timing of the linked top in {timing}")
    top_wns = re.search(r"wns_ps=(-?\d+)", timing.read_text())
    if not top_wns:
        sys.exit("link: no slack in the timing of the linked top")
    top_wns = int(top_wns.group(1))

    rows = []
    for module, block in blocks.items():
        rows.append((module, uses[module], block["cells"], block["area"], block["wns"],
                     block["sta_wns"], block["start"], block["end"]))
    worst = min([row[4] for row in rows] + [top_wns])
    with open(args.out, "w") as report:
        report.write("block instances cells area wns_ps unit_wns_ps start end\n")
        for row in rows:
            report.write(" ".join(str(value) for value in row) + "\n")
        report.write(f"total_cells={flat_cells('ldb_top')}\n")
        report.write(f"total_area={blocks['ldb_top']['area']}\n")
        report.write(f"linked_top_wns_ps={top_wns}\n")
        report.write(f"worst_wns_ps={worst}\n")
    print(Path(args.out).read_text(), end="")
    if worst < 0:
        print(f"synth ldb_top LANES={args.lanes} misses the clock by {-worst} ps")
        sys.exit(1)
    print(f"synth ldb_top LANES={args.lanes} meets the clock with {worst} ps to spare")


if __name__ == "__main__":
    main()
