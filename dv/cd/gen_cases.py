#!/usr/bin/env python3
"""Writes the bulk CD and timing test cases into build/cases/cd."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cd_model  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "cases", "cd")
BANK_BOUND = 4.5


def hex_field(value, width):
    return value & ((1 << width) - 1)


def write_coef(lanes, seed):
    full = 7500 * lanes // 256
    rng = np.random.default_rng(seed)
    disps = [0, full, -full, full // 2, -full // 2, 1, -1, 32767, -32768]
    disps += [int(v) for v in rng.integers(-full, full + 1, size=3)]
    lines = [f"{len(disps):08x}"]
    for disp in disps:
        values = cd_model.bank(disp, lanes)
        if abs(disp) <= full:
            error = cd_model.check_bank_float(disp, lanes, values)
            assert error < BANK_BOUND, (disp, error)
        lines.append(f"{hex_field(disp, 16):08x}")
        for cos_value, sin_value in values:
            lines.append(f"{(hex_field(sin_value, 12) << 12) | hex_field(cos_value, 12):08x}")
    path = os.path.join(CASES, f"coef_l{lanes}.hex")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


SEGMENT_WORDS = 60
OFFSET = 2.5e9 / cd_model.SAMPLE_RATE
SIGNAL_BAND = 0.275
SIGMA = 100.0

# kind: 0 no commit (all-pass), 1 generated bank, 2 commit without a bank, 3 generator restarted,
# 4 generated bank loaded by commit_now while the input is stalled, 5 reset in mid-traffic (last),
# 6 token on the first word and a stall ended by commit_now before the second word
def bulk_segments(lanes):
    full = 7500 * lanes // 256
    mid = full // 2
    return [
        dict(kind=0, disp=0, first=0, offset=0.0, edge=2 * lanes, trim=0),
        dict(kind=1, disp=full, first=0, offset=0.0, edge=None, trim=0),
        dict(kind=1, disp=-full, first=0, offset=0.0, edge=None, trim=0),
        dict(kind=1, disp=mid, first=0, offset=OFFSET, edge=None, trim=None),
        dict(kind=1, disp=-mid, first=0, offset=-OFFSET, edge=None, trim=None),
        dict(kind=1, disp=full, first=0, offset=OFFSET, edge=None, trim=None),
        dict(kind=2, disp=full, first=0, offset=OFFSET, edge="same", trim="same"),
        dict(kind=3, disp=-full, first=-full // 5, offset=-OFFSET, edge=None, trim=None),
        dict(kind=1, disp=0, first=0, offset=0.0, edge=int(0.3 * 4 * lanes), trim=3),
        dict(kind=4, disp=mid, first=0, offset=0.0, edge=None, trim=None),
        dict(kind=6, disp=-full, first=0, offset=-OFFSET, edge=None, trim=None),
        dict(kind=1, disp=-mid, first=0, offset=0.0, edge=None, trim=None),
        dict(kind=5, disp=0, first=0, offset=0.0, edge=2 * lanes, trim=0),
    ]


def pack_sample(value, width, scale):
    re = int(np.floor(value.real * scale + 0.5))
    im = int(np.floor(value.imag * scale + 0.5))
    return (hex_field(im, width) << width) | hex_field(re, width)


def write_bulk(lanes, seed):
    rng = np.random.default_rng(seed)
    segments = bulk_segments(lanes)
    words = SEGMENT_WORDS * len(segments)
    samples = words * lanes
    size = 1 << int(math.ceil(math.log2(samples + 64 * lanes)))

    # input stream, one band-limited signal per segment
    # The stalled token segment draws from a generator of its own, so the other segments keep the
    # signals they had before it was added.
    extra = np.random.default_rng(seed + 1)
    streams = []
    for pol in range(2):
        parts = [cd_model.band_noise(SEGMENT_WORDS * lanes, SIGMA, SIGNAL_BAND, seg["offset"],
                                     extra if seg["kind"] == 6 else rng)
                 for seg in segments]
        streams.append(cd_model.quantize(np.concatenate(parts), 10))

    # settings and references per segment
    refs = [np.zeros(samples, dtype=complex) for _ in range(2)]
    floats = [np.zeros(samples, dtype=complex) for _ in range(2)]
    ctrl = [len(segments), words]
    disp, trim, edge, all_pass = 0, 0, 2 * lanes, True
    bank_values = None
    bound_rounding = cd_model.rounding_bound(lanes)
    for index, seg in enumerate(segments):
        first = index * SEGMENT_WORDS * lanes
        last = first + SEGMENT_WORDS * lanes
        if seg["kind"] in (1, 3, 4, 6):
            disp = seg["disp"]
            bank_values = cd_model.bank(disp, lanes)
            all_pass = False
        if seg["kind"] == 5:
            disp, trim, edge, all_pass, bank_values = 0, 0, 2 * lanes, True, None
        if seg["kind"] not in (0, 5) and seg["trim"] != "same":
            edges = [seg["edge"]] if seg["edge"] is not None else range(lanes, 2 * lanes + 1)
            trims = [seg["trim"]] if seg["trim"] is not None else range(-4, 5)
            trim, edge = best_setting(streams, lanes, disp, edges, trims, bank_values, first, last)
        coefficients = cd_model.coefficient_vector(lanes, bank_values, trim, edge, all_pass)
        error = 0.0
        power = 0.0
        for pol in range(2):
            # a reset empties the history, so the unit sees zeros before the segment
            stream = streams[pol].copy()
            if seg["kind"] == 5:
                stream[:first] = 0
            ref = cd_model.linear_response(stream, disp, lanes, trim, all_pass, size)
            floating = cd_model.overlap_save_float(stream, lanes, coefficients)
            refs[pol][first:last] = ref[first:last]
            floats[pol][first:last] = floating[first:last]
            error += np.mean(np.abs(floating[first:last] - ref[first:last]) ** 2) / 2
            power += np.mean(np.abs(ref[first:last]) ** 2) / 2
        snr = 10 * math.log10(power / error)
        assert snr > 20, (index, snr)
        bound = 1.2 * error + bound_rounding
        print(f"lanes {lanes} segment {index} disp {disp} trim {trim} edge {edge} "
              f"float SNR {snr:.1f} dB, bound {bound:.3f} LSB^2 ({10 * math.log10(power / bound):.1f} dB)")
        ctrl += [index * SEGMENT_WORDS, seg["kind"], hex_field(disp, 16), hex_field(seg["first"], 16),
                 hex_field(trim, 5), edge, int(math.ceil(bound * 1000)), int(math.ceil(bound_rounding * 1000))]

    lines_in = []
    lines_ref = []
    lines_float = []
    for word in range(words):
        for pol in range(2):
            for lane in range(lanes):
                position = word * lanes + lane
                lines_in.append(f"{pack_sample(streams[pol][position], 10, 1):05x}")
                lines_ref.append(f"{pack_sample(refs[pol][position], 16, 32):08x}")
                lines_float.append(f"{pack_sample(floats[pol][position], 16, 32):08x}")
    name = f"bulk_l{lanes}"
    with open(os.path.join(CASES, name + "_ctrl.hex"), "w") as handle:
        handle.write("\n".join(f"{value:08x}" for value in ctrl) + "\n")
    with open(os.path.join(CASES, name + "_in.hex"), "w") as handle:
        handle.write("\n".join(lines_in) + "\n")
    with open(os.path.join(CASES, name + "_ref.hex"), "w") as handle:
        handle.write("\n".join(lines_ref) + "\n")
    with open(os.path.join(CASES, name + "_float.hex"), "w") as handle:
        handle.write("\n".join(lines_float) + "\n")


def best_setting(streams, lanes, disp, edges, trims, bank_values, first, last):
    """Trim and band edge with the smallest overlap-save error on this segment."""
    size = 1 << int(math.ceil(math.log2(len(streams[0]) + 64 * lanes)))
    best = None
    for trim in trims:
        refs = [cd_model.linear_response(stream, disp, lanes, trim, False, size) for stream in streams]
        for edge in edges:
            coefficients = cd_model.coefficient_vector(lanes, bank_values, trim, edge, False)
            error = 0.0
            for stream, ref in zip(streams, refs):
                floating = cd_model.overlap_save_float(stream, lanes, coefficients)
                error += np.mean(np.abs(floating[first:last] - ref[first:last]) ** 2)
            if best is None or error < best[0]:
                best = (error, trim, edge)
    return best[1], best[2]


PULSE_SPAN = 40
PULSE_STEPS = 32


def write_pulse(disp):
    pulse = cd_model.dispersed_pulse(disp, PULSE_SPAN, PULSE_STEPS)
    lines = [f"{pack_sample(value, 16, 16384):08x}" for value in pulse]
    with open(os.path.join(CASES, f"pulse_d{disp}.hex"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    os.makedirs(CASES, exist_ok=True)
    write_coef(16, 16)
    write_coef(64, 64)
    write_coef(256, 256)
    write_bulk(16, 1016)
    write_pulse(0)
    write_pulse(234)
    write_pulse(468)


if __name__ == "__main__":
    main()
