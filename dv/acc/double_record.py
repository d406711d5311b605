#!/usr/bin/env python3
"""Effective SNR of the double chain on the record of a top-level case, with the case's program.

The record is taken before the testbench ADC, so the chain sees ideal sampling and no skew, DC or IQ
impairment, and the bulk filter takes the whole link dispersion.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import accuracy as acc  # noqa: E402
import channel  # noqa: E402
import coefs  # noqa: E402
import double_chain as dc  # noqa: E402
import float_chain as fc  # noqa: E402
import gen_top  # noqa: E402
import waveform as wf  # noqa: E402

TAIL_WORDS = 32
ALIGN_MARGIN = 4096


def foe_fields(value):
    return {"LOG2_AVG": value & 0xFF, "GAIN_SHIFT": (value >> 8) & 0xFF, "ACQ": (value >> 16) & 1,
            "TRACK": (value >> 17) & 1}


def run(given, track):
    path = given if given.endswith(".txt") else os.path.join(ROOT, "dv", "tests", "cases", given + ".txt")
    name = os.path.splitext(os.path.basename(path))[0]
    case = gen_top.read_case(path)
    fmt = case["format"]
    lanes = int(case["lanes"])
    syms = lanes // 2
    field, bits = channel.read_record(os.path.join(gen_top.OUT, name), fmt)
    words = acc.adc_words(acc.adc_codes(field, rms=float(case["rms"])), lanes)
    samples = dc.front_end(words, lanes, int(coefs.round_half_up(float(case["disp"]))), [], False,
                           edge=coefs.band_edge(lanes))

    chain = dc.DoubleChain(lanes)
    chain.set(MIMO_TAPS=int(case.get("mimo_taps", 15)), CPR_WIN=int(case.get("cpr_win", 7)),
              FORMAT=wf.FORMATS[fmt]["code"], MIMO_MODE=1, MU_SHIFT=int(case.get("mu_shift", 7)),
              CMA_R2=int(case.get("cma_r2", 524288)), FOE_EN=1, CPR_EN=1, FOE_FREQ=0,
              **foe_fields(int(case.get("foe_ctrl", "0x10404"), 0)))
    chain.taps(acc.host_image(acc.MIMO_TAPS))

    # decision-directed step at dd_at, with or without the decision-aided loop
    total = dc.equalizer_words(len(words))
    switch = dc.equalizer_words(int(case["dd_at"]))
    blind = chain.run(samples[:, :switch * lanes])
    fields = foe_fields(int(case.get("dd_foe_ctrl", "0x404"), 0))
    if not track:
        fields["TRACK"] = 0
    chain.set(MU_SHIFT=int(case.get("dd_mu_shift", case.get("mu_shift", 7))), MIMO_MODE=3,
              TRACK_GAIN=int(case.get("track_gain", 32)), **fields)
    symbols = np.concatenate([blind, chain.run(samples[:, switch * lanes:total * lanes])], axis=1)

    record_words = int(case["words"])
    start = (record_words - int(case["measure_words"])) * syms
    stop = (record_words - TAIL_WORDS) * syms
    aligned, sent, _ = acc.align_bit_true(symbols[:, start - ALIGN_MARGIN:], bits[:, start - ALIGN_MARGIN:], fmt)
    measured = slice(ALIGN_MARGIN, stop - start + ALIGN_MARGIN)
    return fc.measure(aligned[:, measured], sent[:, measured], fmt, guard=0), chain.frequency()


def main():
    parser = argparse.ArgumentParser(description="double chain on the record of a top-level case")
    parser.add_argument("cases", nargs="+",
                        help="case names of dv/tests/cases or paths of case files, records in build/cases/top")
    parser.add_argument("--fourth-power", action="store_true",
                        help="the fourth-power loop tracks after the decision-directed step instead of the "
                             "decision-aided loop")
    args = parser.parse_args()
    dc.build_library()
    for name in args.cases:
        result, frequency = run(name, not args.fourth_power)
        print("%s: double chain SNR %.2f dB, %d slips, NCO frequency %d LSB" % (
            os.path.splitext(os.path.basename(name))[0], result.snr_db, result.slips, int(round(frequency))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
