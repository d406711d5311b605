"""Bulk CD and timing reference: generator bank, bank multiply coefficients and float responses."""

import math

import numpy as np

WAVELENGTH = 1550e-9
LIGHT_SPEED = 299792458.0
SAMPLE_RATE = 122.88e9
DISP_CONST = 1015068
TABLE_SCALE = 1024


def turns_per_psnm():
    return WAVELENGTH ** 2 * SAMPLE_RATE ** 2 * 1e-3 / (2 * LIGHT_SPEED)


def groups(lanes):
    return 4 if lanes <= 64 else lanes // 16


def steps(lanes):
    return 2 * lanes // groups(lanes) + 1


def frac_bits(lanes):
    return 24 + 2 * int(math.log2(4 * lanes))


def sincos(index):
    """Cosine and sine of index / 1024 turn, straight from the library functions."""
    angle = 2 * math.pi * (index % 1024) / 1024
    return (math.floor(TABLE_SCALE * math.cos(angle) + 0.5),
            math.floor(TABLE_SCALE * math.sin(angle) + 0.5))


def bank(disp, lanes):
    """Closed form of the generator: a*k^2 rounded to 2^-10 turn, for k = 0 to 2*lanes."""
    fr = frac_bits(lanes)
    modulus = 1 << fr
    a = (disp * DISP_CONST) % modulus
    offset = 1 << (fr - 11)
    values = []
    for k in range(2 * lanes + 1):
        phase = (a * k * k + offset) % modulus
        values.append(sincos(phase >> (fr - 10)))
    return values


def check_bank_float(disp, lanes, values):
    """Largest distance of a bank from 1024*exp(+j*2*pi*A*D*(k/N)^2)."""
    n = 4 * lanes
    k = np.arange(2 * lanes + 1)
    ideal = TABLE_SCALE * np.exp(2j * np.pi * turns_per_psnm() * disp * (k / n) ** 2)
    got = np.array([c + 1j * s for c, s in values])
    return float(np.max(np.abs(got - ideal)))


def round_sat(value, shift, width):
    if shift > 0:
        value += 1 << (shift - 1)
    value >>= shift
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, value))


def coefficient(k, lanes, bank_values, trim, edge, all_pass):
    """Bank multiply coefficient of bin k (-2L <= k < 2L) as 12-bit (re, im)."""
    n = 4 * lanes
    if all_pass:
        br, bi = TABLE_SCALE, 0
        trim = 0
        edge = 2 * lanes
    else:
        br, bi = bank_values[abs(k)]
    er, ei = sincos((-trim * k * (1024 // n)) % 1024)
    re = round_sat(br * er - bi * ei, 10, 12)
    im = round_sat(br * ei + bi * er, 10, 12)
    quarter = k % 4
    if quarter == 1:
        re, im = im, -re
    elif quarter == 2:
        re, im = -re, -im
    elif quarter == 3:
        re, im = -im, re
    if abs(k) > edge:
        re, im = 0, 0
    return re, im


def ideal_response(disp, lanes, trim, edge):
    """Float impulse response (N taps) of the bank multiply for an exact bank."""
    n = 4 * lanes
    k = np.fft.fftfreq(n, 1.0 / n).astype(int)
    spectrum = np.exp(2j * np.pi * turns_per_psnm() * disp * (k / n) ** 2)
    spectrum *= np.exp(-2j * np.pi * k * (lanes + trim) / n)
    spectrum[np.abs(k) > edge] = 0
    return np.fft.ifft(spectrum)


def band_noise(length, sigma, band, offset, rng):
    """Complex Gaussian noise limited to |f| <= band (cycles per sample), moved by offset."""
    spectrum = rng.normal(size=length) + 1j * rng.normal(size=length)
    freq = np.fft.fftfreq(length)
    taper = np.clip((band - np.abs(freq)) / 0.02, 0.0, 1.0)
    signal = np.fft.ifft(spectrum * taper)
    signal *= sigma / np.sqrt(np.mean(np.abs(signal) ** 2) / 2)
    return signal * np.exp(2j * np.pi * offset * np.arange(length))


def quantize(signal, width):
    limit = (1 << (width - 1)) - 1
    re = np.clip(np.floor(signal.real + 0.5), -limit, limit)
    im = np.clip(np.floor(signal.imag + 0.5), -limit, limit)
    return re + 1j * im


def linear_response(signal, disp, lanes, trim, all_pass, size):
    """Linear convolution of signal with the ideal compensator, by one long zero-padded FFT."""
    freq = np.fft.fftfreq(size)
    if all_pass:
        response = np.exp(-2j * np.pi * freq * lanes)
    else:
        response = np.exp(2j * np.pi * turns_per_psnm() * disp * freq ** 2)
        response *= np.exp(-2j * np.pi * freq * (lanes + trim))
    padded = np.zeros(size, dtype=complex)
    padded[:len(signal)] = signal
    return np.fft.ifft(np.fft.fft(padded) * response)[:len(signal)]


def overlap_save_float(signal, lanes, coefficients):
    """Overlap-save in double precision with the 12-bit coefficients, words 0 onwards."""
    n = 4 * lanes
    history = np.concatenate([np.zeros(2 * lanes, dtype=complex), signal])
    out = np.zeros(len(signal), dtype=complex)
    for start in range(0, len(signal), 2 * lanes):
        block = history[start:start + n]
        if len(block) < n:
            break
        spectrum = np.fft.fft(block) * coefficients
        out[start:start + 2 * lanes] = np.fft.ifft(spectrum)[2 * lanes:]
    return out


def coefficient_vector(lanes, bank_values, trim, edge, all_pass):
    n = 4 * lanes
    vector = np.zeros(n, dtype=complex)
    for index in range(n):
        k = index if index < 2 * lanes else index - n
        re, im = coefficient(k, lanes, bank_values, trim, edge, all_pass)
        vector[index] = (re + 1j * im) / TABLE_SCALE
    return vector


def rounding_bound(lanes):
    """Rounding noise power per complex output sample (LSB^2), twice the estimate."""
    n = 4 * lanes
    stages = int(math.log2(n))
    output = 2 / 12
    forward = n / 3072
    multiply = n / 12288
    inverse = sum(2 ** (t + 1) for t in range(1, stages, 2)) * 2 / 12 / 1024
    return 2 * (output + forward + multiply + inverse)


def dispersed_pulse(disp, span, steps, rolloff=0.1):
    """Root-raised-cosine pulse at two samples per symbol after a fibre of dispersion disp.

    Returns samples at t = i / steps - span for i = 0 .. 2 * span * steps, t in samples, with the
    undispersed peak scaled to one.
    """
    size = 1 << 16
    rate = steps
    freq = np.fft.fftfreq(size, 1.0 / rate)
    symbol_rate = 0.5
    low = (1 - rolloff) * symbol_rate / 2
    high = (1 + rolloff) * symbol_rate / 2
    magnitude = np.where(np.abs(freq) <= low, 1.0, 0.0)
    taper = (np.abs(freq) > low) & (np.abs(freq) < high)
    magnitude[taper] = np.sqrt(0.5 * (1 + np.cos(np.pi * (np.abs(freq[taper]) - low) / (high - low))))
    fibre = np.exp(-2j * np.pi * turns_per_psnm() * disp * freq ** 2)
    pulse = np.fft.fftshift(np.fft.ifft(magnitude * fibre))
    peak = np.max(np.abs(np.fft.fftshift(np.fft.ifft(magnitude))))
    centre = size // 2
    return pulse[centre - span * steps:centre + span * steps + 1] / peak
