import ctypes
import os
import subprocess

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
BUILD = os.path.join(ROOT, "build", "acc")
SOURCE = os.path.join(HERE, "double_chain.c")
LIBRARY = os.path.join(BUILD, "libdouble.so")

TAPS = 15
TRACK_GAIN_MAX = 96
CENTRE = 7
ADC_HIGH = 127
ADC_LOW = -128

# ingress
D_DC = 13

# bulk cd
A_Q = 1015068

# sections
SEC_TAPS = 13

# the equalizer input word k is taken with chain input word 2 * (k // 2) + FRONT_WORDS
FRONT_WORDS = 14


def build_library():
    if os.path.exists(LIBRARY) and os.path.getmtime(LIBRARY) >= os.path.getmtime(SOURCE):
        return
    os.makedirs(BUILD, exist_ok=True)
    temporary = "%s.%d" % (LIBRARY, os.getpid())
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", temporary, SOURCE, "-lm"], check=True)
    os.replace(temporary, LIBRARY)


class Ingress:
    """DC removal at the ING_CTRL values, skew and IQ correction at their reset values."""

    def __init__(self, dc_en=1, dc_shift=10, clip_freeze=4):
        self.dc_en = dc_en
        self.dc_shift = dc_shift
        self.clip_freeze = clip_freeze

    def run(self, lanes_in, lanes):
        """Lanes (4, words, LANES) of ADC codes to (2, samples) in quarter ADC LSB."""
        words = lanes_in.shape[1]
        log2_lanes = int(np.log2(lanes))
        sums = lanes_in.sum(axis=2).astype(float)
        clipped = ((lanes_in == ADC_HIGH) | (lanes_in == ADC_LOW)).sum(axis=(0, 2))

        # state used by word n is the one after the updates from words 0 to n - D_DC
        state = np.zeros(4)
        used = np.zeros((words, 4))
        for n in range(words):
            if n >= D_DC:
                m = n - D_DC
                if clipped[m] <= self.clip_freeze:
                    state = state + sums[:, m] * 2.0 ** -(log2_lanes + self.dc_shift) \
                        - state * 2.0 ** -self.dc_shift
            used[n] = state

        d = 4.0 * lanes_in.astype(float)
        if self.dc_en:
            d = d - 4.0 * used.T[:, :, None]
        d = d.reshape(4, -1)
        return np.array([d[0] + 1j * d[1], d[2] + 1j * d[3]])


def bulk_coefficients(lanes, disp, trim=0, edge=None):
    size = 4 * lanes
    k = np.fft.fftfreq(size, 1 / size).astype(int)
    bank = np.exp(2j * np.pi * disp * (A_Q / 2.0 ** 24) * (k / size) ** 2)
    shift = np.exp(-2j * np.pi * trim * k / size)
    delay = (-1j) ** (k % 4)
    coef = bank * shift * delay
    if edge is not None:
        coef[np.abs(k) > edge] = 0
    return coef


def bulk_cd(samples, lanes, disp, trim=0, edge=None):
    """Overlap-save blocks of words 2b - 2 to 2b + 1, output words 2b and 2b + 1."""
    new = 2 * lanes
    coef = bulk_coefficients(lanes, disp, trim, edge)
    blocks = samples.shape[1] // new
    padded = np.concatenate([np.zeros((2, new), dtype=complex), samples[:, :blocks * new]], axis=1)
    index = np.arange(blocks)[:, None] * new + np.arange(2 * new)[None, :]
    spectra = np.fft.fft(padded[:, index], axis=2) * coef
    return np.fft.ifft(spectra, axis=2)[:, :, new:].reshape(2, -1)


def section(samples, gamma, half_taps, taps, taylor2):
    """Manakov phase in Taylor form, then the symmetric dispersion FIR, zero before the first sample."""
    power = np.sum(np.abs(samples) ** 2, axis=0)
    phi = gamma * power / 2.0 ** 33
    rotation = 1 - 1j * phi - (phi ** 2 / 2 if taylor2 else 0.0)
    samples = samples * rotation

    reach = (min(25, max(5, taps | 1)) - 1) // 2
    h = np.zeros(SEC_TAPS, dtype=complex)
    h[:reach + 1] = np.asarray(half_taps)[:reach + 1]
    full = np.concatenate([h[:0:-1], h])
    count = samples.shape[1]
    out = np.array([np.convolve(p, full) for p in samples])
    return out[:, SEC_TAPS - 1:SEC_TAPS - 1 + count]


def front_end(codes, lanes, bulk_disp, sections, taylor2, trim=0, edge=None, ingress=None):
    """ADC words (words, 4, LANES) to the equalizer input stream (2, samples), 10-bit LSB."""
    lanes_in = codes.transpose(1, 0, 2)
    samples = (ingress or Ingress()).run(lanes_in, lanes)
    samples = bulk_cd(samples, lanes, bulk_disp, trim, edge)
    for gamma, half_taps, taps in sections:
        samples = section(samples, gamma, half_taps, taps, taylor2)
    return samples


class DoubleChain:
    """Equalizer, frequency and phase recovery of the chain in double precision."""

    def __init__(self, lanes):
        lib = ctypes.CDLL(LIBRARY)
        lib.dc_new.restype = ctypes.c_void_p
        lib.dc_new.argtypes = [ctypes.c_int]
        lib.dc_free.argtypes = [ctypes.c_void_p]
        lib.dc_set.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.c_double]
        lib.dc_taps.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p]
        lib.dc_slips.restype = ctypes.c_long
        lib.dc_slips.argtypes = [ctypes.c_void_p, ctypes.c_int]
        lib.dc_freq.restype = ctypes.c_double
        lib.dc_freq.argtypes = [ctypes.c_void_p]
        lib.dc_events.restype = ctypes.c_long
        lib.dc_events.argtypes = [ctypes.c_void_p, ctypes.c_int]
        lib.dc_run.restype = ctypes.c_long
        lib.dc_run.argtypes = [ctypes.c_void_p] + [ctypes.c_void_p] * 4 + [ctypes.c_long] + \
            [ctypes.c_void_p] * 2 + [ctypes.c_long]
        self.lib = lib
        self.lanes = lanes
        self.handle = lib.dc_new(lanes)
        if not self.handle:
            raise ValueError("no chain at LANES = %d" % lanes)

    def __del__(self):
        if getattr(self, "handle", None):
            self.lib.dc_free(self.handle)

    def set(self, **fields):
        for name, value in fields.items():
            if self.lib.dc_set(self.handle, name.encode(), float(value)) != 0:
                raise KeyError(name)

    def taps(self, taps):
        """Host image (2, 2, 15) in tap units, 8192 = 1.0."""
        flat = np.asarray(taps, dtype=complex).reshape(4, TAPS)
        real = np.ascontiguousarray(flat.real)
        imag = np.ascontiguousarray(flat.imag)
        self.lib.dc_taps(self.handle, real.ctypes.data, imag.ctypes.data)

    def slips(self):
        return self.lib.dc_slips(self.handle, 0) + self.lib.dc_slips(self.handle, 1)

    def frequency(self):
        """NCO frequency in 2^-24 turn per symbol."""
        return self.lib.dc_freq(self.handle)

    def events(self):
        """Singularity restarts and centering shifts."""
        return sum(self.lib.dc_events(self.handle, which) for which in range(3))

    def run(self, samples):
        """Equalizer input (2, words * LANES) to CPR output symbols (2, symbols)."""
        words = samples.shape[1] // self.lanes
        syms = self.lanes // 2
        parts = [np.ascontiguousarray(v[:words * self.lanes]) for v in
                 (samples[0].real, samples[0].imag, samples[1].real, samples[1].imag)]
        out_re = np.zeros((words, 2, syms))
        out_im = np.zeros((words, 2, syms))
        produced = self.lib.dc_run(self.handle, *[p.ctypes.data for p in parts], words, out_re.ctypes.data,
                                   out_im.ctypes.data, words)
        if produced < 0:
            raise RuntimeError("more output words than input words")
        out = out_re[:produced] + 1j * out_im[:produced]
        return out.transpose(1, 0, 2).reshape(2, -1)


def equalizer_words(chain_words):
    """Equalizer input words that the chain takes from chain_words ADC words."""
    if chain_words <= FRONT_WORDS:
        return 0
    return 2 * ((chain_words - FRONT_WORDS - 1) // 2) + 2
