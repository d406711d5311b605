#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a Verilator coverage file, summed over instances."""

import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
# line points that mark one arm of a decision
BRANCH_KINDS = ("if", "else", "elsif", "case", "casez", "casex", "default", "cond", "branch")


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
    kinds = collections.Counter()
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            point = fields(match.group(1))
            count = int(match.group(2))
            source = point.get("f", "")
            if not source.startswith(prefix) or not point.get("page", "").startswith("v_line"):
                continue
            kind = point.get("o", "")
            kinds[kind] += 1
            lines[(source, point.get("l"))] += count
            if kind.split()[0] in BRANCH_KINDS if kind else False:
                branches[(source, point.get("l"), point.get("n", ""), kind)] += count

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
    for source in sorted(per_file):
        row = per_file[source]
        total = [a + b for a, b in zip(total, row)]
        print("%-40s %8d %8d %9d %9d" % (source, *row))
    line_pct = 100.0 * total[1] / total[0]
    branch_pct = 100.0 * total[3] / total[2] if total[2] else 0.0
    print("%-40s %8d %8d %9d %9d" % ("total", *total))
    print("line coverage %.1f %%, branch coverage %.1f %%" % (line_pct, branch_pct))
    if not total[2]:
        print("no branch points found, kinds seen: %s" % ", ".join(sorted(kinds)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
