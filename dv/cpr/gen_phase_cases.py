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
UPD = 16
SYMS = LANES // 2
FORMAT = 2
GRID = 128
SLIP_THRESH = 0x1C00
DEGREE = math.pi / 180


def mean_power():
    levels = (2 * np.arange(8) - 7) * GRID
    return 2.0 * np.mean(levels.astype(float) ** 2)


def build(name, seed, segments, phase, snr_db, gap_rate=0.25, gain=1.0):
    """Stimulus and model outputs of one case.

    segments is a list of (M1, words), each opened by a commit token, and phase[pol] holds the
    carrier phase of every symbol in radians.
    """
    rng = np.random.default_rng(seed)
    windows, tokens = [], []
    for m1, count in segments:
        for w in range(count):
            windows.append(m1)
            tokens.append(1 if w == 0 else 0)
    total = len(windows)
    formats = [FORMAT] * total

    sigma = math.sqrt(mean_power() / (10 ** (snr_db / 10)) / 2)
    sent = rng.integers(0, 8, size=(total, 2, SYMS, 2)) * 2 - 7
    words = np.zeros((total, 2, SYMS, 2), dtype=np.int64)
    for pol in range(2):
        carrier = np.exp(1j * phase[pol][:total * SYMS]).reshape(total, SYMS)
        noise = sigma * (rng.normal(size=(total, SYMS)) + 1j * rng.normal(size=(total, SYMS)))
        field_c = (sent[:, pol, :, 0] + 1j * sent[:, pol, :, 1]) * GRID * gain * carrier + noise
        words[:, pol, :, 0] = np.clip(np.round(field_c.real), -2047, 2047)
        words[:, pol, :, 1] = np.clip(np.round(field_c.imag), -2047, 2047)
    angles = rng.uniform(0, 2 * math.pi, size=(total, UPD))
    rots = np.stack([np.round(2048 * np.cos(angles)), np.round(2048 * np.sin(angles))], axis=-1).astype(np.int64)

    # random gaps, and no shadow change until the previous token has left the unit
    clocks = []
    clock = 8
    last_token = None
    for w in range(total):
        clock += 1
        if tokens[w] and last_token is not None:
            clock = max(clock, clocks[last_token + 1] + cpr_model.LATENCY + 8)
        if tokens[w]:
            last_token = w
        if rng.random() < gap_rate:
            clock += int(rng.integers(1, 4))
        clocks.append(clock)
    last_clock = clocks[-1] + cpr_model.LATENCY + 20

    outputs = cpr_model.run_words(LANES, UPD, words, rots, formats, windows, tokens, clocks, lambda c: 1,
                                  thresh_at=lambda c: SLIP_THRESH)
    for n, o in enumerate(outputs):
        carry = None
        for m in range(len(outputs)):
            if clocks[m + 1] <= clocks[n + 1] + cpr_model.LATENCY - cpr_model.CARRY_SHOWN:
                carry = outputs[m]["carry"]
        o["visible"] = carry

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
            for u in range(UPD):
                p.add(rots[w, u, 0], 13)
                p.add(rots[w, u, 1], 13)
        else:
            junk = rng.integers(-2048, 2048, size=(SYMS, 2))
            word_bus(junk, p)
            word_bus(junk[::-1], p)
            for u in range(UPD):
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
            for u in range(UPD):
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
    """Quarter turn of the output against the sent symbols, and its symbol errors, per word."""
    turns, errors = [], []
    for n, o in enumerate(outputs):
        y = o["words"][pol]
        d_i, d_q = decide(y[:, 0]), decide(y[:, 1])
        s_i, s_q = sent[n, pol, :, 0], sent[n, pol, :, 1]
        wrong = []
        for _ in range(4):
            wrong.append(int(np.sum((d_i != s_i) | (d_q != s_q))))
            s_i, s_q = -s_q, s_i
        best = int(np.argmin(wrong))
        turns.append(best)
        errors.append(wrong[best])
    return turns, errors


def ideal_errors(words, sent, phase, pol, count):
    """Symbol errors of a receiver that knows the carrier, per word."""
    errors = []
    for n in range(count):
        z = (words[n, pol, :, 0] + 1j * words[n, pol, :, 1]) * np.exp(-1j * phase[pol][n * SYMS:(n + 1) * SYMS])
        d_i = decide(np.round(z.real).astype(np.int64))
        d_q = decide(np.round(z.imag).astype(np.int64))
        errors.append(int(np.sum((d_i != sent[n, pol, :, 0]) | (d_q != sent[n, pol, :, 1]))))
    return errors


def check_stretches(name, outputs, sent, words, phase, margin, settle=4, guard=2):
    """Between counted slips the quarter turn must hold, and the symbol error rate may exceed
    that of a receiver that knows the carrier by at most margin. Words within guard of a counted
    slip are left out, because their windows straddle it."""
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
            seen = sum(errors[k] for k in stretch) / (len(stretch) * SYMS)
            known = sum(ideal[k] for k in stretch) / (len(stretch) * SYMS)
            assert seen <= known + margin, (name, pol, stretch[0], seen, known)
        turns_all.append(turns)
    return turns_all


def slips(outputs, pol):
    return [n for n, o in enumerate(outputs) for _ in range(o["slips"][pol])]


def drift45():
    words = 200
    t = np.arange(words * SYMS)
    phase = [(30 + 30 * t / t[-1]) * DEGREE, (60 - 30 * t / t[-1]) * DEGREE]
    outputs, sent, data, _ = build("cpr_drift45", 31, [(7, words)], phase, 22.0)
    for pol in range(2):
        assert not slips(outputs, pol), ("cpr_drift45", pol, slips(outputs, pol))
    check_stretches("cpr_drift45", outputs, sent, data, phase, 0.01)


def boundary():
    per = 8
    values = [(b - 16 + 0.5) / 128 * 2 * math.pi for b in range(32)]
    phase = []
    for pol in range(2):
        order = values if pol == 0 else values[::-1]
        phase.append(np.repeat(order, per * SYMS))
    outputs, sent, data, _ = build("cpr_boundary", 32, [(7, 32 * per)], phase, 22.0)
    for pol in range(2):
        assert not slips(outputs, pol), ("cpr_boundary", pol, slips(outputs, pol))
    check_stretches("cpr_boundary", outputs, sent, data, phase, 0.01)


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
    for case in (drift45, boundary, walk, jumps, clean, windows, loud):
        case()
        print(f"{case.__name__} written")


if __name__ == "__main__":
    main()
