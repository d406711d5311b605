#!/usr/bin/env python3
"""Writes the sequencer cases of dv/tests/cases/seqtop_*.txt into build/cases/seqtop."""

import glob
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "acq"))
import gen_acq  # noqa: E402

# keys that only these cases use, handed to the testbench as they are
EXTRA_KEYS = ("hold_words", "format_after", "scan_after", "restart_after", "tr_err_max", "add_section",
              "scan_log2_blocks", "section_disp", "gap_percent", "ready_random", "hold_count_words")

# host commits of section_plan take register phases from this one on
PLAN_PHASE = 3


def section_plan(case):
    """Register writes and section sum of each step of section_plan, steps split by ';' and each a list
    of section:disp pairs that turn the section on with that dispersion."""
    active = int(case.get("sections", 0))
    taps = int(case.get("section_taps", 25))
    disp = [float(case.get("section_disp", 0.0)) if s < active else None for s in range(6)]
    steps = []
    for step in (t for t in str(case.get("section_plan", "")).split(";") if t.strip()):
        writes = []
        for pair in step.split(","):
            section, value = pair.split(":")
            disp[int(section)] = float(value)
            writes += gen_acq.gen_top.section_writes(int(section), float(value), taps, 0, False)
        secsum = sum(int(gen_acq.coefs.round_half_up(d)) for d in disp if d is not None)
        steps.append((writes, secsum))
    return steps


def main():
    gen_acq.OUT = os.path.join(ROOT, "build", "cases", "seqtop")
    os.makedirs(gen_acq.OUT, exist_ok=True)
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "seqtop_*.txt"))):
        name = os.path.splitext(os.path.basename(path))[0]
        case = gen_acq.gen_top.read_case(path)
        cfg = os.path.join(gen_acq.OUT, name + ".cfg")
        # the keys added below change with this file as well
        if os.path.exists(cfg) and os.path.getmtime(cfg) < os.path.getmtime(__file__):
            os.remove(cfg)
        if not gen_acq.write_case(name, case, path):
            continue
        steps = section_plan(case)
        with open(cfg, "a") as handle:
            for key in EXTRA_KEYS:
                if key in case:
                    handle.write("%s=%s\n" % (key, case[key]))
            handle.write("plan_steps=%d\n" % len(steps))
            for index, (_, secsum) in enumerate(steps):
                handle.write("plan%d_secsum=%d\n" % (index, secsum))
        with open(os.path.join(gen_acq.OUT, name + ".regs"), "a") as handle:
            for index, (writes, _) in enumerate(steps):
                for address, data in writes:
                    handle.write("%d %04x %08x\n" % (PLAN_PHASE + index, address, data))
        print("wrote %s" % os.path.join(gen_acq.OUT, name))


if __name__ == "__main__":
    main()
