#!/usr/bin/env python3
"""Writes the demapper and LLR packer test cases into build/cases/cpr."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import output_model  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "cases", "cpr")
LANES = 16


def field(value, width):
    return int(value) & ((1 << width) - 1)


def edge_values(fmt):
    g = 1 << output_model.GRID_LOG2[fmt]
    values = [0, 1, -1, 2047, -2047, -2048, 1024, -1024]
    for k in range(1, 8):
        values += [k * g, -k * g, k * g + 1, -k * g - 1, k * g - 1, -k * g + 1]
    return [v for v in values if -2048 <= v <= 2047]


class Stimulus:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.rows = []
        self.sh_format = 0
        self.sh_scale = 256
        self.enable = 0
        self.fmt_words = 0

    def symbols(self, fmt, directed):
        syms = LANES
        if directed:
            pool = edge_values(fmt)
            return [(int(self.rng.choice(pool)), int(self.rng.choice(pool))) for _ in range(syms)]
        g = 1 << output_model.GRID_LOG2[fmt]
        levels = 2 * (1 << output_model.BITS[fmt]) // 2
        out = []
        for _ in range(syms):
            point = (2 * self.rng.integers(0, levels, size=2) - levels + 1) * g
            noise = self.rng.normal(0, g / 3, size=2)
            out.append(tuple(int(np.clip(round(p + n), -2047, 2047)) for p, n in zip(point, noise)))
        return out

    def clock(self, valid=0, token=0, fmt=0, directed=False, tready=1, rst=1):
        syms = self.symbols(fmt, directed) if valid else [tuple(self.rng.integers(-2048, 2048, size=2)) for _ in range(LANES)]
        self.rows.append({"valid": valid, "token": token, "syms": syms, "sh_format": self.sh_format,
                          "sh_scale": self.sh_scale, "enable": self.enable, "tready": tready, "rst": rst})

    def words(self, count, fmt, tready, valid_rate=1.0, directed=False):
        for _ in range(count):
            k = len(self.rows)
            valid = 1 if self.rng.random() < valid_rate else 0
            self.clock(valid=valid, fmt=fmt, directed=directed, tready=tready(k))

    def commit(self, fmt, scale, word_fmt_before, tready, keep_enable=False):
        """Shadow change, then the token on the next valid word; LLRs are off around a format change."""
        if not keep_enable:
            self.enable = 0
            self.words(4, word_fmt_before, tready)
        self.sh_format, self.sh_scale = fmt, scale
        self.words(2, word_fmt_before, tready)
        self.clock(valid=1, token=1, fmt=fmt, directed=True, tready=tready(len(self.rows)))
        self.words(6, fmt, tready, directed=True)
        self.enable = 1


def build():
    s = Stimulus(21)
    every = lambda k: 1  # noqa: E731
    third = lambda k: 1 if k % 3 == 0 else 0  # noqa: E731
    two_thirds = lambda k: 0 if k % 3 == 0 else 1  # noqa: E731
    sparse = lambda k: 1 if s.rng.random() < 0.6 else 0  # noqa: E731
    marks = {}

    # reset, then QPSK at the minimum TREADY duty
    for _ in range(3):
        s.clock(rst=0)
    s.words(2, 0, every)
    s.enable = 1
    marks["qpsk"] = len(s.rows)
    s.words(90, 0, third, directed=True)
    s.words(60, 0, third)

    # 16QAM at two clocks in three, full scale
    s.commit(1, 4095, 0, two_thirds)
    marks["16qam"] = len(s.rows)
    s.words(90, 1, two_thirds, directed=True)
    s.words(60, 1, two_thirds)

    # 64QAM with TREADY held high, then scale commits under traffic
    s.commit(2, 256, 1, every)
    marks["64qam"] = len(s.rows)
    s.words(80, 2, every, directed=True)
    s.commit(2, 1, 2, every, keep_enable=True)
    s.words(20, 2, every, directed=True)
    s.commit(2, 0, 2, every, keep_enable=True)
    s.words(10, 2, every, directed=True)
    s.commit(2, 700, 2, every, keep_enable=True)
    marks["64qam_end"] = len(s.rows)

    # 64QAM with sparse TREADY drops beats
    marks["sparse"] = len(s.rows)
    s.words(120, 2, sparse)
    marks["sparse_end"] = len(s.rows)
    s.words(20, 2, every, valid_rate=0.0)

    # LLR enable falls inside QPSK and 16QAM beats and rises again
    s.commit(0, 300, 2, every)
    s.words(7, 0, every, valid_rate=0.7)
    for count in (1, 2, 4, 5):
        s.enable = 0
        s.words(3, 0, every)
        s.enable = 1
        s.words(count, 0, every)
    s.enable = 0
    s.words(3, 0, every)
    s.enable = 1
    s.commit(1, 256, 0, every)
    for count in (1, 3, 4):
        s.words(count, 1, every)
        s.enable = 0
        s.words(2, 1, every)
        s.enable = 1
    s.words(30, 1, every, valid_rate=0.8)

    # reset with beats in the FIFO, then traffic straight after it
    s.words(12, 1, lambda k: 0)
    marks["reset"] = len(s.rows)
    for _ in range(3):
        s.clock(valid=1, fmt=1, tready=0, rst=0)
    s.sh_format, s.sh_scale = 0, 256
    s.words(40, 0, two_thirds)
    s.words(20, 0, every, valid_rate=0.0)
    return s, marks


def simulate(s):
    model = output_model.Output(LANES)
    seen = []
    for row in s.rows:
        if not row["rst"]:
            model.reset()
        seen.append(model.outputs())
        if row["rst"]:
            model.clock(row["valid"], row["token"], row["syms"], row["sh_format"], row["sh_scale"],
                        bool(row["enable"]), bool(row["tready"]))
    return seen


def main():
    os.makedirs(CASES, exist_ok=True)
    s, marks = build()
    seen = simulate(s)

    # the stimulus reaches what the test is for
    def overflow_between(a, b):
        return sum(1 for k in range(a, min(b, len(seen))) if seen[k]["overflow"])
    assert overflow_between(0, marks["64qam_end"]) == 0
    assert overflow_between(marks["sparse"], marks["sparse_end"]) > 5
    assert sum(1 for o in seen if o["partial"]) >= 4
    assert sum(1 for o in seen if o["head"] is not None and o["head"][1] & 4) >= 6
    assert any(o["tvalid"] for o in seen[marks["reset"] - 2:marks["reset"]])
    for fmt in (0, 1, 2):
        values = set()
        for o in seen:
            if o["demap"] is not None and o["demap"]["format"] == fmt:
                values |= set(o["demap"]["llrs"])
        assert {15, -15} <= values, fmt

    stim_lines, event_lines, beat_lines, word_lines = [], [], [], []
    for row, out in zip(s.rows, seen):
        value = 0
        width = 0
        for i, q in row["syms"]:
            value |= field(i, 12) << width
            value |= field(q, 12) << (width + 12)
            width += 24
        for bits, w in ((row["valid"], 1), (row["token"], 1), (row["sh_format"], 2), (row["sh_scale"], 12),
                        (row["enable"], 1), (row["tready"], 1), (row["rst"], 1)):
            value |= field(bits, w) << width
            width += w
        stim_lines.append(value)

        demap = out["demap"]
        events = (int(out["tvalid"]) | int(out["token_out"]) << 1 | int(out["partial"]) << 2 |
                  int(out["overflow"]) << 3 | int(demap is not None) << 4)
        event_lines.append(events)
        if out["tvalid"] and row["tready"] and row["rst"]:
            data, user = out["head"]
            beat_lines.append(output_model.pack_llrs(data) | user << (30 * LANES))
        if demap is not None:
            word_lines.append(output_model.pack_llrs(demap["llrs"]) | demap["format"] << (30 * LANES) |
                              int(demap["token"]) << (30 * LANES + 2))

    stim_w = 24 * LANES + 19
    for name, lines, width in (("out_stim_l16.hex", stim_lines, stim_w), ("out_events_l16.hex", event_lines, 8),
                               ("out_beats_l16.hex", beat_lines, 30 * LANES + 3),
                               ("out_words_l16.hex", word_lines, 30 * LANES + 3)):
        digits = (width + 3) // 4
        with open(os.path.join(CASES, name), "w", encoding="ascii") as handle:
            handle.write(f"{len(lines):0{digits}x}\n")
            for line in lines:
                handle.write(f"{line:0{digits}x}\n")
    print(f"{len(stim_lines)} clocks, {len(beat_lines)} beats, {len(word_lines)} words, "
          f"{sum(1 for o in seen if o['overflow'])} overflows, {sum(1 for o in seen if o['partial'])} partial")


if __name__ == "__main__":
    main()
