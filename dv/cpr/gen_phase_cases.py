#!/usr/bin/env python3
"""Writes the 64QAM phase cases of the carrier phase recovery into build/cases/cpr."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cpr_model  # noqa: E402
from gen_cases import Packer, word_bus, write  # noqa: E402

LANES = 64
SYMS = LANES // 2
FORMAT = 2
GRID = 128
SLIP_THRESH = 0x1C00
DEGREE = math.pi / 180


def mean_power():
    levels = (2 * np.arange(8) - 7) * GRID
    return 2.0 * np.mean(levels.astype(float) ** 2)


def build(name, seed, segments, phase, snr_db, gap_rate=0.25, gain=1.0, lanes=LANES):
    """Stimulus and model outputs of one case.

    segments is a list of (M1, words), each opened by a commit token, and phase[pol] holds the
    carrier phase of every symbol in radians.
    """
    rng = np.random.default_rng(seed)
    syms = lanes // 2
    upd = min(16, lanes // 4)
    windows, tokens = [], []
    for m1, count in segments:
        for w in range(count):
            windows.append(m1)
            tokens.append(1 if w == 0 else 0)
    total = len(windows)
    formats = [FORMAT] * total

    sigma = math.sqrt(mean_power() / (10 ** (snr_db / 10)) / 2)
    sent = rng.integers(0, 8, size=(total, 2, syms, 2)) * 2 - 7
    words = np.zeros((total, 2, syms, 2), dtype=np.int64)
    for pol in range(2):
        carrier = np.exp(1j * phase[pol][:total * syms]).reshape(total, syms)
        noise = sigma * (rng.normal(size=(total, syms)) + 1j * rng.normal(size=(total, syms)))
        field_c = (sent[:, pol, :, 0] + 1j * sent[:, pol, :, 1]) * GRID * gain * carrier + noise
        words[:, pol, :, 0] = np.clip(np.round(field_c.real), -2047, 2047)
        words[:, pol, :, 1] = np.clip(np.round(field_c.imag), -2047, 2047)
    angles = rng.uniform(0, 2 * math.pi, size=(total, upd))
    rots = np.stack([np.round(2048 * np.cos(angles)), np.round(2048 * np.sin(angles))], axis=-1).astype(np.int64)

    # random gaps, and no shadow change until the previous token has left the unit
    clocks = []
    clock = 8
    last_token = None
    for w in range(total):
        clock += 1
        if tokens[w] and last_token is not None:
            clock = max(clock, clocks[last_token + 2] + cpr_model.LATENCY + 8)
        if tokens[w]:
            last_token = w
        if rng.random() < gap_rate:
            clock += int(rng.integers(1, 4))
        clocks.append(clock)
    last_clock = clocks[-1] + cpr_model.LATENCY + 20

    outputs = cpr_model.run_words(lanes, upd, words, rots, formats, windows, tokens, clocks, lambda c: 1,
                                  thresh_at=lambda c: SLIP_THRESH)

    shadow = {}
    for w in range(total):
        if tokens[w]:
            shadow[clocks[w] - 3] = windows[w]
    stim = []
    window = segments[0][0]
    by_clock = {c: w for w, c in enumerate(clocks)}
    for c in range(last_clock + 1):
        window = shadow.get(c, window)
        p = Packer()
        w = by_clock.get(c)
        if w is not None:
            word_bus(words[w, 0], p)
            word_bus(words[w, 1], p)
            for u in range(upd):
                p.add(rots[w, u, 0], 13)
                p.add(rots[w, u, 1], 13)
        else:
            junk = rng.integers(-2048, 2048, size=(syms, 2))
            word_bus(junk, p)
            word_bus(junk[::-1], p)
            for u in range(upd):
                p.add(rng.integers(-4096, 4096), 13)
                p.add(rng.integers(-4096, 4096), 13)
        p.add(1 if w is not None else 0, 1)
        p.add(tokens[w] if w is not None else 0, 1)
        p.add(1, 1)
        p.add(FORMAT, 2)
        p.add(window, 3)
        p.add(0, 1)
        p.add(1, 1)
        p.add(SLIP_THRESH, 16)
        stim.append(p)

    expect = []
    for o in outputs:
        p = Packer()
        word_bus(o["words"][0], p)
        word_bus(o["words"][1], p)
        for pol in range(2):
            for u in range(upd):
                p.add(o["errors"][pol][u, 0], 12)
                p.add(o["errors"][pol][u, 1], 12)
        p.add(o["token"], 1)
        p.add(o["visible"][0], 16)
        p.add(o["visible"][1], 16)
        p.add(o["clock"], 32)
        p.add(o["slips"][0], 9)
        p.add(o["slips"][1], 9)
        p.add(1, 1)
        expect.append(p)

    write(f"stim_{name}.hex", stim, stim[0].width)
    write(f"expect_{name}.hex", expect, expect[0].width)
    return outputs, sent, words, windows


def decide(values):
    return cpr_model.decide(values, FORMAT) >> 7


def turns_and_errors(outputs, sent, pol):
    """Quarter turn of the output against the sent symbols, and its symbol errors, per word.
    Below 32 symbols a word the turn is judged over the neighbouring words up to 32 symbols, because
    one word of 8 noisy 64QAM symbols can fit another quarter turn better by chance."""
    syms = sent.shape[2]
    span = max(1, 32 // syms)
    wrong = []
    for n, o in enumerate(outputs):
        y = o["words"][pol]
        d_i, d_q = decide(y[:, 0]), decide(y[:, 1])
        s_i, s_q = sent[n, pol, :, 0], sent[n, pol, :, 1]
        by_turn = []
        for _ in range(4):
            by_turn.append(int(np.sum((d_i != s_i) | (d_q != s_q))))
            s_i, s_q = -s_q, s_i
        wrong.append(by_turn)
    wrong = np.array(wrong)
    turns, errors = [], []
    for n in range(len(outputs)):
        first = max(0, min(n - (span - 1) // 2, len(outputs) - span))
        best = int(np.argmin(wrong[first:first + span].sum(axis=0)))
        turns.append(best)
        errors.append(int(wrong[n, best]))
    return turns, errors


def ideal_errors(words, sent, phase, pol, count):
    """Symbol errors of a receiver that knows the carrier, per word."""
    errors = []
    for n in range(count):
        syms = words.shape[2]
        z = (words[n, pol, :, 0] + 1j * words[n, pol, :, 1]) * np.exp(-1j * phase[pol][n * syms:(n + 1) * syms])
        d_i = decide(np.round(z.real).astype(np.int64))
        d_q = decide(np.round(z.imag).astype(np.int64))
        errors.append(int(np.sum((d_i != sent[n, pol, :, 0]) | (d_q != sent[n, pol, :, 1]))))
    return errors


def check_stretches(name, outputs, sent, words, phase, margin, settle=4, guard=2):
    """Between counted slips the quarter turn must hold, and the symbol error rate may exceed
    that of a receiver that knows the carrier by at most margin. Words within guard of a counted
    slip are left out, because their windows straddle it."""
    syms = words.shape[2]
    turns_all = []
    for pol in range(2):
        turns, errors = turns_and_errors(outputs, sent, pol)
        ideal = ideal_errors(words, sent, phase, pol, len(outputs))
        marked = [n for n, o in enumerate(outputs) if o["slips"][pol] > 0]
        cuts = [settle] + [x for n in marked for x in (n - guard, n + guard + 1)] + [len(outputs)]
        for first, end in zip(cuts[0::2], cuts[1::2]):
            stretch = list(range(max(first, settle), end))
            if not stretch:
                continue
            assert all(turns[k] == turns[stretch[0]] for k in stretch), \
                (name, pol, "quarter turn without a counted slip", stretch[0], turns[stretch[0]:end])
            seen = sum(errors[k] for k in stretch) / (len(stretch) * syms)
            known = sum(ideal[k] for k in stretch) / (len(stretch) * syms)
            assert seen <= known + margin, (name, pol, stretch[0], seen, known)
        turns_all.append(turns)
    return turns_all


def slips(outputs, pol):
    return [n for n, o in enumerate(outputs) for _ in range(o["slips"][pol])]


def drift45(lanes=LANES):
    syms = lanes // 2
    name = "cpr_drift45" if lanes == LANES else f"cpr_drift45_l{lanes}"
    words = 200 * LANES // lanes
    t = np.arange(words * syms)
    phase = [(30 + 30 * t / t[-1]) * DEGREE, (60 - 30 * t / t[-1]) * DEGREE]
    outputs, sent, data, _ = build(name, 31, [(7, words)], phase, 22.0, lanes=lanes)
    for pol in range(2):
        assert not slips(outputs, pol), (name, pol, slips(outputs, pol))
    check_stretches(name, outputs, sent, data, phase, 0.01)


def boundary(lanes=LANES):
    syms = lanes // 2
    name = "cpr_boundary" if lanes == LANES else f"cpr_boundary_l{lanes}"
    per = 8 * LANES // lanes
    values = [(b - 16 + 0.5) / 128 * 2 * math.pi for b in range(32)]
    phase = []
    for pol in range(2):
        order = values if pol == 0 else values[::-1]
        phase.append(np.repeat(order, per * syms))
    outputs, sent, data, _ = build(name, 32, [(7, 32 * per)], phase, 22.0, lanes=lanes)
    for pol in range(2):
        assert not slips(outputs, pol), (name, pol, slips(outputs, pol))
    check_stretches(name, outputs, sent, data, phase, 0.01)


def phase_error_by_group(outputs, phase, lanes, skip=4):
    """RMS distance in degrees of the applied phase of each group position from the carrier at
    the centre of the group, taken modulo a quarter turn."""
    syms = lanes // 2
    groups = syms // 8
    squares = np.zeros(groups)
    count = 0
    for n, o in enumerate(outputs[skip:], start=skip):
        for pol in range(2):
            for k in range(groups):
                carrier = phase[pol][n * syms + 8 * k + 4]
                applied = o["applied"][pol][k] / 65536 * 2 * math.pi
                error = (applied - carrier + math.pi / 4) % (math.pi / 2) - math.pi / 4
                squares[k] += error * error
        count += 2
    return np.sqrt(squares / count) / DEGREE


def last_groups():
    """64QAM at W = 64 and 20 dB with a drifting carrier. The RMS phase error may differ by at
    most 10 % between group positions. A refinement window shortened at the word end gave 17 %
    to 24 % more error on group 3 than on group 0 at 18 to 20 dB."""
    words = 160
    t = np.arange(words * SYMS)
    phase = [(10 + 25 * t / t[-1]) * DEGREE, (-5 - 20 * t / t[-1]) * DEGREE]
    outputs, _, _, _ = build("cpr_last_groups", 39, [(7, words)], phase, 20.0)
    spread = phase_error_by_group(outputs, phase, LANES)
    print(f"cpr_last_groups: rms phase error by group {np.round(spread, 2).tolist()} degrees")
    assert spread.max() <= 1.1 * spread.min(), ("cpr_last_groups", spread.tolist())


def walk():
    words = 240
    rng = np.random.default_rng(33)
    phase = [0.4 + np.cumsum(rng.normal(0, 0.004, size=words * SYMS)),
             -1.0 + np.cumsum(rng.normal(0, 0.004, size=words * SYMS))]
    outputs, sent, data, _ = build("cpr_walk", 34, [(3, words)], phase, 22.0)
    check_stretches("cpr_walk", outputs, sent, data, phase, 0.01)


def jumps():
    words = 240
    t = np.arange(words * SYMS)
    steps = [(60, 50), (120, -50), (180, 140)]
    phase = []
    for pol in range(2):
        p = np.full(t.shape, (10.0 if pol == 0 else -20.0) * DEGREE)
        for word, degrees in steps:
            p[t >= word * SYMS + 16] += degrees * DEGREE
        phase.append(p)
    outputs, sent, data, _ = build("cpr_jumps", 35, [(7, words)], phase, 22.0)
    turns = check_stretches("cpr_jumps", outputs, sent, data, phase, 0.01)
    for pol in range(2):
        seen = slips(outputs, pol)
        assert len(seen) == 3, ("cpr_jumps", pol, seen)
        for (word, _), at in zip(steps, seen):
            assert word - 2 <= at <= word + 2, ("cpr_jumps", pol, seen)
        marks = [turns[pol][w] for w in (55, 110, 170, 230)]
        moved = [(marks[i + 1] - marks[i]) % 4 for i in range(3)]
        assert moved == [1, 3, 2], ("cpr_jumps", pol, marks)


def clean():
    words = 200
    phase = [np.full(words * SYMS, 20 * DEGREE), np.full(words * SYMS, -33 * DEGREE)]
    outputs, sent, data, _ = build("cpr_clean", 36, [(7, words)], phase, 20.0)
    for pol in range(2):
        assert not slips(outputs, pol), ("cpr_clean", pol, slips(outputs, pol))
    check_stretches("cpr_clean", outputs, sent, data, phase, 0.01)


def windows():
    per = 25
    t = np.arange(8 * per * SYMS)
    phase = [(5 + 20 * t / t[-1]) * DEGREE, (-40 + 25 * t / t[-1]) * DEGREE]
    outputs, sent, data, _ = build("cpr_windows", 37, [(m1, per) for m1 in range(8)], phase, 22.0)
    for pol in range(2):
        assert not slips(outputs, pol), ("cpr_windows", pol, slips(outputs, pol))
        turns, errors = turns_and_errors(outputs, sent, pol)
        ideal = ideal_errors(data, sent, phase, pol, len(outputs))
        assert len(set(turns[4:])) == 1, ("cpr_windows", pol, "quarter turn without a counted slip")

        # eight symbols are too few for 64QAM at this SNR, so m = 1 gets a wider margin
        for m1 in range(8):
            segment = range(max(4, m1 * per + 2), min(len(outputs), (m1 + 1) * per))
            seen = sum(errors[k] for k in segment) / (len(segment) * SYMS)
            known = sum(ideal[k] for k in segment) / (len(segment) * SYMS)
            assert seen <= known + (0.03 if m1 == 0 else 0.01), ("cpr_windows", pol, m1, seen, known)


def loud():
    """The outer points of a word 1.6 times too large saturate the slicer error, so the sum of
    two group sums in the window passes 2^16 at some test phases and not at others. The case
    is compared with the model only, because no decision is right at this gain."""
    words = 60
    phase = [np.full(words * SYMS, 20 * DEGREE), np.full(words * SYMS, -33 * DEGREE)]
    _, _, data, _ = build("cpr_loud", 38, [(7, words)], phase, 22.0, gain=1.6)
    crossing = 0
    pairs = 0
    for pol in range(2):
        sums = [cpr_model.distances(data[n, pol, :, 0], data[n, pol, :, 1], FORMAT).reshape(-1, 8, 32).sum(axis=1)
                for n in range(words)]
        flat = np.concatenate(sums)
        for first in range(len(flat) - 1):
            over = flat[first] + flat[first + 1] >= 1 << 16
            pairs += 1
            crossing += int(over.any() and not over.all())
    assert crossing >= pairs // 10, ("cpr_loud", crossing, pairs)


def main():
    for case in (drift45, boundary, walk, jumps, clean, windows, loud, last_groups):
        case()
        print(f"{case.__name__} written")
    for case in (drift45, boundary):
        case(16)
        print(f"{case.__name__} at 16 lanes written")


if __name__ == "__main__":
    main()
