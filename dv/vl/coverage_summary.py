#!/usr/bin/env python3
"""Line, branch and covergroup coverage from a Verilator coverage file, summed over instances."""

import argparse
import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"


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


class Unreadable(Exception):
    pass


def read(path, prefix):
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    detail = collections.defaultdict(lambda: {"span": set(), "kind": set(), "module": set()})
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if number == 1 and text == HEADER:
                continue
            match = POINT.match(text)
            if not match:
                raise Unreadable("%s:%d: %s" % (path, number, text[:120]))
            point = fields(match.group(1))
            count = int(match.group(2))
            if point.get("page", "").startswith("v_covergroup"):
                if point.get("bin_type") not in ("ignore", "illegal"):
                    bins[point.get("h", "")] += count
                continue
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
    return lines, branches, bins, detail


def read_exclusions(path):
    """Files, line runs and bins left out, each with its reason.

    Each line holds tab-separated fields:
    file   PATH_PREFIX               REASON
    lines  FILE  FIRST_LINE_TEXT  COUNT  REASON
    bin    COVERGROUP.POINT.BIN      REASON
    A line run starts at the one line of FILE whose text, without indent, is FIRST_LINE_TEXT.
    """
    files, runs, bins = [], {}, {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("\t") if part.strip()]
            where = "%s:%d" % (path, number)
            if parts[0] == "file" and len(parts) == 3:
                files.append(parts[1])
            elif parts[0] == "bin" and len(parts) == 3:
                bins[parts[1]] = where
            elif parts[0] == "lines" and len(parts) == 5 and parts[3].isdigit():
                source, anchor, count = parts[1], parts[2], int(parts[3])
                try:
                    found = [i + 1 for i, line in enumerate(open(source)) if line.strip() == anchor]
                except OSError:
                    raise Unreadable("%s: no file %s" % (where, source))
                if len(found) != 1:
                    raise Unreadable("%s: %d lines of %s read '%s'" % (where, len(found), source, anchor))
                runs[where] = (source, found[0], found[0] + count - 1)
            else:
                raise Unreadable("%s: %s" % (where, text[:120]))
    return files, runs, bins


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
    parser.add_argument("--exclude", help="files, line runs and bins left out, with reasons")
    parser.add_argument("--minimum", type=float, help="fail below this line or branch percentage")
    args = parser.parse_args()

    try:
        lines, branches, bins, detail = read(args.coverage, args.prefix)
        files, runs, excluded_bins = read_exclusions(args.exclude) if args.exclude else ([], {}, {})
    except (Unreadable, OSError) as error:
        print("unreadable: %s" % error)
        return 1
    if not lines:
        print("no line coverage points of %s in %s" % (args.prefix, args.coverage))
        return 1

    def left_out(source, line):
        return any(source == run[0] and run[1] <= line <= run[2] for run in runs.values())

    status = 0
    for where, run in sorted(runs.items()):
        if not any(left_out(*key[:2]) for key in list(lines) + list(branches)):
            print("%s: no coverage point in %s lines %d-%d" % (where, run[0], run[1], run[2]))
            status = 1
    lines = {key: count for key, count in lines.items() if not left_out(*key)}
    branches = {key: count for key, count in branches.items() if not left_out(*key[:2])}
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
        if any(source.startswith(prefix) for prefix in files):
            tables = [a + b for a, b in zip(tables, row)]
        else:
            total = [a + b for a, b in zip(total, row)]
    for label, row in (("files left out", tables), ("total", total)):
        print("%-40s %7d %7d %6s %9d %7d %6s" % (label, row[0], row[1], percent(row[1], row[0]),
                                                 row[2], row[3], percent(row[3], row[2])))
    if not total[0] or not total[2]:
        print("no line or branch points of the logic found")
        return 1
    line_percent = 100.0 * total[1] / total[0]
    branch_percent = 100.0 * total[3] / total[2]
    print("line coverage %.1f %%, branch coverage %.1f %%" % (line_percent, branch_percent))
    if args.minimum is not None and min(line_percent, branch_percent) < args.minimum:
        print("coverage under %.0f %%" % args.minimum)
        status = 1

    if bins or excluded_bins:
        print()
        groups_seen = collections.defaultdict(lambda: [0, 0, 0])
        for name, count in bins.items():
            row = groups_seen[name.split(".")[0]]
            row[0] += 1
            row[1] += count > 0
            row[2] += count == 0 and name in excluded_bins
        print("%-32s %6s %6s %9s" % ("covergroup", "bins", "hit", "left out"))
        for group in sorted(groups_seen):
            print("%-32s %6d %6d %9d" % ((group,) + tuple(groups_seen[group])))
        for name in sorted(excluded_bins):
            if name not in bins:
                print("%s: no bin %s" % (excluded_bins[name], name))
                status = 1
        missed = sorted(name for name, count in bins.items() if count == 0 and name not in excluded_bins)
        for name in missed:
            print("bin not hit: %s" % name)
        if missed:
            status = 1

    if args.groups:
        print()
        print("largest missed groups (lines and branch points missed, constructs, modules)")
        found = [g for g in groups(lines, branches, detail, args.gap)
                 if not any(g["file"].startswith(prefix) for prefix in files)]
        for run in found[:args.groups]:
            print("%-32s %5d-%-5d %4d lines %4d branches  %s  %s" % (
                run["file"], run["first"], run["last"], run["lines"], run["branches"],
                ",".join(sorted(k for k in run["kind"] if k)), ",".join(sorted(run["module"]))))
    return status


if __name__ == "__main__":
    sys.exit(main())
