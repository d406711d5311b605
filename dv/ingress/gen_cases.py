#!/usr/bin/env python3
"""Writes the ingress test cases into build/cases/ingress."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ing_model  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "cases", "ingress")
LANES = 16

CTRL_TOKEN = 1
CTRL_COMMIT_NOW = 2


def field(value, width):
    return int(value) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= field(value, width) << (index * width)
    return word


def write_hex(name, rows):
    with open(os.path.join(CASES, name), "w") as handle:
        for row in rows:
            handle.write("%x\n" % row)


def baseband(rng, words, rms, dc=(0, 0, 0, 0), q_gain=(1.0, 1.0), q_phase=(0.0, 0.0)):
    """Smooth random I/Q per polarization with DC and IQ imbalance, as 8-bit codes."""
    count = words * LANES
    kernel = np.hanning(7)
    lanes = []
    for pol in range(2):
        i_val = np.convolve(rng.normal(size=count), kernel, "same")
        q_val = np.convolve(rng.normal(size=count), kernel, "same")
        i_val /= np.std(i_val)
        q_val /= np.std(q_val)
        q_mix = q_gain[pol] * (np.sin(q_phase[pol]) * i_val + np.cos(q_phase[pol]) * q_val)
        lanes += [i_val, q_mix]
    rms = np.broadcast_to(np.asarray(rms, dtype=float), (count,))
    codes = np.zeros((4, count), dtype=np.int64)
    for k in range(4):
        codes[k] = np.clip(np.round(rms * lanes[k] + dc[k]), -128, 127)
    return codes.reshape(4, words, LANES).transpose(1, 0, 2)


def random_set(rng, extreme=False):
    delay = rng.integers(0, 8, size=4)
    coef = np.zeros((4, 8), dtype=np.int64)
    for k in range(4):
        frac = rng.uniform(-0.5, 0.5)
        taps = np.sinc(np.arange(8) - 3 - frac) * np.hamming(8)
        coef[k] = np.round(1024 * taps / np.sum(taps)) + rng.integers(-20, 21, size=8)
    if extreme:
        coef[rng.integers(0, 4), rng.integers(0, 8)] = -2048
        coef[rng.integers(0, 4), rng.integers(0, 8)] = 2047
    return ing_model.SkewSet(delay, np.clip(coef, -2048, 2047))


def set_row(skew):
    delay = 0
    for k in range(4):
        delay |= int(skew.delay[k]) << (4 * k)
    return delay | pack(skew.coef.reshape(-1), 12) << 15


def cfg_row(cfg):
    row = cfg.dc_en | cfg.iq_en << 1 | cfg.iq_adapt << 2
    row |= cfg.dc_shift << 4 | cfg.iq_shift << 8 | cfg.clip_freeze << 16 | cfg.pwr_log2 << 24
    row |= cfg.los_thresh << 32 | cfg.los_words << 48
    for pol in range(2):
        host = field(cfg.host_phase[pol], 12) << 16 | cfg.host_gain[pol]
        row |= host << (64 + 32 * pol)
    return row


def write_case(name, raw, cfg, events, committed):
    """events: {word: (ctrl bits)}; committed: skew sets in the order of the events."""
    words = raw.shape[0]
    tokens = np.zeros(words, dtype=bool)
    ctrl = np.zeros(words, dtype=np.int64)
    sets = [ing_model.SkewSet()]
    first_output = []
    for word in sorted(events):
        ctrl[word] = events[word]
        if events[word] & CTRL_TOKEN:
            tokens[word] = True
            first_output.append(word)
        else:
            first_output.append(max(word - 1, 0))
    sets += committed
    assert len(first_output) == len(committed)
    set_of_output = np.zeros(words, dtype=np.int64)
    for index, start in enumerate(first_output):
        set_of_output[start:] = index + 1

    result = ing_model.run(raw, tokens, cfg, sets, set_of_output)

    bus_bits = 8 * LANES
    stim = []
    for n in range(words):
        row = 0
        for k in range(4):
            row |= pack(raw[n, k], 8) << (k * bus_bits)
        stim.append(row | int(ctrl[n]) << (4 * bus_bits))

    out_rows = []
    for n, token in enumerate(result["out_token"]):
        row = 0
        for p in range(2):
            samples = []
            for lane in range(LANES):
                samples += [result["out"][n, p, 0, lane], result["out"][n, p, 1, lane]]
            row |= pack(samples, 10) << (p * 20 * LANES)
        out_rows.append(row | int(token) << (40 * LANES))

    clip_rows = [pack(result["clip_count"][n], 8) for n in range(words)]
    power_rows = []
    for end, power, los in result["power_events"]:
        power_rows.append(end | pack(power, 20) << 32 | los << 112)
    final = pack(result["dc_read"], 16) | result["iq_read"][0] << 64 | result["iq_read"][1] << 96

    write_hex(name + "_cfg.hex", [cfg_row(cfg)])
    write_hex(name + "_sets.hex", [set_row(skew) for skew in committed] or [0])
    write_hex(name + "_stim.hex", stim)
    write_hex(name + "_out.hex", out_rows)
    write_hex(name + "_clip.hex", clip_rows)
    write_hex(name + "_power.hex", power_rows or [0])
    write_hex(name + "_final.hex", [final])
    write_hex(name + "_meta.hex", [words, len(out_rows), len(power_rows), len(committed)])
    return result


def main():
    global LANES
    os.makedirs(CASES, exist_ok=True)
    rng = np.random.default_rng(20261220)

    # skew alone, full-range codes and extreme taps
    raw = rng.integers(-128, 128, size=(240, 4, LANES))
    cfg = ing_model.Config(dc_en=0, iq_en=0, pwr_log2=4)
    write_case("skew", raw, cfg, {0: CTRL_COMMIT_NOW}, [random_set(rng, extreme=True)])

    # dc removal with a fast leak
    raw = baseband(rng, 400, 20.0, dc=(21, -35, 7, -2))
    cfg = ing_model.Config(dc_en=1, iq_en=0, dc_shift=3, pwr_log2=4)
    result = write_case("dc", raw, cfg, {}, [])
    print("dc readback", [value / 256 for value in result["dc_read"]])

    # iq correction at host values
    raw = baseband(rng, 300, 25.0, dc=(3, -4, 1, 0), q_gain=(1.1, 0.9), q_phase=(0.1, -0.15))
    cfg = ing_model.Config(dc_shift=4, iq_adapt=0, host_gain=[2300, 1900], host_phase=[-180, 250], pwr_log2=4)
    write_case("iq_hold", raw, cfg, {}, [])

    # iq correction adapting
    raw = baseband(rng, 1000, 25.0, dc=(3, -4, 1, 0), q_gain=(1.15, 0.85), q_phase=(0.12, -0.2))
    cfg = ing_model.Config(dc_shift=4, iq_adapt=1, iq_shift=6, pwr_log2=5)
    result = write_case("iq_adapt", raw, cfg, {}, [])
    print("iq adapt", [hex(value) for value in result["iq_read"]])

    # an unstable step drives both coefficients into their limits
    raw = baseband(rng, 400, 20.0, q_gain=(0.3, 2.5), q_phase=(1.4, -1.4))
    cfg = ing_model.Config(dc_shift=4, iq_adapt=1, iq_shift=2, pwr_log2=4)
    result = write_case("iq_limits", raw, cfg, {}, [])
    print("iq limits", result["clamps"])
    assert all(count > 0 for count in result["clamps"].values())

    # clipping bursts freeze both loops
    rms = np.full(500 * LANES, 22.0)
    for start in (60, 180, 300, 420):
        rms[start * LANES:(start + 25) * LANES] = 90.0
    raw = baseband(rng, 500, rms, dc=(5, -5, 9, -9), q_gain=(1.1, 0.95), q_phase=(0.1, 0.05))
    cfg = ing_model.Config(dc_shift=3, iq_adapt=1, iq_shift=6, clip_freeze=6, pwr_log2=4)
    result = write_case("clip", raw, cfg, {}, [])
    print("clip words frozen", int(np.sum(result["clip_count"].sum(axis=1) > 6)), result["clamps"])

    # power windows and loss of signal
    rms = np.concatenate([np.full(96 * LANES, 30.0), np.full(72 * LANES, 0.8), np.full(64 * LANES, 30.0)])
    raw = baseband(rng, 232, rms)
    cfg = ing_model.Config(dc_shift=6, pwr_log2=3, los_thresh=256, los_words=3)
    result = write_case("power", raw, cfg, {}, [])
    print("los", [event[2] for event in result["power_events"]])

    # commits under traffic and after a stall
    raw = baseband(rng, 220, 30.0, dc=(4, 2, -3, 1), q_gain=(1.05, 0.95), q_phase=(0.05, -0.05))
    cfg = ing_model.Config(dc_shift=5, host_gain=[2100, 2000], host_phase=[40, -60], pwr_log2=4)
    events = {0: CTRL_COMMIT_NOW, 40: CTRL_TOKEN, 101: CTRL_COMMIT_NOW, 150: CTRL_TOKEN}
    committed = [random_set(rng), random_set(rng), random_set(rng, extreme=True), random_set(rng)]
    write_case("commit", raw, cfg, events, committed)

    # the same kinds of case at 64 lanes, shorter
    LANES = 64
    raw = baseband(rng, 300, 25.0, dc=(3, -4, 6, 0), q_gain=(1.15, 0.85), q_phase=(0.12, -0.2))
    cfg = ing_model.Config(dc_shift=3, iq_adapt=1, iq_shift=6, clip_freeze=20, pwr_log2=3, los_thresh=20000, los_words=2)
    events = {0: CTRL_COMMIT_NOW, 60: CTRL_TOKEN, 151: CTRL_COMMIT_NOW, 220: CTRL_TOKEN}
    committed = [random_set(rng), random_set(rng, extreme=True), random_set(rng), random_set(rng)]
    result = write_case("l64_mixed", raw, cfg, events, committed)
    print("l64 clamps", result["clamps"])


if __name__ == "__main__":
    main()
