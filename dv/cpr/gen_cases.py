#!/usr/bin/env python3
"""Writes the carrier phase recovery test cases into build/cases/cpr."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cpr_model  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "cases", "cpr")
SNR_DB = {0: 14.0, 1: 21.0, 2: 27.0}
SER_BOUND = 0.02
SLIP_THRESH = 0x1C00


def field(value, width):
    return int(value) & ((1 << width) - 1)


class Packer:
    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        self.value |= field(value, width) << self.width
        self.width += width


def word_bus(word, packer):
    for s in range(word.shape[0]):
        packer.add(word[s, 0], 12)
        packer.add(word[s, 1], 12)


def constellation(fmt, count, rng):
    levels = 2 * cpr_model.LEVELS[fmt]
    return (2 * rng.integers(0, levels, size=(count, 2)) - levels + 1)


def make_run(lanes, upd, seed, words_per_segment):
    rng = np.random.default_rng(seed)
    syms = lanes // 2
    m1_values = list(range(8))

    # segments of format and window, each opened by a commit token
    segments = [(0, 7)]
    for fmt in (0, 1, 2):
        for m1 in m1_values:
            segments.append((fmt, m1))
    stall_segment = segments.index((1, 3))
    reset_segment = segments.index((2, 0))
    formats, windows, tokens, starts = [], [], [], []
    for index, (fmt, m1) in enumerate(segments):
        count = words_per_segment if index > 0 else 6
        starts.append(len(formats))
        for w in range(count):
            formats.append(fmt)
            windows.append(m1)
            tokens.append(1 if (w == 0 and index > 0 and index != stall_segment) else 0)
    total = len(formats)

    # commit_now in a stall loads both settings: the word held for look-ahead keeps its format,
    # and its window is already the new one
    stall_word = starts[stall_segment]
    windows[stall_word - 1] = windows[stall_word]
    reset_word = starts[reset_segment]

    # carrier phase of each polarization, a drift through several quarter turns plus a walk
    n_sym = total * syms
    phases = []
    for pol in range(2):
        drift = (2.0e-4 if pol == 0 else -1.5e-4) * 2 * math.pi
        walk = np.cumsum(rng.normal(0.0, 0.002, size=n_sym))
        phases.append(0.3 + 1.1 * pol + drift * np.arange(n_sym) + walk)

    sent = np.zeros((total, 2, syms, 2), dtype=np.int64)
    words = np.zeros((total, 2, syms, 2), dtype=np.int64)
    for w in range(total):
        fmt = formats[w]
        g = 1 << cpr_model.GRID_LOG2[fmt]
        power = 2.0 * np.mean(((2 * np.arange(2 * cpr_model.LEVELS[fmt]) - 2 * cpr_model.LEVELS[fmt] + 1) * g) ** 2)
        sigma = math.sqrt(power / (10 ** (SNR_DB[fmt] / 10)) / 2)
        for pol in range(2):
            points = constellation(fmt, syms, rng)
            sent[w, pol] = points
            field_c = (points[:, 0] + 1j * points[:, 1]) * g
            field_c = field_c * np.exp(1j * phases[pol][w * syms:(w + 1) * syms])
            field_c = field_c + sigma * (rng.normal(size=syms) + 1j * rng.normal(size=syms))
            words[w, pol, :, 0] = np.clip(np.round(field_c.real), -2047, 2047)
            words[w, pol, :, 1] = np.clip(np.round(field_c.imag), -2047, 2047)

    angles = rng.uniform(0, 2 * math.pi, size=(total, upd))
    rots = np.stack([np.round(2048 * np.cos(angles)), np.round(2048 * np.sin(angles))], axis=-1).astype(np.int64)

    # clock of every word, random gaps and a few long ones, a stall and a reset without a gap
    clocks = []
    clock = 3
    last_token = None
    for w in range(total):
        clock += 1
        # the shadow may change only once the previous token has left the unit
        if tokens[w] and w != reset_word and last_token is not None and last_token + 2 < w:
            clock = max(clock, clocks[last_token + 2] + cpr_model.LATENCY + 6)
        if tokens[w]:
            last_token = w
        if w == stall_word:
            # the stall commit waits until the last token has left the unit
            commit_now_clock = max(clock + 30, clocks[last_token + 2] + cpr_model.LATENCY + 16)
            clock = commit_now_clock + 30
        elif w == reset_word:
            reset_clock = clock
            clock += 2
        elif w > reset_word - 30 and w < reset_word:
            pass
        else:
            if rng.random() < 0.25:
                clock += int(rng.integers(1, 4))
            if rng.random() < 0.02:
                clock += int(rng.integers(20, 40))
        clocks.append(clock)
    last_clock = clocks[-1] + 60

    # phase recovery switched off over a stretch in the middle
    off_start = clocks[total // 3]
    off_end = clocks[total // 3 + 12]

    def enable_at(c):
        return 0 if off_start <= c < off_end else 1

    # slip threshold of 0 around the reset, so every group but the first after it counts, and
    # a lower one over a stretch of the first half
    low_start = clocks[total // 6]
    low_end = clocks[total // 6 + 20]

    def thresh_at(c):
        if reset_clock - 150 <= c < reset_clock + 150:
            return 0
        if low_start <= c < low_end:
            return 0x0C00
        return SLIP_THRESH

    # the reset loses every word in flight, and the model starts again after it
    parts = []
    for first, end in ((0, reset_word), (reset_word, total)):
        part = cpr_model.run_words(lanes, upd, words[first:end], rots[first:end], formats[first:end],
                                   windows[first:end], tokens[first:end], clocks[first:end], enable_at,
                                   thresh_at=thresh_at)
        check_quality(part, sent[first:end], formats[first:end], enable_at, syms)
        parts.append((first, part))
    outputs = []
    visible_clocks = []
    for first, part in parts:
        for n, o in enumerate(part):
            if first == 0 and o["clock"] >= reset_clock:
                continue
            o["error_kept"] = first > 0 or o["clock"] + cpr_model.ERROR_DELAY < reset_clock
            outputs.append(o)
    assert lanes != 16 or sum(1 for o in outputs if not o["error_kept"]) >= 1

    # shadow fields change a few clocks before each token and hold afterwards
    shadow_fmt = np.zeros(last_clock + 1, dtype=np.int64)
    shadow_win = np.full(last_clock + 1, 7, dtype=np.int64)
    current = (0, 7)
    change_at = {}
    for w in range(total):
        if tokens[w]:
            early = 0 if w == reset_word else int(rng.integers(0, 4))
            change_at[clocks[w] - 2 - early] = (formats[w], windows[w])
    change_at[commit_now_clock - 10] = (formats[stall_word], windows[stall_word])
    for c in range(last_clock + 1):
        if c in change_at:
            current = change_at[c]
        shadow_fmt[c], shadow_win[c] = current

    by_clock = {c: w for w, c in enumerate(clocks)}
    stim = []
    for c in range(last_clock + 1):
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
        p.add(enable_at(c), 1)
        p.add(shadow_fmt[c], 2)
        p.add(shadow_win[c], 3)
        p.add(1 if c == commit_now_clock else 0, 1)
        p.add(0 if reset_clock <= c < reset_clock + 2 else 1, 1)
        p.add(thresh_at(c), 16)
        stim.append(p)

    expect = []
    for o in outputs:
        visible = o["visible"]
        p = Packer()
        word_bus(o["words"][0], p)
        word_bus(o["words"][1], p)
        for pol in range(2):
            for u in range(upd):
                p.add(o["errors"][pol][u, 0], 12)
                p.add(o["errors"][pol][u, 1], 12)
        p.add(o["token"], 1)
        p.add(visible[0], 16)
        p.add(visible[1], 16)
        p.add(o["clock"], 32)
        p.add(o["slips"][0], 9)
        p.add(o["slips"][1], 9)
        p.add(1 if o["error_kept"] else 0, 1)
        expect.append(p)
    return stim, expect


def check_quality(outputs, sent, formats, enable_at, syms):
    """The model itself must recover the carrier: few symbol errors up to a quarter turn per segment."""
    start = 0
    while start < len(outputs):
        end = start + 1
        while end < len(outputs) and formats[end] == formats[start] and outputs[end]["token"] == 0:
            end += 1
        for pol in range(2):
            errors = []
            for r in range(4):
                wrong = total = 0
                for n in range(start + 3, end):
                    if not enable_at(outputs[n]["clock"] - cpr_model.ENABLE_LEAD):
                        continue
                    y = outputs[n]["words"][pol]
                    decided = np.stack([cpr_model.decide(y[:, 0], formats[n]),
                                        cpr_model.decide(y[:, 1], formats[n])], axis=-1)
                    g = 1 << cpr_model.GRID_LOG2[formats[n]]
                    ref_i, ref_q = sent[n, pol, :, 0] * g, sent[n, pol, :, 1] * g
                    for _ in range(r):
                        ref_i, ref_q = -ref_q, ref_i
                    wrong += int(np.sum((decided[:, 0] != ref_i) | (decided[:, 1] != ref_q)))
                    total += syms
                errors.append(wrong / total if total else 0.0)
            best = min(errors)
            assert best <= SER_BOUND, (start, end, pol, formats[start], errors)
        start = end


def write(name, lines, width):
    digits = (width + 3) // 4
    with open(os.path.join(CASES, name), "w", encoding="ascii") as handle:
        handle.write(f"{len(lines):0{digits}x}\n")
        for p in lines:
            handle.write(f"{p.value:0{digits}x}\n")


def main():
    os.makedirs(CASES, exist_ok=True)
    for lanes, seed, per_segment in ((16, 11, 24), (32, 41, 12), (64, 12, 10), (128, 42, 6)):
        upd = min(16, lanes // 4)
        stim, expect = make_run(lanes, upd, seed, per_segment)
        write(f"stim_l{lanes}.hex", stim, stim[0].width)
        write(f"expect_l{lanes}.hex", expect, expect[0].width)
        print(f"lanes {lanes}: {len(stim)} clocks, {len(expect)} words, stim {stim[0].width} bits, "
              f"expect {expect[0].width} bits")


if __name__ == "__main__":
    main()
