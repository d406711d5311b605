#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a Verilator coverage file, summed over instances."""

import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
# constant tables are generated case statements, reported apart from the logic
TABLES = "rtl/include/"


def fields(text):
    out = {}
    for part in text.split("\x01")[1:]:
        key, _, value = part.partition("\x02")
        out[key] = value
    return out


def main():
    if len(sys.argv) != 3:
        print("usage: coverage_summary.py COVERAGE_DAT SOURCE_PREFIX")
        return 2
    path, prefix = sys.argv[1], sys.argv[2]
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            point = fields(match.group(1))
            count = int(match.group(2))
            source = point.get("f", "")
            if not source.startswith(prefix):
                continue
            page = point.get("page", "")
            if page.startswith("v_line"):
                lines[(source, point.get("l"))] += count
            elif page.startswith("v_branch"):
                branches[(source, point.get("l"), point.get("n", ""), point.get("o", ""))] += count

    if not lines:
        print("no line coverage points of %s in %s" % (prefix, path))
        return 1
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        per_file[source][0] += 1
        per_file[source][1] += count > 0
    for (source, _, _, _), count in branches.items():
        per_file[source][2] += 1
        per_file[source][3] += count > 0

    print("%-40s %8s %8s %9s %9s" % ("file", "lines", "hit", "branches", "hit"))
    total = [0, 0, 0, 0]
    tables = [0, 0, 0, 0]
    for source in sorted(per_file):
        row = per_file[source]
        print("%-40s %8d %8d %9d %9d" % (source, *row))
        if source.startswith(TABLES):
            tables = [a + b for a, b in zip(tables, row)]
        else:
            total = [a + b for a, b in zip(total, row)]
    print("%-40s %8d %8d %9d %9d" % ("tables (not in the totals)", *tables))
    print("%-40s %8d %8d %9d %9d" % ("total", *total))
    if not total[0] or not total[2]:
        print("no line or branch points of the logic found")
        return 1
    print("line coverage %.1f %%, branch coverage %.1f %%" % (100.0 * total[1] / total[0],
                                                            100.0 * total[3] / total[2]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
