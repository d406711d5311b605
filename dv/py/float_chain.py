import numpy as np

import coefs
import waveform as wf

SAMPLE_BITS = 10
SYMBOL_BITS = 12
LLR_BITS = 5
ADC_RMS = 32.0
CPR_PHASES = 32
CPR_GROUP = 8
TURN_BLOCK = 64
ERROR_LIMIT = 8.0


def quantize(x, bits, ref_bits=None):
    """Round half up onto a grid of 2^(ref_bits - bits) and saturate symmetrically.

    Values are in units of the LSB of a ref_bits word, so a narrower word keeps the
    full scale and loses resolution.
    """
    ref_bits = bits if ref_bits is None else ref_bits
    step = 2.0 ** (ref_bits - bits)
    limit = 2 ** (bits - 1) - 1

    def one(v):
        return step * np.clip(np.floor(v / step + 0.5), -limit, limit)

    if np.iscomplexobj(x):
        return one(x.real) + 1j * one(x.imag)
    return one(x)


class Settings:
    """Settings of one run of the double-precision chain."""

    def __init__(self, fmt="qpsk", lanes=256, bulk_disp=0.0, trim=0, edge=None, plan=None,
                 taylor=0, smooth=None, mimo_taps=15, mimo_mu=1e-2, cpr_groups=8,
                 foe=True, cpr=True, llr_scale=256, widths=None, adc_rms=ADC_RMS, mimo_fixed=None):
        self.fmt = fmt
        self.lanes = lanes
        self.bulk_disp = bulk_disp
        self.trim = trim
        self.edge = coefs.band_edge(lanes) if edge is None else edge
        self.plan = plan
        self.taylor = taylor
        self.smooth = smooth
        self.mimo_taps = mimo_taps
        self.mimo_mu = mimo_mu
        self.cpr_groups = min(cpr_groups, lanes // CPR_GROUP)
        self.foe = foe
        self.cpr = cpr
        self.llr_scale = llr_scale
        self.widths = {} if widths is None else dict(widths)
        self.adc_rms = adc_rms
        self.mimo_fixed = mimo_fixed


def boundary(x, settings, name, ref_bits):
    bits = settings.widths.get(name)
    return x if bits is None else quantize(x, bits, ref_bits)


def bulk_cd(samples, disp, lanes, trim=0, edge=None):
    """Overlap-save of N = 4*lanes points with 2*lanes new samples per block."""
    size = 4 * lanes
    new = 2 * lanes
    k = np.fft.fftfreq(size, 1 / size)
    coef = coefs.dispersion_target(disp, k / size) * np.exp(-2j * np.pi * k * (lanes + trim) / size)
    if edge is not None:
        coef[np.abs(k) > edge] = 0
    count = samples.shape[1]
    blocks = -(-count // new)
    padded = np.zeros((2, new * (blocks + 1)), dtype=complex)
    padded[:, new:new + count] = samples
    out = np.empty((2, new * blocks), dtype=complex)
    for b in range(blocks):
        block = padded[:, b * new:b * new + size]
        out[:, b * new:(b + 1) * new] = np.fft.ifft(np.fft.fft(block, axis=1) * coef, axis=1)[:, new:]
    return out[:, :count]


def rotation(phi, taylor):
    if taylor == 1:
        return 1 - 1j * phi
    if taylor == 2:
        return 1 - 1j * phi - phi ** 2 / 2
    return np.exp(-1j * phi)


def dbp_section(samples, gamma, half_taps, taylor=0, smooth=None):
    """Nonlinear step at mid-step then the symmetric dispersion FIR of one section."""
    power = np.sum(np.abs(samples) ** 2, axis=0)
    if smooth is not None:
        c0, c1, c2 = smooth
        kernel = np.array([c2, c1, c0, c1, c2]) / 512.0
        power = np.convolve(power, kernel, mode="same")
    phi = gamma * power / 2.0 ** 33
    samples = samples * rotation(phi, taylor)
    taps = np.concatenate([half_taps[:0:-1], half_taps])
    return np.array([np.convolve(p, taps, mode="same") for p in samples])


def mimo_windows(samples, taps):
    """Windows of the symbols at even samples, tap j on sample 2k + centre - j."""
    half = taps // 2
    padded = np.pad(samples, ((0, 0), (half, half + 1)))
    count = samples.shape[1] // 2
    index = 2 * np.arange(count)[:, None] + half + half - np.arange(taps)[None, :]
    return padded[:, index]


def radius_error(z, fmt):
    levels, _ = wf.axis_table(wf.FORMATS[fmt]["bits_per_axis"])
    points = (levels[:, None] + 1j * levels[None, :]).ravel() / np.sqrt(wf.mean_energy(fmt))
    radii = np.unique(np.round(np.abs(points), 9))
    nearest = radii[np.argmin(np.abs(np.abs(z)[:, None] - radii[None, :]), axis=1)]
    return z * (nearest ** 2 - np.abs(z) ** 2)


def cma_radius(fmt):
    levels, _ = wf.axis_table(wf.FORMATS[fmt]["bits_per_axis"])
    points = (levels[:, None] + 1j * levels[None, :]).ravel() / np.sqrt(wf.mean_energy(fmt))
    return np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)


def matched_taps(taps, grid=4096):
    """RRC matched filter cut to the tap count at 2 samples per symbol, unit DC gain."""
    pulse = np.fft.fftshift(np.fft.ifft(wf.rrc_response(grid, wf.SAMPLE_RATE))).real
    centre = grid // 2
    h = pulse[centre - taps // 2:centre + taps // 2 + 1]
    return h / np.sum(h)


class Mimo:
    """2x2 T/2-spaced butterfly, CMA then radius-directed updates in blocks of symbols."""

    def __init__(self, taps, mu, fmt, block=16):
        self.taps = taps
        self.mu = mu
        self.fmt = fmt
        self.block = block
        self.h = np.zeros((2, 2, taps), dtype=complex)
        self.h[0, 0] = self.h[1, 1] = matched_taps(taps)
        self.restarts = 0

    def filter(self, windows):
        return np.einsum("pjt,jkt->pk", self.h, windows)

    def adapt(self, windows, mode, phase=None):
        count = windows.shape[1]
        radius = cma_radius(self.fmt)
        for start in range(0, count - self.block + 1, self.block):
            w = windows[:, start:start + self.block]
            z = np.einsum("pjt,jkt->pk", self.h, w)
            if mode == "cma":
                e = z * (radius - np.abs(z) ** 2)
            elif mode == "rde":
                e = np.array([radius_error(zp, self.fmt) for zp in z])
            else:
                # decision error turned back by the exact conjugate of the applied rotation
                turn = np.exp(-1j * phase[:, start:start + self.block])
                e = (decide(z * turn, self.fmt) - z * turn) / turn
            # errors saturate as the update engine's do, which keeps a peaky input from diverging
            size = np.abs(e)
            e = np.where(size > ERROR_LIMIT, e * ERROR_LIMIT / np.maximum(size, 1e-30), e)
            self.h += self.mu * np.einsum("pk,jkt->pjt", e, np.conj(w)) / self.block

    def singular(self, fraction=4096 / 65536):
        m = self.h.sum(axis=2)
        det = abs(np.linalg.det(m)) ** 2
        rows = np.prod(np.sum(np.abs(m) ** 2, axis=1))
        return det < fraction * rows

    def restart(self):
        self.h[1, 0] = -np.conj(self.h[0, 1, ::-1])
        self.h[1, 1] = np.conj(self.h[0, 0, ::-1])
        self.restarts += 1

    def run(self, samples):
        windows = mimo_windows(samples, self.taps)
        mu = self.mu
        # short records are run several times so the blind stage gets enough updates
        passes = max(1, -(-16384 // windows.shape[1]))
        for _ in range(passes):
            self.adapt(windows, "cma")
        if self.singular():
            self.restart()
            for _ in range(passes):
                self.adapt(windows, "cma")
        mode = "cma" if self.fmt == "qpsk" else "rde"
        for fraction in (1.0, 0.1, 0.01):
            self.mu = mu * fraction
            self.adapt(windows, mode)
        self.mu = mu
        return self.filter(windows)


def unit_power(z):
    # the radius register is set for unit output power, which keeps the slicer grid at low SNR
    return z / np.sqrt(np.mean(np.abs(z) ** 2))


def foe(symbols, padding=4):
    """Fourth-power spectral peak over the record, returns derotated symbols and rad per symbol."""
    count = symbols.shape[1]
    size = padding * count
    spectrum = np.sum(np.abs(np.fft.fft(symbols ** 4, size, axis=1)) ** 2, axis=0)
    peak = int(np.argmax(spectrum))
    # parabolic interpolation of the peak bin
    left, centre, right = spectrum[peak - 1], spectrum[peak], spectrum[(peak + 1) % size]
    offset = 0.5 * (left - right) / (left - 2 * centre + right)
    frequency = ((peak + offset + size / 2) % size - size / 2) / size
    estimate = 2 * np.pi * frequency / 4
    return symbols * np.exp(-1j * estimate * np.arange(count)), estimate


def constellation(fmt):
    levels, _ = wf.axis_table(wf.FORMATS[fmt]["bits_per_axis"])
    return levels / np.sqrt(wf.mean_energy(fmt))


def slice_axis(x, fmt):
    levels = constellation(fmt)
    step = levels[1] - levels[0]
    index = np.clip(np.floor((x - levels[0]) / step + 0.5), 0, len(levels) - 1).astype(int)
    return levels[index]


def decide(z, fmt):
    return slice_axis(z.real, fmt) + 1j * slice_axis(z.imag, fmt)


def cpr(symbols, fmt, groups=8):
    """Blind phase search per group of 8 symbols over a window of groups, then unwrap."""
    test = (np.arange(CPR_PHASES) - CPR_PHASES // 2) / (4 * CPR_PHASES) * 2 * np.pi
    out = np.empty_like(symbols)
    phases = []
    for p, z in enumerate(symbols):
        count = len(z) // CPR_GROUP * CPR_GROUP
        rotated = z[None, :count] * np.exp(-1j * test)[:, None]
        distance = np.abs(rotated - decide(rotated, fmt)) ** 2
        group_sum = distance.reshape(CPR_PHASES, -1, CPR_GROUP).sum(axis=2)
        first = -((groups - 1) // 2)
        window = np.zeros_like(group_sum)
        for offset in range(first, first + groups):
            window += np.roll(group_sum, -offset, axis=1)
        best = np.argmin(window, axis=0)
        step = (np.diff(best, prepend=CPR_PHASES // 2) + CPR_PHASES // 2) % CPR_PHASES - CPR_PHASES // 2
        theta = test[CPR_PHASES // 2] + np.cumsum(step) * 2 * np.pi / (4 * CPR_PHASES)
        if fmt == "64qam":
            theta = refine(z[:count], theta, fmt, groups, first)
        per_symbol = np.concatenate([np.repeat(theta, CPR_GROUP), np.full(len(z) - count, theta[-1])])
        out[p] = z * np.exp(-1j * per_symbol)
        phases.append(per_symbol)
    return out, np.array(phases)


def refine(z, theta, fmt, groups, first):
    """Decision-aided refinement: angle of the window sum of z*conj(a) at the first phase."""
    per_symbol = np.repeat(theta, CPR_GROUP)
    decided = decide(z * np.exp(-1j * per_symbol), fmt)
    product = (z * np.conj(decided)).reshape(-1, CPR_GROUP).sum(axis=1)
    window = np.zeros_like(product)
    for offset in range(first, first + groups):
        window += np.roll(product, -offset)
    correction = np.angle(window * np.exp(-1j * theta))
    return theta + np.clip(correction, -np.pi / 4, np.pi / 4)


def axis_metric(x, bits_per_axis, g):
    """Max-log metrics of one axis in units of the grid step, per the demapper page."""
    t = np.abs(x)
    sign = np.where(x >= 0, 1.0, -1.0)
    if bits_per_axis == 1:
        return [x]
    if bits_per_axis == 2:
        return [sign * np.where(t <= 2 * g, t, 2 * t - 2 * g), t - 2 * g]
    b0 = sign * np.select([t <= 2 * g, t <= 4 * g, t <= 6 * g], [t, 2 * t - 2 * g, 3 * t - 6 * g], 4 * t - 12 * g)
    b1 = np.select([t <= 2 * g, t <= 6 * g], [2 * t - 6 * g, t - 4 * g], 2 * t - 10 * g)
    b2 = np.where(t <= 4 * g, 2 * g - t, t - 6 * g)
    return [b0, b1, b2]


def demap(z_hw, fmt, scale=256):
    """LLRs (..., bits) of symbols in MIMO output units, 5-bit scale before rounding."""
    info = wf.FORMATS[fmt]
    g = info["grid"]
    metrics = axis_metric(z_hw.real, info["bits_per_axis"], g) + axis_metric(z_hw.imag, info["bits_per_axis"], g)
    return np.stack(metrics, axis=-1) * scale / (64.0 * g)


def align(received, sent):
    """Polarization order and delay that best map received symbols onto sent ones."""
    count = min(received.shape[1], sent.shape[1])
    best = None
    for order in ((0, 1), (1, 0)):
        total = 0
        lags = []
        for p, q in enumerate(order):
            corr = np.fft.ifft(np.fft.fft(received[p, :count]) * np.conj(np.fft.fft(sent[q, :count])))
            lag = int(np.argmax(np.abs(corr)))
            total += np.abs(corr[lag])
            lags.append(lag)
        if best is None or total > best[0]:
            best = (total, order, lags)
    return best[1], best[2]


def block_turns(z, s, block):
    """Quarter turn of every block of symbols, so a cycle slip costs one block at most."""
    count = -(-len(z) // block) * block
    zb = np.pad(z, (0, count - len(z))).reshape(-1, block)
    sb = np.pad(s, (0, count - len(s))).reshape(-1, block)
    return np.round(np.angle(np.sum(zb * np.conj(sb), axis=1)) / (np.pi / 2)).astype(int) % 4


def effective_snr(z, s):
    gain = np.vdot(s, z) / np.vdot(s, s)
    error = z - gain * s
    return wf.db(abs(gain) ** 2 * np.mean(np.abs(s) ** 2) / np.mean(np.abs(error) ** 2))


def carrier(z, grid, settings):
    """FOE and CPR with their boundaries, returns symbols and the total phase taken off."""
    phase = np.zeros(z.shape)
    estimate = 0.0
    if settings.foe:
        z, estimate = foe(z)
        phase = phase + estimate * np.arange(z.shape[1])
        z = boundary(z * grid, settings, "foe", SYMBOL_BITS) / grid
    if settings.cpr:
        z, theta = cpr(z, settings.fmt, settings.cpr_groups)
        phase = phase + theta
        z = boundary(z * grid, settings, "cpr", SYMBOL_BITS) / grid
    return z, phase, estimate


class Result:
    def __init__(self):
        self.snr_db = None
        self.snr_pol = []
        self.ber = None
        self.llr = None
        self.bits = None
        self.symbols = None
        self.restarts = 0
        self.freq_estimate = 0.0
        self.slips = 0
        self.taps = None


def run(field, sent_bits, settings, lsb_per_unit=None, periodic=False, guard=256):
    """Run the chain on a 2-sps record and measure it against the sent bits."""
    fmt = settings.fmt
    count = field.shape[1]
    if lsb_per_unit is None:
        lsb_per_unit = 4 * settings.adc_rms * np.sqrt(2) / np.sqrt(np.mean(np.abs(field) ** 2))
    x = field * lsb_per_unit
    pre = post = 0
    if periodic:
        pre = post = min(count, 8 * settings.lanes + 512)
        x = np.concatenate([x[:, count - pre:], x, x[:, :post]], axis=1)

    # ingress
    if "adc" in settings.widths:
        x = 4 * quantize(x / 4, settings.widths["adc"])
    x = boundary(x, settings, "ingress", SAMPLE_BITS)

    # bulk cd, delay of lanes + trim taken back
    delay = settings.lanes + settings.trim
    x = bulk_cd(np.pad(x, ((0, 0), (0, delay))), settings.bulk_disp, settings.lanes, settings.trim, settings.edge)
    x = boundary(x[:, delay:], settings, "bulk", SAMPLE_BITS)

    # sections
    plan = settings.plan
    if plan is not None:
        for s in range(plan.sections):
            x = dbp_section(x, plan.gamma_real[s], plan.half_taps[s], settings.taylor, settings.smooth)
            x = boundary(x, settings, "section", SAMPLE_BITS)
    x = x[:, pre:pre + count]

    # equalizer in unit power, out in MIMO output units
    unit = x / np.sqrt(np.mean(np.abs(x) ** 2))
    mimo = Mimo(settings.mimo_taps, settings.mimo_mu, fmt)
    windows = mimo_windows(unit, settings.mimo_taps)
    if settings.mimo_fixed is not None:
        mimo.h = np.array(settings.mimo_fixed)
        z = unit_power(mimo.filter(windows))
    else:
        z = unit_power(mimo.run(unit))
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    z = boundary(z * grid, settings, "mimo", SYMBOL_BITS) / grid

    result = Result()
    result.restarts = mimo.restarts
    z, phase, result.freq_estimate = carrier(z, grid, settings)

    # decision-directed passes with the carrier phase of the first pass
    if settings.mimo_fixed is None and (settings.foe or settings.cpr):
        for fraction in (0.1, 0.01):
            mimo.mu = settings.mimo_mu * fraction
            mimo.adapt(windows, "dd", phase)
        z = boundary(unit_power(mimo.filter(windows)) * grid, settings, "mimo", SYMBOL_BITS) / grid
        z, phase, result.freq_estimate = carrier(z, grid, settings)
    result.taps = mimo.h.copy()
    return measure(z * grid, sent_bits, fmt, settings.llr_scale, settings.widths.get("llr"), guard, result)


def measure(symbols_hw, sent_bits, fmt, llr_scale=256, llr_bits=None, guard=256, result=None):
    """Effective SNR, BER and LLRs of CPR output symbols (MIMO output units) against the sent bits.

    The fixed-point model's CPR output can be passed here as it is.
    """
    result = Result() if result is None else result
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    z = np.asarray(symbols_hw) / grid

    # resolve order, delay and quarter turn against the sent symbols
    sent = wf.map_bits(sent_bits, fmt)
    order, lags = align(z, sent)
    keep = slice(guard, z.shape[1] - guard)
    aligned, bits = [], []
    for p, q in enumerate(order):
        zp = np.roll(z[p], -lags[p])
        turn = block_turns(zp, sent[q], TURN_BLOCK)
        result.slips += int(np.count_nonzero(np.diff(turn)))
        zp = zp * (1j) ** (-np.repeat(turn, TURN_BLOCK)[:len(zp)])
        aligned.append(zp[keep])
        bits.append(sent_bits[q, keep])
        result.snr_pol.append(effective_snr(zp[keep], sent[q, keep]))
    aligned = np.array(aligned)
    bits = np.array(bits)
    result.snr_db = effective_snr(aligned.ravel(), sent[list(order)][:, keep].ravel())

    llr = demap(aligned * grid, fmt, llr_scale)
    if llr_bits is not None:
        llr = quantize(llr, llr_bits)
    result.llr = llr
    result.bits = bits
    result.symbols = aligned
    result.ber = float(np.mean((llr < 0) != (bits == 1)))
    return result


def gmi(llr, bits):
    """Generalized mutual information per bit, LLR scale chosen for the best value."""
    signed = np.where(bits == 1, -1.0, 1.0) * llr

    def info(scale):
        return 1 - np.mean(np.logaddexp(0, -scale * signed)) / np.log(2)

    scales = np.geomspace(0.05, 20, 60)
    values = [info(s) for s in scales]
    best = int(np.argmax(values))
    fine = np.geomspace(scales[max(best - 1, 0)], scales[min(best + 1, len(scales) - 1)], 40)
    return max(info(s) for s in fine)
