#!/usr/bin/env python3
"""One row per laid-out block from the result files of pnr/run_block.sh."""
import argparse
from pathlib import Path

COLUMNS = ("block", "cells", "area_um2", "utilisation_pct", "setup_WC", "hold_WC", "recovery_WC",
           "removal_WC", "setup_BC", "hold_BC", "recovery_BC", "removal_BC", "drc", "unrouted_nets",
           "equivalence", "layout_seconds", "equiv_seconds", "peak_mb", "status")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    rows = [COLUMNS]
    for name in args.results:
        path = Path(name)
        values = {"block": path.parent.name, "status": "no_result"}
        if path.is_file():
            for line in path.read_text().splitlines():
                key, _, value = line.partition("=")
                values[key] = value
        rows.append(tuple(str(values.get(column, "-")) for column in COLUMNS))

    widths = [max(len(row[i]) for row in rows) for i in range(len(COLUMNS))]
    lines = [f"LANES = {args.lanes}"]
    lines += ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
