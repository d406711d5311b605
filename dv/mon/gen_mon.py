#!/usr/bin/env python3
"""Writes the monitor and capture cases of dv/tests/cases/mon_*.txt into build/cases/mon."""

import glob
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
sys.path.insert(0, os.path.join(ROOT, "dv", "acq"))
import gen_acq  # noqa: E402
import gen_top  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "mon")

# keys of the monitor testbench, handed over as they are
MON_KEYS = ("gap", "log2_symbols", "trig", "tap", "pol", "both_pols", "tap_mask", "arm_in_los")


def main():
    os.makedirs(OUT, exist_ok=True)
    gen_top.OUT = OUT
    gen_acq.OUT = OUT
    paths = sys.argv[1:] or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "mon_*.txt")))
    for path in paths:
        name = os.path.splitext(os.path.basename(path))[0]
        case = gen_top.read_case(path)
        if case.get("kind") == "acq":
            # a record newer than its inputs is kept, with the keys already added
            if not gen_acq.write_case(name, case, path):
                continue
        else:
            gen_top.write_case(name, dict(case), out=OUT)
        with open(os.path.join(OUT, name + ".cfg"), "a") as handle:
            for key in MON_KEYS:
                if key in case:
                    handle.write("%s=%s\n" % (key, case[key]))
        print("wrote %s" % os.path.join(OUT, name))


if __name__ == "__main__":
    main()
