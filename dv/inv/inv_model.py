import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "py"))
import coefs  # noqa: E402
import float_chain  # noqa: E402
import waveform as wf  # noqa: E402

# rounding noise per complex sample in squared LSB: bulk filter at L = 16, one FIR output
BULK_ROUNDING = 0.41
FIR_ROUNDING = 2.0 / 12.0

# allowance on the double-precision error, and on the rounding noise
FLOAT_MARGIN = 1.25
ROUNDING_MARGIN = 2.0


class Config:
    def __init__(self, lanes, bulk_disp, trim, edge, sections):
        self.lanes = lanes
        self.bulk_disp = bulk_disp
        self.trim = trim
        self.edge = edge
        self.sections = sections

    @classmethod
    def from_dict(cls, d):
        return cls(d["lanes"], d["bulk_disp"], d["trim"], d["edge"], d["sections"])

    def to_dict(self):
        return {"lanes": self.lanes, "bulk_disp": self.bulk_disp, "trim": self.trim,
                "edge": self.edge, "sections": self.sections}

    def active(self):
        return [s for s in self.sections if not s["bypass"]]

    def total_disp(self):
        return self.bulk_disp + sum(s["disp"] for s in self.active())

    def delay(self):
        return self.lanes + self.trim


def ideal(samples, disp):
    """Linear filter of the whole record by the compensating response of disp ps/nm."""
    count = samples.shape[1]
    size = 1 << int(np.ceil(np.log2(count + 8192)))
    freq = np.fft.fftfreq(size)
    padded = np.zeros((2, size), dtype=complex)
    padded[:, :count] = samples
    out = np.fft.ifft(np.fft.fft(padded, axis=1) * coefs.dispersion_target(disp, freq), axis=1)
    return out[:, :count]


def section_fir(samples, codes):
    half = np.array([complex(re, im) for re, im in codes]) / coefs.COEF_ONE
    taps = np.concatenate([half[:0:-1], half])
    return np.array([np.convolve(p, taps, mode="same") for p in samples])


def float_chain_output(samples, config):
    """Bulk overlap-save and section FIRs in double precision, 10-bit section taps as programmed."""
    out = float_chain.bulk_cd(samples, config.bulk_disp, config.lanes, config.trim, config.edge)
    for entry in config.active():
        out = section_fir(out, entry["codes"])
    return out


def reference(samples, config, count):
    """Ideal output at chain sample indices 0 .. count-1, zero where it has no input."""
    filtered = ideal(samples, config.total_disp())
    out = np.zeros((2, count), dtype=complex)
    shift = config.delay()
    take = min(count - shift, filtered.shape[1])
    out[:, shift:shift + take] = filtered[:, :take]
    return out


def window(config, first_word, last_word, ing_words):
    """Sample range compared: away from the settings change and from the end of the ingress record."""
    lanes = config.lanes
    spread = int(np.ceil(wf.turns_per_psnm() * abs(config.total_disp()))) + 13 * len(config.active()) + 4 * lanes
    first = first_word * lanes + spread
    last = min(last_word * lanes, (ing_words * lanes) + config.delay() - spread)
    return first, last


def error_ratio(out, ref, first, last):
    signal = np.sum(np.abs(ref[:, first:last]) ** 2)
    error = np.sum(np.abs(out[:, first:last] - ref[:, first:last]) ** 2)
    return error / signal, signal / (2 * (last - first))


def snr_db(ratio):
    return -10 * np.log10(ratio)


def rounding_noise(config):
    return BULK_ROUNDING + FIR_ROUNDING * len(config.active())


def bound(samples, config):
    """Lowest SNR the design may reach against the ideal filter, from the double-precision chain."""
    count = samples.shape[1]
    out = float_chain_output(samples, config)
    ref = reference(samples, config, count)
    words = count // config.lanes
    first, last = window(config, 16, words, words)
    ratio, power = error_ratio(out, ref, first, last)
    allowed = FLOAT_MARGIN * ratio + ROUNDING_MARGIN * rounding_noise(config) / power
    return {"float_snr_db": float(snr_db(ratio)), "min_snr_db": float(snr_db(allowed)),
            "power": float(power), "rounding": rounding_noise(config)}
