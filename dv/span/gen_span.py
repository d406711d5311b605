#!/usr/bin/env python3
"""Writes the top-level cases on a split-step span, dv/tests/cases/span_*.txt, into build/cases/span."""

import glob
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import coefs  # noqa: E402
import dbp_gain  # noqa: E402
import fiber  # noqa: E402
import gen_top  # noqa: E402
import waveform as wf  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "span")


class SpanLink:
    """The whole span record in one chunk, in the form that channel.write_record streams."""

    def __init__(self, case):
        self.case = case

    def stream(self, symbols):
        case = self.case
        rng = np.random.default_rng(int(case["seed"]))
        bits = wf.random_bits(rng, (symbols, 2), case["format"]).transpose(1, 0, 2)
        span = fiber.Span(case["format"], float(case["span_km"]), float(case["launch_dbm"]),
                          int(case.get("oversampling", 8)), phase_step=float(case.get("phase_step", 0.005)),
                          seed=int(case["seed"]) + 1)
        field, sent = span.run(bits)
        yield field, sent, bits


def plan_case(case):
    """Bulk filter and section settings of the span's DBP plan at its launch power."""
    plan = coefs.DbpPlan(float(case["span_km"]), sections=coefs.SECTIONS, taps=25,
                         watts_per_lsb2=wf.dbm_to_watt(float(case["launch_dbm"])) / dbp_gain.NOMINAL_POWER_LSB2)
    rows = plan.registers()["sections"]
    filled = dict(case)
    filled.update({
        "disp": "%.3f" % plan.total_disp(),
        "sections": str(plan.sections),
        "section_disp": ",".join("%.3f" % value for value in plan.section_disp),
        "section_taps": str(plan.taps),
        "section_gamma": ",".join(str(row["SEC_GAMMA"]) for row in rows),
        "taylor": "1",
        "swap_bulk": "%.3f" % plan.bulk_disp,
    })
    return filled


def up_to_date(path, name):
    """The split-step run takes minutes, so a case is kept while it is newer than its sources."""
    outputs = [os.path.join(OUT, name + suffix) for suffix in (".c64", ".bits", ".regs", ".cfg")]
    sources = [path, os.path.abspath(__file__), gen_top.__file__] + \
        glob.glob(os.path.join(ROOT, "dv", "py", "*.py"))
    if not all(os.path.exists(output) for output in outputs):
        return False
    return min(os.path.getmtime(output) for output in outputs) >= max(os.path.getmtime(source) for source in sources)


def main():
    os.makedirs(OUT, exist_ok=True)
    paths = sys.argv[1:] or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "span_*.txt")))
    for path in paths:
        name = os.path.splitext(os.path.basename(path))[0]
        if up_to_date(path, name):
            print("kept %s" % os.path.join(OUT, name))
            continue
        case = plan_case(gen_top.read_case(path))
        gen_top.write_case(name, case, OUT, SpanLink(case))
        print("wrote %s" % os.path.join(OUT, name))


if __name__ == "__main__":
    main()
