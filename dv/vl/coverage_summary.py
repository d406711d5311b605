#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a Verilator coverage file, summed over instances."""

import argparse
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


def span(text, line):
    """Lines of a point's S field (such as 12-14,17), or its own line."""
    out = set()
    for part in (text or str(line)).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            out.update(range(int(first), int(last or first) + 1))
    return out or {line}


def read(path, prefix):
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    detail = collections.defaultdict(lambda: {"span": set(), "kind": set(), "module": set()})
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            point = fields(match.group(1))
            count = int(match.group(2))
            source = point.get("f", "")
            if not source.startswith(prefix) or not point.get("l", "").isdigit():
                continue
            page = point.get("page", "")
            line = int(point["l"])
            if page.startswith("v_line"):
                key = (source, line)
                lines[key] += count
            elif page.startswith("v_branch"):
                key = (source, line, point.get("n", ""), point.get("o", ""))
                branches[key] += count
            else:
                continue
            info = detail[key]
            info["span"] |= span(point.get("S"), line)
            info["kind"].add(point.get("o", ""))
            info["module"].add(page.partition("/")[2].split("__")[0])
    return lines, branches, detail


def groups(lines, branches, detail, gap):
    """Runs of missed points per file, split where a hit line point lies between them."""
    hit = collections.defaultdict(set)
    missed = collections.defaultdict(list)
    for key, count in list(lines.items()) + list(branches.items()):
        if count:
            if len(key) == 2:
                hit[key[0]].add(key[1])
        else:
            missed[key[0]].append(key)
    out = []
    for source, keys in missed.items():
        keys.sort(key=lambda k: (k[1], len(k)))
        run = None
        for key in keys:
            line = key[1]
            if run and line - run["last"] <= gap and not any(run["last"] < h < line for h in hit[source]):
                run["last"] = max(run["last"], line)
            else:
                run = {"file": source, "first": line, "last": line, "lines": 0, "branches": 0,
                       "kind": set(), "module": set(), "span": set()}
                out.append(run)
            run["lines" if len(key) == 2 else "branches"] += 1
            run["kind"] |= detail[key]["kind"]
            run["module"] |= detail[key]["module"]
            run["span"] |= detail[key]["span"]
    for run in out:
        run["first"] = min(run["first"], min(run["span"]))
        run["last"] = max(run["last"], max(run["span"]))
    out.sort(key=lambda r: (-(r["lines"] + r["branches"]), r["file"], r["first"]))
    return out


def percent(hit, total):
    return "%5.1f" % (100.0 * hit / total) if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("prefix")
    parser.add_argument("--groups", type=int, default=0, help="list this many of the largest missed groups")
    parser.add_argument("--gap", type=int, default=6, help="lines between missed points of one group")
    args = parser.parse_args()

    lines, branches, detail = read(args.coverage, args.prefix)
    if not lines:
        print("no line coverage points of %s in %s" % (args.prefix, args.coverage))
        return 1
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        per_file[source][0] += 1
        per_file[source][1] += count > 0
    for (source, _, _, _), count in branches.items():
        per_file[source][2] += 1
        per_file[source][3] += count > 0

    print("%-40s %7s %7s %6s %9s %7s %6s" % ("file", "lines", "hit", "%", "branches", "hit", "%"))
    total = [0, 0, 0, 0]
    tables = [0, 0, 0, 0]
    for source in sorted(per_file):
        row = per_file[source]
        print("%-40s %7d %7d %6s %9d %7d %6s" % (source, row[0], row[1], percent(row[1], row[0]),
                                                 row[2], row[3], percent(row[3], row[2])))
        if source.startswith(TABLES):
            tables = [a + b for a, b in zip(tables, row)]
        else:
            total = [a + b for a, b in zip(total, row)]
    for label, row in (("tables (not in the totals)", tables), ("total", total)):
        print("%-40s %7d %7d %6s %9d %7d %6s" % (label, row[0], row[1], percent(row[1], row[0]),
                                                 row[2], row[3], percent(row[3], row[2])))
    if not total[0] or not total[2]:
        print("no line or branch points of the logic found")
        return 1
    print("line coverage %.1f %%, branch coverage %.1f %%" % (100.0 * total[1] / total[0],
                                                            100.0 * total[3] / total[2]))

    if args.groups:
        print()
        print("largest missed groups (lines and branch points missed, constructs, modules)")
        found = [g for g in groups(lines, branches, detail, args.gap) if not g["file"].startswith(TABLES)]
        for run in found[:args.groups]:
            print("%-32s %5d-%-5d %4d lines %4d branches  %s  %s" % (
                run["file"], run["first"], run["last"], run["lines"], run["branches"],
                ",".join(sorted(k for k in run["kind"] if k)), ",".join(sorted(run["module"]))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
