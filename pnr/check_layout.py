#!/usr/bin/env python3
"""Reads the final reports of one layout run and fails on any miss."""
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold", "recovery", "removal")
# reset checks are absent in a block without reset registers
OPTIONAL_KINDS = ("recovery", "removal")
# the cell report lines that are counted out of the cell figure
PHYSICAL_ROWS = ("Fill cell", "Tap cell")
CELL_ROWS = PHYSICAL_ROWS + ("Tie cell", "Clock buffer", "Timing Repair Buffer", "Inverter",
                             "Timing Repair inverter", "Sequential cell",
                             "Multi-Input combinational cell", "Buffer", "Clock inverter",
                             "Macro", "Antenna cell", "Endcap cell", "Pad", "Cover cell",
                             "Total")


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing report {path.name}")
        return None
    return path.read_text()


def parse_signoff(text, result, problems):
    seen = set()
    for line in text.splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold|recovery|removal) (-?\d+\.\d|none)", line)
        if match:
            corner, kind, value = match.groups()
            seen.add((corner, kind))
            result[f"{kind}_{corner}"] = value
            continue
        match = re.fullmatch(r"(signal|unrouted) nets (\d+)", line)
        if match:
            seen.add(match.group(1))
            result[f"{match.group(1)}_nets"] = int(match.group(2))
            continue
        problems.append(f"unparsed line in 6_signoff.rpt: {line!r}")
    for corner in CORNERS:
        for kind in KINDS:
            if (corner, kind) not in seen:
                problems.append(f"no {kind} slack at corner {corner}")
                continue
            value = result[f"{kind}_{corner}"]
            if value == "none":
                if kind not in OPTIONAL_KINDS:
                    problems.append(f"no {kind} path at corner {corner}")
            elif float(value) < 0:
                problems.append(f"{kind} slack {value} ps at corner {corner}")
    for name in ("signal", "unrouted"):
        if name not in seen:
            problems.append(f"no {name} net count")
    if result.get("unrouted_nets", 0):
        problems.append(f"{result['unrouted_nets']} unrouted nets")
    if result.get("signal_nets") == 0:
        problems.append("no signal nets")


def parse_report_log(text, result, problems):
    # cell table of report_cell_usage
    table = re.search(r"Cell type report:.*?\n(.*?)\n\s*Total\s+(\d+)\s+([\d.]+)", text, re.S)
    if not table:
        problems.append("no cell table in 6_report.log")
    else:
        rows = {}
        for line in table.group(1).splitlines():
            match = re.fullmatch(r"\s+(.+?)\s+(\d+)\s+([\d.]+)", line)
            if not match or match.group(1) not in CELL_ROWS:
                problems.append(f"unparsed cell table line: {line!r}")
                continue
            rows[match.group(1)] = int(match.group(2))
        physical = sum(rows.get(name, 0) for name in PHYSICAL_ROWS)
        result["cells"] = int(table.group(2)) - physical
    match = re.search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", text, re.M)
    if not match:
        problems.append("no design area in 6_report.log")
    else:
        result["area_um2"] = match.group(1)
        result["utilisation_pct"] = match.group(2)


def parse_drc(route_log, drc_text, result, problems):
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", route_log)
    if not counts:
        problems.append("no violation count in 5_2_route.log")
        return
    result["drc"] = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", drc_text, re.M))
    if drc_text.strip() and not listed:
        problems.append("5_route_drc.rpt is not empty but lists no violation")
    if result["drc"] or listed:
        problems.append(f"{max(result['drc'], listed)} router DRC violations")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="work folder of the flow")
    parser.add_argument("--block", required=True)
    parser.add_argument("--out", required=True, help="name=value summary")
    args = parser.parse_args()

    work = Path(args.work)
    reports = work / "reports" / "asap7" / args.block / "base"
    logs = work / "logs" / "asap7" / args.block / "base"
    result = {"block": args.block}
    problems = []

    signoff = read(reports / "6_signoff.rpt", problems)
    if signoff is not None:
        parse_signoff(signoff, result, problems)
    report_log = read(logs / "6_report.log", problems)
    if report_log is not None:
        parse_report_log(report_log, result, problems)
    route_log = read(logs / "5_2_route.log", problems)
    drc_text = read(reports / "5_route_drc.rpt", problems)
    if route_log is not None and drc_text is not None:
        parse_drc(route_log, drc_text, result, problems)

    result["layout"] = "fail" if problems else "pass"
    with open(args.out, "w") as handle:
        for key, value in result.items():
            handle.write(f"{key}={value}\n")
    for problem in problems:
        print(f"layout {args.block}: {problem}")
    print(f"layout {args.block}: {result['layout']}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
