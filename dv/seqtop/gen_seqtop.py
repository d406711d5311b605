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
              "scan_log2_blocks", "section_disp", "gap_percent", "ready_random")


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
        with open(cfg, "a") as handle:
            for key in EXTRA_KEYS:
                if key in case:
                    handle.write("%s=%s\n" % (key, case[key]))
        print("wrote %s" % os.path.join(gen_acq.OUT, name))


if __name__ == "__main__":
    main()
