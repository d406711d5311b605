#!/usr/bin/env python3
import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

import accuracy as acc  # noqa: E402
import channel  # noqa: E402
import float_chain as fc  # noqa: E402
import waveform as wf  # noqa: E402

TARGET_DB = 0.1
FORMATS = ("qpsk", "16qam")
ROTATIONS = 10


def jones_matrices(seed, count):
    """Identity, then Haar-random unitary matrices (uniform on the Poincare sphere) with a random common phase."""
    rng = np.random.default_rng(seed)
    matrices = [np.eye(2, dtype=complex)]
    for _ in range(count):
        matrices.append(wf.rotation_matrix(rng) * np.exp(2j * np.pi * rng.random()))
    return matrices


def run_one(job):
    fmt, index, jones, args = job
    seed = args.seed + 10 * FORMATS.index(fmt)
    link = channel.LinearChannel(fmt, args.disp, args.snr, args.offset, args.linewidth, jones, seed)
    field, _, bits = link.record(args.symbols)
    codes = acc.adc_codes(field)
    plan = acc.Section(args.section_disp, 25, 200)

    chain = acc.BitTrueChain(args.lanes)
    acc.program_bit_true(chain, args, fmt, args.snr, plan)
    if args.foe_log2_avg is not None:
        chain.set(FOE_CTRL__LOG2_AVG=args.foe_log2_avg)
    if args.foe_gain_shift is not None:
        chain.set(FOE_CTRL__GAIN_SHIFT=args.foe_gain_shift)
    words = acc.adc_words(codes, args.lanes)
    switch = args.track_from // (args.lanes // 2)
    blind = chain.run(words[:switch])
    chain.set(MIMO_CTRL__MU_SHIFT=args.track_shift, FOE_CTRL__ACQ=0, CTRL__MIMO_MODE=args.track_mode)
    symbols = np.concatenate([blind, chain.run(words[switch:])], axis=1)
    events = chain.events()

    # a run that cannot be aligned counts as a miss, with its reason
    first = args.measure_from - acc.ALIGN_MARGIN
    aligned, sent_bits, covered = acc.align_bit_true(symbols[:, first:], bits[:, first:], fmt)
    stop = args.symbols - acc.TAIL_SYMBOLS
    if covered < stop - first:
        return {"format": fmt, "rotation": index, "snr": float("nan"), "slips": -1,
                "note": "not aligned: %d of %d symbols covered" % (covered + first, stop), **events}
    measured = slice(acc.ALIGN_MARGIN, stop - first)
    result = fc.measure(aligned[:, measured], sent_bits[:, measured], fmt, guard=0)
    return {"format": fmt, "rotation": index, "snr": result.snr_db, "slips": result.slips, "note": "", **events}


def main():
    parser = argparse.ArgumentParser(description="effective SNR of the bit-true chain under random Jones rotations")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--symbols", type=int, default=1 << 19)
    parser.add_argument("--measure-from", type=int, default=3 << 16)
    # 4,096 words at LANES = 64, the CMA dwell of the sequencer, so that a rotation near an even power split has
    # separated the polarizations before the frequency estimate is held
    parser.add_argument("--track-from", type=int, default=1 << 17)
    parser.add_argument("--snr", type=float, default=15.0)
    parser.add_argument("--disp", type=float, default=1200.0)
    parser.add_argument("--section-disp", type=float, default=120.0)
    parser.add_argument("--offset", type=float, default=1e9)
    parser.add_argument("--linewidth", type=float, default=100e3)
    parser.add_argument("--cma-shift", type=int, default=10)
    parser.add_argument("--track-shift", type=int, default=12)
    parser.add_argument("--track-mode", type=int, default=1, choices=(1, 3))
    # the estimator averages 32,768 symbols and tracks at GAIN_SHIFT 2 unless these are given
    parser.add_argument("--foe-log2-avg", type=int, default=None)
    parser.add_argument("--foe-gain-shift", type=int, default=None)
    parser.add_argument("--rotations", type=int, default=ROTATIONS)
    parser.add_argument("--seed", type=int, default=61)
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--out", default=os.path.join(acc.BUILD, "jones.txt"))
    args = parser.parse_args()

    acc.build_library()
    matrices = jones_matrices(args.seed + 5, args.rotations)
    jobs = [(fmt, index, jones, args) for fmt in FORMATS for index, jones in enumerate(matrices)]
    begin = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(run_one, jobs))

    lines = ["%-6s %9s %9s %9s %6s %9s %7s" % ("format", "rotation", "snr_dB", "diff_dB", "slips", "restarts",
                                               "shifts")]
    passed = True
    for fmt in FORMATS:
        own = [row for row in rows if row["format"] == fmt]
        reference = own[0]["snr"]
        for row in own:
            difference = row["snr"] - reference
            passed &= abs(difference) < TARGET_DB
            lines.append("%-6s %9s %9.3f %9.3f %6d %9d %7d  %s" % (
                fmt, "identity" if row["rotation"] == 0 else row["rotation"], row["snr"], difference, row["slips"],
                row["restarts"], row["shifts"], row["note"]))
        spread = max(row["snr"] for row in own) - min(row["snr"] for row in own)
        lines.append("%-6s spread %.3f dB over %d rotations and the identity" % (fmt, spread, len(own) - 1))
    lines.append("target: every rotation within %.1f dB of the identity, LANES %d, %.0f dB, %d symbols, "
                 "run time %.0f s" % (TARGET_DB, args.lanes, args.snr, args.symbols, time.time() - begin))
    text = "\n".join(lines)
    print(text)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
