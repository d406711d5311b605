"""Word-level model of the carrier phase recovery, written from its unit page."""

import math

import numpy as np

GRID_LOG2 = {0: 9, 1: 8, 2: 7}
LEVELS = {0: 1, 1: 2, 2: 4}
ERROR_SHIFT = {0: 4, 1: 3, 2: 2}
LATENCY = 49
ERROR_DELAY = 6
ENABLE_LEAD = 4
CARRY_SHOWN = 20
SLIP_AT = 13
ATAN_STEPS = [round(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(12)]

TEST_COS = np.array([round(128 * math.cos(2 * math.pi * (b - 16) / 128)) for b in range(32)])
TEST_SIN = np.array([round(128 * math.sin(2 * math.pi * (b - 16) / 128)) for b in range(32)])
FINE_COS = np.array([round(2048 * math.cos(2 * math.pi * f / 1024)) for f in range(256)])
FINE_SIN = np.array([round(2048 * math.sin(2 * math.pi * f / 1024)) for f in range(256)])


def round_sat(value, shift, width):
    value = np.asarray(value, dtype=np.int64)
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    limit = (1 << (width - 1)) - 1
    return np.clip(value, -limit, limit)


def decide(value, fmt):
    """Nearest level (2k+1)g, clamped, a value on a boundary going up."""
    log2g = GRID_LOG2[fmt]
    level = np.clip(np.asarray(value, dtype=np.int64) >> (log2g + 1), -LEVELS[fmt], LEVELS[fmt] - 1)
    return (2 * level + 1) << log2g


def distances(z_i, z_q, fmt):
    """Distance of every symbol at every test phase, shape (symbols, 32)."""
    z_i = np.asarray(z_i, dtype=np.int64)[:, None]
    z_q = np.asarray(z_q, dtype=np.int64)[:, None]
    u_i = (z_i * TEST_COS + z_q * TEST_SIN + 64) >> 7
    u_q = (z_q * TEST_COS - z_i * TEST_SIN + 64) >> 7
    e_i = round_sat(u_i - decide(u_i, fmt), ERROR_SHIFT[fmt], 7)
    e_q = round_sat(u_q - decide(u_q, fmt), ERROR_SHIFT[fmt], 7)
    return e_i * e_i + e_q * e_q


def cordic_angle(re, im):
    """Angle of (re, im) in 2^-16 turn by the 12-iteration vectoring CORDIC of the page."""
    x, y, a = int(re), int(im), 0
    if x < 0:
        x, y, a = -x, -y, 0x8000
    for i, step in enumerate(ATAN_STEPS):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + step
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - step
        assert abs(x) < 1 << 23 and abs(y) < 1 << 23
    return a % 65536


def level_64qam(value):
    return 2 * np.clip(np.asarray(value, dtype=np.int64) >> 8, -4, 3) + 1


def quarter_turn(v_i, v_q, q, sign):
    """(v_i + j v_q) times (sign*j)^q."""
    for _ in range(q):
        if sign < 0:
            v_i, v_q = v_q, -v_i
        else:
            v_i, v_q = -v_q, v_i
    return v_i, v_q


class Cpr:
    def __init__(self, lanes, upd, rot_shift=11):
        self.lanes = lanes
        self.syms = lanes // 2
        self.groups = self.syms // 8
        self.upd = upd
        self.rot_shift = rot_shift
        self.index_last = [16, 16]
        self.carry = [0, 0]
        self.previous_sums = [None, None]

    def group_sums(self, word, fmt):
        """Group sums of one word and polarization, shape (groups, 32)."""
        d = distances(word[:, 0], word[:, 1], fmt)
        return d.reshape(self.groups, 8, 32).sum(axis=1)

    def estimate(self, pol, sums, formats, n, m1):
        """Group phases and wrapped steps of output word n from the group sums of words n-1, n, n+1."""
        m = min(m1 + 1, self.lanes // 8)
        low = -((m - 1) >> 1)
        indices = []
        for k in range(self.groups):
            total = np.zeros(32, dtype=np.int64)
            for offset in range(low, low + m):
                j = k + offset
                w = n + (j // self.groups)
                if w < 0 or formats[w] != formats[n]:
                    continue
                total += sums[w][pol][j % self.groups]
            indices.append(int(np.argmin(total)))
        thetas = []
        steps = []
        prefix = 0
        before = self.index_last[pol]
        for index in indices:
            step = ((index - before + 16) % 32) - 16
            steps.append(step)
            prefix = (prefix + step) % 128
            thetas.append((self.carry[pol] + 512 * prefix) % 65536)
            before = index
        self.index_last[pol] = indices[-1]
        self.carry[pol] = thetas[-1]
        return thetas, steps

    def refine_sums(self, word, thetas):
        """Products of one word with the conjugates of its decisions at its own first-pass phases,
        summed per group, shape (groups, 2)."""
        first, _ = self.derotate(word, thetas, True)
        a_i = level_64qam(first[:, 0])
        a_q = level_64qam(first[:, 1])
        z_i = word[:, 0].astype(np.int64)
        z_q = word[:, 1].astype(np.int64)
        p_i = z_i * a_i + z_q * a_q
        p_q = z_q * a_i - z_i * a_q
        return np.stack([p_i.reshape(self.groups, 8).sum(axis=1), p_q.reshape(self.groups, 8).sum(axis=1)], axis=-1)

    def refine(self, pol, sums, thetas, formats, n, m1):
        """Refined phases of output word n from the refinement sums of words n-1, n and n+1."""
        m = min(m1 + 1, self.lanes // 8)
        low = -((m - 1) >> 1)
        phases = []
        for k in range(self.groups):
            total = np.zeros(2, dtype=np.int64)
            for offset in range(low, low + m):
                j = k + offset
                w = n + (j // self.groups)
                if w < 0 or formats[w] != formats[n]:
                    continue
                total += sums[w][pol][j % self.groups]
            assert all(abs(v) < 1 << 21 for v in total)
            angle = cordic_angle(total[0], total[1])
            offset = (angle - thetas[k]) % 65536 & 0x3FFF
            if offset >= 0x2000:
                offset -= 0x4000
            phases.append((thetas[k] + offset) % 65536)
        return phases

    def slips(self, steps, first_word, thresh):
        count = 0
        for k, step in enumerate(steps):
            if first_word and k == 0:
                continue
            if 512 * abs(step) >= thresh:
                count += 1
        return count

    def derotate(self, word, thetas, enable):
        out = np.zeros_like(word)
        angles = []
        for k, theta in enumerate(thetas):
            applied = theta if enable else 0
            a = ((applied + 32) % 65536) >> 6
            q, f = a >> 8, a & 255
            angles.append((q, FINE_COS[f], FINE_SIN[f]))
            for s in range(8 * k, 8 * k + 8):
                z_i, z_q = int(word[s, 0]), int(word[s, 1])
                v_i = int(round_sat(z_i * FINE_COS[f] + z_q * FINE_SIN[f], 11, 12))
                v_q = int(round_sat(z_q * FINE_COS[f] - z_i * FINE_SIN[f], 11, 12))
                out[s] = quarter_turn(v_i, v_q, q, -1)
        return out, angles

    def dd_error(self, word, angles, fmt, rot):
        errors = np.zeros((self.upd, 2), dtype=np.int64)
        for u in range(self.upd):
            q, cos_f, sin_f = angles[u // 8]
            y_i, y_q = int(word[u, 0]), int(word[u, 1])
            e_i = int(decide(y_i, fmt)) - y_i
            e_q = int(decide(y_q, fmt)) - y_q
            r_i, r_q = quarter_turn(e_i, e_q, q, +1)
            w_i = int(round_sat(r_i * cos_f - r_q * sin_f, 11, 13))
            w_q = int(round_sat(r_q * cos_f + r_i * sin_f, 11, 13))
            c, s_ = int(rot[u, 0]), int(rot[u, 1])
            errors[u, 0] = round_sat(w_i * c - w_q * s_, self.rot_shift, 12)
            errors[u, 1] = round_sat(w_q * c + w_i * s_, self.rot_shift, 12)
        return errors


def run_words(lanes, upd, words, rots, formats, windows, tokens, in_clocks, enable_at,
              rot_shift=11, thresh_at=lambda clock: 0x1C00):
    """Output words of a run, one dict per output word.

    words[n] has shape (2, symbols, 2) and rots[n] shape (upd, 2). formats[n] and windows[n]
    are the FORMAT and CPR_WIN.M1 in effect for word n, and enable_at(clock) and thresh_at(clock)
    give CTRL_EFF.CPR_EN and CPR_SLIP.THRESH in a clock. Output word n leaves with input word n+2,
    and "visible" holds the carried phases readable in its clock.
    """
    cpr = Cpr(lanes, upd, rot_shift)
    sums = [[cpr.group_sums(words[w][pol], formats[w]) for pol in range(2)] for w in range(len(words))]

    # first pass of every word that has a next word
    first, refine_sums, carries = [], [], []
    for n in range(len(words) - 1):
        thresh = thresh_at(in_clocks[n + 1] + SLIP_AT)
        result = {"thetas": [], "slips": []}
        for pol in range(2):
            thetas, steps = cpr.estimate(pol, sums, formats, n, windows[n])
            result["thetas"].append(thetas)
            result["slips"].append(cpr.slips(steps, n == 0, thresh))
        first.append(result)
        refine_sums.append([cpr.refine_sums(words[n][pol], result["thetas"][pol]) for pol in range(2)])
        carries.append((in_clocks[n + 1] + CARRY_SHOWN, list(cpr.carry)))

    outputs = []
    for n in range(len(words) - 2):
        out_clock = in_clocks[n + 2] + LATENCY
        enable = enable_at(out_clock - ENABLE_LEAD)
        result = {"clock": out_clock, "token": tokens[n], "words": [], "errors": [], "slips": [],
                  "first": [], "applied": []}
        for pol in range(2):
            thetas = first[n]["thetas"][pol]
            phases = cpr.refine(pol, refine_sums, thetas, formats, n, windows[n])
            applied = phases if formats[n] == 2 else thetas
            out, angles = cpr.derotate(words[n][pol], applied, enable)
            result["words"].append(out)
            result["errors"].append(cpr.dd_error(out, angles, formats[n], rots[n]))
            result["slips"].append(first[n]["slips"][pol])
            result["first"].append(thetas)
            result["applied"].append(applied)
        result["visible"] = [c for shown, c in carries if shown <= out_clock][-1]
        outputs.append(result)
    return outputs
