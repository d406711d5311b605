#!/usr/bin/env python3
"""DBP gain of the bit-true chain over CD-only compensation on the split-step span, against double precision."""

import argparse
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, HERE)
import accuracy as acc  # noqa: E402
import coefs  # noqa: E402
import dbp_gain  # noqa: E402
import float_chain as fc  # noqa: E402
import waveform as wf  # noqa: E402

LANES = 256
FORMAT = "16qam"
TARGET_FRACTION = 0.85
TAYLOR2 = 1
CMA_SHIFT = 10
SETTLE_DB = 1.0


def program(chain, fmt, plan, bulk_disp, snr_db, foe_on):
    chain.set(CD_DISP=int(coefs.round_half_up(bulk_disp)), CD_TRIM=0, CD_EDGE=coefs.band_edge(LANES),
              MIMO_TAPS=acc.MIMO_TAPS, CPR_WIN=acc.CPR_M1, FORMAT=wf.FORMATS[fmt]["code"], LLR_SCALE=256)
    through = np.zeros((13, 2), dtype=np.int64)
    through[0, 0] = coefs.COEF_ONE
    rows = plan.registers()["sections"] if plan is not None else []
    for s in range(coefs.SECTIONS):
        if s < len(rows):
            codes = coefs.quantize_sec_coef(plan.half_taps[s], plan.taps)
            real = np.ascontiguousarray(codes[:, 0], dtype=np.int32)
            imag = np.ascontiguousarray(codes[:, 1], dtype=np.int32)
            chain.lib.acc_section(chain.handle, s, 0, TAYLOR2, plan.taps, rows[s]["SEC_GAMMA"], real.ctypes.data,
                                  imag.ctypes.data)
        else:
            chain.section(s, 1, 25, 0, through)
    # the equalizer starts from the matched filter, as the float chain does
    taps = np.zeros((2, 2, acc.MIMO_TAPS))
    taps[0, 0] = taps[1, 1] = fc.matched_taps(acc.MIMO_TAPS) * acc.MIMO_ONE
    for filter_index, (out, into) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        for j in range(acc.MIMO_TAPS):
            value = taps[out, into, j]
            chain.lib.acc_mimo_tap(chain.handle, filter_index, j, int(coefs.round_half_up(value.real)),
                                   int(coefs.round_half_up(value.imag)))
    chain.lib.acc_set_r2(chain.handle, acc.cma_r2(fmt, snr_db))
    chain.set(MIMO_CTRL__INIT_SPIKE=0, MIMO_CTRL__MU_SHIFT=CMA_SHIFT, CTRL__MIMO_MODE=1, CTRL__FOE_EN=1,
              CTRL__CPR_EN=1, CTRL__LLR_EN=1,
              FOE_CTRL__ACQ=1, FOE_CTRL__LOG2_AVG=int(np.log2(acc.FOE_AVERAGE_SYMBOLS * 2 // LANES)),
              FOE_CTRL__GAIN_SHIFT=2)
    chain.lib.acc_mimo_init(chain.handle)
    chain.lib.acc_foe_write(chain.handle, 0)
    chain.lib.acc_commit_now(chain.handle)
    # The span carries no frequency offset, so FOE_FREQ stays at zero with a tracking gain too small to move
    # it. The record is periodic, so the data noise of the fourth-power estimate is the same in every
    # average, and in acquisition the estimate sits about 100 MHz off and the phase search slips.
    if not foe_on:
        chain.set(FOE_CTRL__ACQ=0, FOE_CTRL__GAIN_SHIFT=15)


def bit_true_snr(field, bits, fmt, plan, bulk_disp, snr_db, repeats, args):
    codes = acc.adc_codes(field)
    symbols_per_period = bits.shape[1]
    chain = acc.BitTrueChain(LANES)
    program(chain, fmt, plan, bulk_disp, snr_db, args.foe)

    # blind acquisition, then the tracking step, on copies of the periodic record
    words = acc.adc_words(np.tile(codes, (1, repeats)), LANES)
    switch = acc.TRACK_FROM // (LANES // 2)
    blind = chain.run(words[:switch])
    chain.set(MIMO_CTRL__MU_SHIFT=args.track_shift, FOE_CTRL__ACQ=0, CTRL__MIMO_MODE=args.track_mode)
    out = np.concatenate([blind, chain.run(words[switch:])], axis=1)
    tiled_bits = np.tile(bits, (1, repeats, 1))
    # the record is periodic, so any lag is taken modulo its length
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    order, lags = fc.align(out / grid, wf.map_bits(tiled_bits, fmt))
    lags = [lag % symbols_per_period for lag in lags]
    aligned = np.array([np.roll(out[p], -lags[p]) for p in range(2)])
    sent_bits = tiled_bits[list(order)]
    covered = out.shape[1] - max(lags)
    stop = min(covered, repeats * symbols_per_period) - acc.TAIL_SYMBOLS
    start = stop - symbols_per_period
    if start < (repeats // 2) * symbols_per_period:
        raise RuntimeError("the bit-true chain delivered %d symbols of %d" % (covered, repeats * symbols_per_period))
    return fc.measure(aligned[:, start:stop], sent_bits[:, start:stop], fmt, guard=0).snr_db


def main():
    parser = argparse.ArgumentParser(description="bit-true DBP gain against the double-precision gain")
    parser.add_argument("--span", type=float, default=250.0, help="km")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--repeats", type=int, default=32, help="copies of the periodic record fed to the chain")
    parser.add_argument("--launches", default="12,14,16,18,20", help="dBm")
    parser.add_argument("--track-mode", type=int, default=3, choices=(1, 3),
                        help="MIMO_MODE of the tracking step, 1 CMA or 3 decision-directed")
    parser.add_argument("--track-shift", type=int, default=10, help="MU_SHIFT of the tracking step")
    parser.add_argument("--foe", action="store_true", help="frequency estimator in acquisition, not held at zero")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "py", "dbp_gain_fixed.txt"))
    args = parser.parse_args()

    start = time.time()
    acc.build_library()
    launches = [float(v) for v in args.launches.split(",")]
    rows, plan = dbp_gain.sweep(launches, 1 << 13, args.span, coefs.SECTIONS, 25, 8, 0.005, args.seed, FORMAT)
    best = max(rows, key=lambda row: row[3][0].snr_db)
    launch, _, linear, dbp, _, _ = best

    # the same span record at the peak launch
    rng = np.random.default_rng(args.seed)
    bits = wf.random_bits(rng, (1 << 13, 2), FORMAT).transpose(1, 0, 2)
    span = dbp_gain.fiber.Span(FORMAT, args.span, launch, 8, phase_step=0.005, seed=args.seed + 1)
    field, _ = span.run(bits)
    plan = coefs.DbpPlan(args.span, sections=coefs.SECTIONS, taps=25,
                         watts_per_lsb2=wf.dbm_to_watt(launch) / dbp_gain.NOMINAL_POWER_LSB2)

    fixed_cd = bit_true_snr(field, bits, FORMAT, None, span.register_dispersion(), linear.snr_db, args.repeats, args)
    fixed_dbp = bit_true_snr(field, bits, FORMAT, plan, plan.bulk_disp, dbp[0].snr_db, args.repeats, args)
    float_gain = dbp[0].snr_db - linear.snr_db
    fixed_gain = fixed_dbp - fixed_cd
    fraction = fixed_gain / float_gain if float_gain > 0 else 0.0
    # a bit-true chain far below double precision did not settle, and its gain means nothing
    settled = fixed_cd > linear.snr_db - SETTLE_DB and fixed_dbp > dbp[0].snr_db - SETTLE_DB
    verdict = "PASS" if settled and float_gain > 0 and fraction >= TARGET_FRACTION else "FAIL"
    lines = [
        "16QAM, %.0f km single span, double-precision DBP peak at %.1f dBm" % (args.span, launch),
        "%-18s %12s %12s %10s" % ("chain", "cd_only_dB", "dbp_dB", "gain_dB"),
        "%-18s %12.2f %12.2f %10.2f" % ("double precision", linear.snr_db, dbp[0].snr_db, float_gain),
        "%-18s %12.2f %12.2f %10.2f" % ("bit-true", fixed_cd, fixed_dbp, fixed_gain),
        "bit-true gain is %.0f %% of the double-precision gain, target %.0f %%: %s%s" % (
            100 * fraction, 100 * TARGET_FRACTION, verdict, "" if settled else ", the bit-true chain did not settle"),
        "bit-true chain at LANES %d with second-order Taylor rotation, CMA then %s at MU_SHIFT %d from symbol %d, "
        "FOE_FREQ %s, %d copies of the periodic record, last copy measured, %.0f s" % (
            LANES, "decision-directed" if args.track_mode == 3 else "CMA", args.track_shift, acc.TRACK_FROM,
            "from the estimator" if args.foe else "held at zero", args.repeats, time.time() - start),
    ]
    text = "\n".join(lines)
    print(text)
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
