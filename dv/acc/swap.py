#!/usr/bin/env python3
import argparse
import ctypes
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import accuracy as acc  # noqa: E402
import double_chain as dc  # noqa: E402

# libraries of their own, so that a make accuracy run beside this one keeps its build
acc.LIBRARY = os.path.join(acc.BUILD, "libacc_swap.so")
dc.LIBRARY = os.path.join(dc.BUILD, "libdouble_swap.so")

STAGES = ("equalizer", "derotator", "phase search")
EQ_LIMIT = 511
SYMBOL_LIMIT = 2047


def bit_true_library(chain):
    lib = chain.lib
    lib.acc_capture.restype = ctypes.c_long
    lib.acc_capture.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.c_long] + [ctypes.c_void_p] * 4 + \
        [ctypes.c_long, ctypes.c_void_p]
    lib.acc_tail.restype = ctypes.c_long
    lib.acc_tail.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_void_p, ctypes.c_long, ctypes.c_void_p,
                             ctypes.c_long]
    return lib


def double_library(chain):
    lib = chain.lib
    lib.dc_capture.restype = ctypes.c_long
    lib.dc_capture.argtypes = [ctypes.c_void_p] + [ctypes.c_void_p] * 4 + [ctypes.c_long] + \
        [ctypes.c_void_p] * 6 + [ctypes.c_long, ctypes.c_void_p]
    lib.dc_tail.restype = ctypes.c_long
    lib.dc_tail.argtypes = [ctypes.c_void_p, ctypes.c_int] + [ctypes.c_void_p] * 2 + [ctypes.c_long] + \
        [ctypes.c_void_p] * 2 + [ctypes.c_long]
    return lib


def to_complex(words):
    """(words, 2, N, 2) int16 to (2, words * N) complex."""
    z = words[..., 0].astype(float) + 1j * words[..., 1]
    return z.transpose(1, 0, 2).reshape(2, -1)


def to_words(z, count, limit):
    """(2, words * N) complex to (words, 2, N, 2) int16, rounded half up and limited to +-limit."""
    parts = np.stack([z.real, z.imag], axis=-1)
    parts = np.clip(np.floor(parts + 0.5), -limit, limit).astype(np.int16)
    return np.ascontiguousarray(parts.reshape(2, -1, count, 2).transpose(1, 0, 2, 3))


def switch_bit_true(chain, args):
    chain.set(MIMO_CTRL__MU_SHIFT=args.track_shift, FOE_CTRL__ACQ=0)
    chain.set(CTRL__MIMO_MODE=args.track_mode)


def switch_double(chain, args):
    chain.set(MU_SHIFT=args.track_shift, ACQ=0)
    chain.set(MIMO_MODE=args.track_mode)


def program_double(chain, args, fmt, snr_db, mimo_taps, cpr_m1):
    chain.set(MIMO_TAPS=mimo_taps, CPR_WIN=cpr_m1, FORMAT=acc.wf.FORMATS[fmt]["code"], MIMO_MODE=1,
              MU_SHIFT=args.cma_shift, CMA_R2=acc.cma_r2(fmt, snr_db), FOE_EN=1, CPR_EN=1, ACQ=1,
              LOG2_AVG=acc.foe_log2_avg(args.lanes), GAIN_SHIFT=2, FOE_FREQ=0)
    chain.taps(acc.host_image(mimo_taps))


def capture_bit_true(codes, args, fmt, snr_db, plan, mimo_taps, cpr_m1):
    """Every boundary of the bit-true chain, with the word counts of each at the tracking step."""
    lanes = args.lanes
    syms = lanes // 2
    chain = acc.BitTrueChain(lanes)
    lib = bit_true_library(chain)
    acc.program_bit_true(chain, args, fmt, snr_db, plan, None, mimo_taps, cpr_m1)
    words = acc.adc_words(codes, lanes)
    total = len(words)
    streams = [np.zeros((total, 2, n, 2), dtype=np.int16) for n in (lanes, syms, syms, syms)]
    counts = np.zeros(4, dtype=np.int64)
    switch = acc.TRACK_FROM // syms
    for part, (first, last) in enumerate(((0, switch), (switch, total))):
        block = np.ascontiguousarray(words[first:last])
        if lib.acc_capture(chain.handle, block.ctypes.data, last - first, *[s.ctypes.data for s in streams], total,
                           counts.ctypes.data) < 0:
            raise RuntimeError("capture overflow")
        if part == 0:
            at_switch = counts.copy()
            switch_bit_true(chain, args)
    return [s[:c] for s, c in zip(streams, counts)], at_switch, chain.events()["counted_slips"]


def tail_bit_true(stage, stream, at_switch, args, fmt, snr_db, plan, mimo_taps, cpr_m1):
    """The bit-true units from the input of STAGES[stage] on a given stream."""
    lanes = args.lanes
    chain = acc.BitTrueChain(lanes)
    lib = bit_true_library(chain)
    acc.program_bit_true(chain, args, fmt, snr_db, plan, None, mimo_taps, cpr_m1)
    out = np.zeros((len(stream), 2, lanes // 2, 2), dtype=np.int16)
    produced = 0
    for part, (first, last) in enumerate(((0, at_switch), (at_switch, len(stream)))):
        block = np.ascontiguousarray(stream[first:last])
        view = out[produced:]
        count = lib.acc_tail(chain.handle, stage, block.ctypes.data, last - first, view.ctypes.data, len(view))
        if count < 0:
            raise RuntimeError("tail overflow")
        produced += count
        if part == 0:
            switch_bit_true(chain, args)
    return out[:produced], chain.events()["counted_slips"]


def capture_double(codes, args, fmt, snr_db, plan, mimo_taps, cpr_m1):
    """Equalizer input, equalizer, derotator and phase outputs of the double chain, with the counts at the step."""
    lanes = args.lanes
    syms = lanes // 2
    words = acc.adc_words(codes, lanes)
    sections = [] if plan is None else [(plan.gamma, plan.half_taps[s], plan.taps) for s in range(plan.sections)]
    samples = dc.front_end(words, lanes, acc.bulk_disp(args, plan), sections, plan is not None and plan.taylor == 2,
                           edge=acc.coefs.band_edge(lanes))
    chain = dc.DoubleChain(lanes)
    lib = double_library(chain)
    program_double(chain, args, fmt, snr_db, mimo_taps, cpr_m1)
    total = dc.equalizer_words(len(words))
    switch = dc.equalizer_words(acc.TRACK_FROM // syms)
    buffers = [np.zeros((total, 2, syms)) for _ in range(6)]
    counts = np.zeros(3, dtype=np.int64)
    eq_in_switch = switch
    for part, (first, last) in enumerate(((0, switch), (switch, total))):
        parts = [np.ascontiguousarray(v[first * lanes:last * lanes]) for v in
                 (samples[0].real, samples[0].imag, samples[1].real, samples[1].imag)]
        if lib.dc_capture(chain.handle, *[p.ctypes.data for p in parts], last - first,
                          *[b.ctypes.data for b in buffers], total, counts.ctypes.data) < 0:
            raise RuntimeError("capture overflow")
        if part == 0:
            at_switch = np.concatenate([[eq_in_switch], counts])
            switch_double(chain, args)
    streams = [samples[:, :total * lanes]]
    for index in range(3):
        z = buffers[2 * index][:counts[index]] + 1j * buffers[2 * index + 1][:counts[index]]
        streams.append(z.transpose(1, 0, 2).reshape(2, -1))
    return streams, at_switch, chain.slips()


def tail_double(stage, stream, at_switch, args, fmt, snr_db, mimo_taps, cpr_m1):
    """The double units from the input of STAGES[stage] on a given stream (2, samples) complex."""
    lanes = args.lanes
    syms = lanes // 2
    chain = dc.DoubleChain(lanes)
    lib = double_library(chain)
    program_double(chain, args, fmt, snr_db, mimo_taps, cpr_m1)
    if stage == 0:
        blind = chain.run(stream[:, :at_switch * lanes])
        switch_double(chain, args)
        return np.concatenate([blind, chain.run(stream[:, at_switch * lanes:])], axis=1), chain.slips()
    words = stream.shape[1] // syms
    z = stream[:, :words * syms].reshape(2, words, syms).transpose(1, 0, 2)
    out_re = np.zeros((words, 2, syms))
    out_im = np.zeros((words, 2, syms))
    produced = 0
    for part, (first, last) in enumerate(((0, at_switch), (at_switch, words))):
        re = np.ascontiguousarray(z[first:last].real)
        im = np.ascontiguousarray(z[first:last].imag)
        view_re = out_re[produced:]
        view_im = out_im[produced:]
        count = lib.dc_tail(chain.handle, stage, re.ctypes.data, im.ctypes.data, last - first, view_re.ctypes.data,
                            view_im.ctypes.data, len(view_re))
        if count < 0:
            raise RuntimeError("tail overflow")
        produced += count
        if part == 0:
            switch_double(chain, args)
    out = out_re[:produced] + 1j * out_im[:produced]
    return out.transpose(1, 0, 2).reshape(2, -1), chain.slips()


def score(symbols, bits, fmt, args):
    start, stop = acc.MEASURE_FROM, args.symbols - acc.TAIL_SYMBOLS
    margin = acc.ALIGN_MARGIN
    aligned, sent_bits, covered = acc.align_bit_true(symbols[:, start - margin:], bits[:, start - margin:], fmt)
    if covered < stop - start + margin:
        return float("nan"), -1
    measured = slice(margin, stop - start + margin)
    result = acc.fc.measure(aligned[:, measured], sent_bits[:, measured], fmt, guard=0)
    return result.snr_db, result.slips


def run_row(job):
    row, args = job
    begin = time.time()
    fmt, snr_db = row.fmt, row.snr
    seed = args.seed + 10 * acc.FORMATS.index(fmt) + int(snr_db) + 1000 * row.index
    jones = acc.wf.rotation_matrix(np.random.default_rng(seed + 7))
    row_args = argparse.Namespace(**vars(args))
    row_args.disp = row.sign * args.disp
    link = acc.channel.LinearChannel(fmt, row_args.disp, snr_db, args.offset, args.linewidth, jones, seed)
    field, _, bits = link.record(args.symbols)
    codes = acc.adc_codes(field)
    plan = acc.Section(row.sign * args.section_disp, args.section_taps, args.section_gamma, row.sections,
                       row.taylor, args.nearest_codes) if row.sections else None
    settings = {"mimo_taps": row.mimo_taps, "cpr_m1": row.cpr_m1()}
    syms = args.lanes // 2

    lines = []
    bit_streams, bit_switch, bit_counted = capture_bit_true(codes, row_args, fmt, snr_db, plan, **settings)
    dbl_streams, dbl_switch, dbl_counted = capture_double(codes, row_args, fmt, snr_db, plan, **settings)
    lines.append(("bit-true", "", score(to_complex(bit_streams[3]), bits, fmt, args), bit_counted))
    lines.append(("double", "", score(dbl_streams[3], bits, fmt, args), dbl_counted))

    checks = []
    for stage in range(3):
        # the bit-true units behind each boundary rebuild the bit-true output from their own input
        if stage or args.check_equalizer:
            again, _ = tail_bit_true(stage, bit_streams[stage], int(bit_switch[stage]), row_args, fmt, snr_db, plan,
                                     **settings)
            checks.append(np.array_equal(again, bit_streams[3][:len(again)]) and len(again) == len(bit_streams[3]))

        out, counted = tail_double(stage, to_complex(bit_streams[stage]), int(bit_switch[stage]), row_args, fmt,
                                   snr_db, **settings)
        lines.append(("bit-true", "double from the %s" % STAGES[stage], score(out, bits, fmt, args), counted))

        limit = EQ_LIMIT if stage == 0 else SYMBOL_LIMIT
        width = args.lanes if stage == 0 else syms
        out, counted = tail_bit_true(stage, to_words(dbl_streams[stage], width, limit), int(dbl_switch[stage]),
                                     row_args, fmt, snr_db, plan, **settings)
        lines.append(("double", "bit-true from the %s" % STAGES[stage], score(to_complex(out), bits, fmt, args),
                      counted))
    return row, lines, checks, time.time() - begin


def main():
    parser = argparse.ArgumentParser(description="bit-true and double units swapped at one boundary at a time")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--formats", default="64qam")
    parser.add_argument("--snrs", default="10,15")
    parser.add_argument("--rows", default=None)
    parser.add_argument("--symbols", type=int, default=1 << 19)
    parser.add_argument("--disp", type=float, default=1200.0)
    parser.add_argument("--section-disp", type=float, default=120.0)
    parser.add_argument("--section-taps", type=int, default=25)
    parser.add_argument("--section-gamma", type=int, default=200)
    parser.add_argument("--offset", type=float, default=1e9)
    parser.add_argument("--linewidth", type=float, default=100e3)
    parser.add_argument("--cma-shift", type=int, default=10)
    parser.add_argument("--track-shift", type=int, default=12)
    parser.add_argument("--track-mode", type=int, default=1, choices=(1, 3))
    parser.add_argument("--nearest-codes", action="store_true")
    parser.add_argument("--check-equalizer", action="store_true",
                        help="also rebuild the bit-true output from the equalizer input")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=os.path.join(acc.BUILD, "swap.txt"))
    args = parser.parse_args()
    args.foe_known = False
    args.foe_track = None

    acc.build_library()
    dc.build_library()
    rows = acc.row_set(args.formats.split(","), [float(s) for s in args.snrs.split(",")])
    if args.rows is not None:
        keep = {int(r) for r in args.rows.split(",")}
        rows = [row for row in rows if row.index in keep]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_row, [(row, args) for row in rows]))

    text = ["%-26s %-9s %-34s %8s %6s %7s" % ("row", "upstream", "downstream", "snr_dB", "slips", "counted")]
    good = True
    for row, lines, checks, seconds in results:
        for upstream, downstream, (snr, slips), counted in lines:
            text.append("%-26s %-9s %-34s %8.3f %6d %7d" % (row.label(), upstream, downstream or "-", snr, slips,
                                                           counted))
        text.append("%-26s bit-true units rebuild their own output: %s, %.0f s" % (
            row.label(), "yes" if all(checks) else "NO", seconds))
        good &= all(checks)
    text = "\n".join(text)
    print(text)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
