#!/usr/bin/env python3
"""Writes the Jones rotation cases of the top level into build/cases/jones."""

import glob
import os
import sys
from concurrent.futures import ProcessPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import gen_top  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "jones")
ROTATIONS = 10

# largest SNR change of a rotation, in hundredths of a dB
LIMIT_CDB = 10

# LANES = 16 caps the phase-search window at 16 symbols, so the cases run at 64 with the programmed 64.
# The frequency estimate averages 2^10 words (32,768 symbols), as the bit-true measurement does.
COMMON = {
    "lanes": "64",
    "words": "6000",
    "disp": "300",
    "section_disp": "100",
    "section_taps": "15",
    "section_gamma": "200",
    "swap_bulk": "210",
    "skew": "0,0,0,0",
    "dc": "0,0,0,0",
    "q_gain": "1,1",
    "q_phase_deg": "0,0",
    "rms": "32",
    "loops": "1",
    "snr_db": "15",
    "offset_hz": "1e9",
    "linewidth_hz": "100e3",
    "mu_shift": "10",
    "foe_ctrl": "0x1020A",
    "ctrl": "0x3C",
    "dd_at": "3000",
    "dd_mu_shift": "12",
    "dd_foe_ctrl": "0x20A",
    "ctrl_dd": "0x3E",
    "min_snr_db10": "130",
    "common_phase": "1",
    "jones_limit_cdb": str(LIMIT_CDB),
}

# CMA radius for the nominal output power at 15 dB, and the symbol-error limit of a converged chain
FORMATS = {
    "qpsk": {"seed": "41", "cma_r2": "555938", "max_ser_ppm": "1000"},
    "16qam": {"seed": "42", "cma_r2": "891978", "max_ser_ppm": "40000"},
}


def cases():
    for index, (fmt, own) in enumerate(FORMATS.items()):
        base = dict(COMMON, format=fmt, **own)
        yield "jones_%s_id" % fmt, dict(base, jones_seed="identity")
        for rotation in range(1, ROTATIONS + 1):
            yield "jones_%s_r%02d" % (fmt, rotation), dict(base, jones_seed=str(300 + 20 * index + rotation))


def up_to_date(name):
    """Twenty-two long records take a while, so they are kept while newer than their sources."""
    outputs = [os.path.join(OUT, name + suffix) for suffix in (".c64", ".bits", ".regs", ".cfg")]
    sources = [os.path.abspath(__file__), gen_top.__file__] + glob.glob(os.path.join(ROOT, "dv", "py", "*.py"))
    if not all(os.path.exists(output) for output in outputs):
        return False
    return min(os.path.getmtime(output) for output in outputs) >= max(os.path.getmtime(source) for source in sources)


def write_one(item):
    name, case = item
    if up_to_date(name):
        return "kept %s" % os.path.join(OUT, name)
    gen_top.write_case(name, case, OUT)
    return "wrote %s" % os.path.join(OUT, name)


def main():
    os.makedirs(OUT, exist_ok=True)
    with ProcessPoolExecutor(max_workers=min(4, os.cpu_count() or 1)) as pool:
        for line in pool.map(write_one, list(cases())):
            print(line)


if __name__ == "__main__":
    main()
