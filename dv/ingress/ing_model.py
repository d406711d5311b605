"""Word-level model of the sample ingress, written from the ingress page."""

import numpy as np

D_DC = 13
D_IQ = 19
TAPS = 8


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top, top)


class Config:
    def __init__(self, **fields):
        self.dc_en = 1
        self.iq_en = 1
        self.iq_adapt = 0
        self.dc_shift = 10
        self.iq_shift = 12
        self.clip_freeze = 4
        self.pwr_log2 = 6
        self.los_thresh = 0x100
        self.los_words = 64
        self.host_gain = [2048, 2048]
        self.host_phase = [0, 0]
        for name, value in fields.items():
            if not hasattr(self, name):
                raise KeyError(name)
            setattr(self, name, value)


class SkewSet:
    """Integer delays (4) and coefficients (4 x 8) of one commit."""

    def __init__(self, delay=None, coef=None):
        self.delay = list(delay) if delay is not None else [0, 0, 0, 0]
        if coef is None:
            coef = np.zeros((4, TAPS), dtype=np.int64)
            coef[:, 3] = 1024
        self.coef = np.array(coef, dtype=np.int64)


def run(raw, tokens, cfg, sets, set_of_output):
    """raw: int array [words, 4, LANES] of ADC codes. set_of_output[n] picks the
    skew set of output word n. Returns a dict of every observable result."""
    words, lanes_4, lanes = raw.shape
    assert lanes_4 == 4
    l2 = int(np.log2(lanes))
    raw = raw.astype(np.int64)

    # clip counts and freeze
    clipped = (raw == -128) | (raw == 127)
    clip_count = clipped.sum(axis=2)
    freeze = clip_count.sum(axis=1) > cfg.clip_freeze
    word_sum = raw.sum(axis=2)

    # dc removal
    state = [0, 0, 0, 0]
    d = np.zeros((words, 4, lanes), dtype=np.int64)
    for n in range(words):
        for k in range(4):
            dc = rnd(state[k], 22) if cfg.dc_en else 0
            d[n, k] = 4 * raw[n, k] - dc
        m = n - D_DC + 1
        if m >= 0 and not freeze[m]:
            shift = cfg.dc_shift
            for k in range(4):
                state[k] = state[k] + (int(word_sum[m, k]) << (24 - l2 - shift)) - (state[k] >> shift)
    assert np.all(np.abs(d) <= 1020)
    dc_read = [int(sat(rnd(s, 16), 16)) for s in state]

    # skew, with zeros ahead of word 0
    stream = d.transpose(1, 0, 2).reshape(4, words * lanes)
    pad = 11
    padded = np.concatenate([np.zeros((4, pad), dtype=np.int64), stream], axis=1)
    outputs = words - 1
    f = np.zeros((outputs, 4, lanes), dtype=np.int64)
    for n in range(outputs):
        skew = sets[set_of_output[n]]
        for k in range(4):
            acc = np.zeros(lanes, dtype=np.int64)
            for j in range(TAPS):
                start = lanes * n + 3 - j - skew.delay[k] + pad
                acc += skew.coef[k, j] * padded[k, start:start + lanes]
            f[n, k] = sat(rnd(acc, 8), 13)

    # iq correction
    gain_acc = [2048 << 16, 2048 << 16]
    phase_acc = [0, 0]
    steps = []
    clamps = {"gain_high": 0, "gain_low": 0, "phase_high": 0, "phase_low": 0}
    out = np.zeros((outputs, 2, 2, lanes), dtype=np.int64)
    for n in range(outputs):
        for p in range(2):
            if not cfg.iq_adapt:
                gain_acc[p] = cfg.host_gain[p] << 16
                phase_acc[p] = cfg.host_phase[p] << 16
            if cfg.iq_en:
                gain = gain_acc[p] >> 16
                phase = phase_acc[p] >> 16
            else:
                gain, phase = 2048, 0
            i_in = f[n, 2 * p]
            q_in = f[n, 2 * p + 1]
            orth = sat(rnd(2048 * q_in - phase * i_in, 11), 14)
            out[n, p, 1] = sat(rnd(gain * orth, 13), 10)
            out[n, p, 0] = sat(rnd(i_in, 2), 10)

        r = l2 + cfg.iq_shift
        step = []
        for p in range(2):
            i_out = out[n, p, 0]
            q_out = out[n, p, 1]
            err_gain = int(np.sum(i_out * i_out) - np.sum(q_out * q_out))
            err_phase = int(np.sum(i_out * q_out))
            if freeze[n]:
                step.append((0, 0))
            else:
                step.append((int(sat(rnd(err_gain << 13, r), 28)), int(sat(rnd(err_phase << 13, r), 28))))
        steps.append(step)

        m = n - D_IQ + 1
        if cfg.iq_adapt and cfg.iq_en and m >= 0:
            for p in range(2):
                gain = gain_acc[p] + steps[m][p][0]
                phase = phase_acc[p] + steps[m][p][1]
                clamps["gain_high"] += gain > (1 << 28) - 1
                clamps["gain_low"] += gain < 0
                clamps["phase_high"] += phase > (2047 << 16) + 65535
                clamps["phase_low"] += phase < -2047 << 16
                gain_acc[p] = min(max(gain, 0), (1 << 28) - 1)
                phase_acc[p] = min(max(phase, -2047 << 16), (2047 << 16) + 65535)
    if not cfg.iq_adapt:
        for p in range(2):
            gain_acc[p] = cfg.host_gain[p] << 16
            phase_acc[p] = cfg.host_phase[p] << 16
    iq_read = [((phase_acc[p] >> 16) & 0xFFF) << 16 | (gain_acc[p] >> 16) for p in range(2)]

    # power windows and loss of signal
    window = 1 << cfg.pwr_log2
    power_events = []
    low_count = 0
    los = 0
    need = max(cfg.los_words, 1)
    for end in range(window - 1, words, window):
        block = raw[end - window + 1:end + 1]
        power = [rnd(int(np.sum(block[:, k] * block[:, k])), l2 + cfg.pwr_log2 - 4) for k in range(4)]
        if all(value < cfg.los_thresh for value in power):
            low_count = min(low_count + 1, 65535)
            if low_count >= need:
                los = 1
        else:
            low_count = 0
            los = 0
        power_events.append((end, power, los))

    return {
        "out": out,
        "out_token": [bool(tokens[n]) for n in range(outputs)],
        "clip_count": clip_count,
        "dc_read": dc_read,
        "iq_read": iq_read,
        "power_events": power_events,
        "gain_acc": gain_acc,
        "clamps": clamps,
        "phase_acc": phase_acc,
    }
