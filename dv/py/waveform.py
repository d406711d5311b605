import numpy as np

BAUD = 61.44e9
SPS = 2
SAMPLE_RATE = BAUD * SPS
WAVELENGTH = 1550e-9
LIGHT_SPEED = 299792458.0
PLANCK = 6.62607015e-34
ROLLOFF = 0.1

# grid step g of the MIMO output and its levels per axis
FORMATS = {
    "qpsk": {"code": 0, "bits_per_axis": 1, "grid": 512},
    "16qam": {"code": 1, "bits_per_axis": 2, "grid": 256},
    "64qam": {"code": 2, "bits_per_axis": 3, "grid": 128},
}

# gray labels of the positive levels 1, 3, 5, 7 (first bit is the sign)
POSITIVE_LABELS = {
    1: {1: (0,)},
    2: {1: (0, 1), 3: (0, 0)},
    3: {1: (0, 1, 0), 3: (0, 1, 1), 5: (0, 0, 1), 7: (0, 0, 0)},
}


def turns_per_psnm(sample_rate=SAMPLE_RATE):
    """Quadratic phase constant A in turns per ps/nm at normalized frequency 1."""
    return WAVELENGTH ** 2 * sample_rate ** 2 * 1e-3 / (2 * LIGHT_SPEED)


def dispersion_response(disp_psnm, size, sample_rate=SAMPLE_RATE):
    """Bin response of a link of register dispersion D (numpy bin order)."""
    freq = np.fft.fftfreq(size)
    return np.exp(-2j * np.pi * turns_per_psnm(sample_rate) * disp_psnm * freq ** 2)


def raised_cosine(freq_hz, baud=BAUD, rolloff=ROLLOFF):
    f = np.abs(np.asarray(freq_hz, dtype=float))
    low = (1 - rolloff) * baud / 2
    high = (1 + rolloff) * baud / 2
    out = np.zeros_like(f)
    out[f <= low] = 1.0
    edge = (f > low) & (f < high)
    out[edge] = 0.5 * (1 + np.cos(np.pi / (rolloff * baud) * (f[edge] - low)))
    return out


def rrc_response(size, sample_rate, baud=BAUD, rolloff=ROLLOFF):
    """Zero-phase RRC in numpy bin order, peak 1."""
    return np.sqrt(raised_cosine(np.fft.fftfreq(size, 1 / sample_rate), baud, rolloff))


def axis_table(bits_per_axis):
    """Levels and labels of one Gray PAM axis, most negative level first."""
    positive = POSITIVE_LABELS[bits_per_axis]
    levels, labels = [], []
    for level in sorted(positive, reverse=True):
        levels.append(-level)
        labels.append((1,) + positive[level][1:])
    for level in sorted(positive):
        levels.append(level)
        labels.append(positive[level])
    return np.array(levels, dtype=float), np.array(labels, dtype=np.int8)


def mean_energy(fmt):
    levels, _ = axis_table(FORMATS[fmt]["bits_per_axis"])
    return 2 * np.mean(levels ** 2)


def bits_to_levels(bits, bits_per_axis):
    """Bits (..., bits_per_axis) of one axis to odd integer levels."""
    levels, labels = axis_table(bits_per_axis)
    weights = 1 << np.arange(bits_per_axis - 1, -1, -1)
    index_of_label = np.zeros(1 << bits_per_axis, dtype=int)
    index_of_label[labels @ weights] = np.arange(len(levels))
    return levels[index_of_label[bits @ weights]]


def map_bits(bits, fmt):
    """Bits (..., 2*b) in the order i0 i1 .. q0 q1 .. to unit-energy symbols."""
    b = FORMATS[fmt]["bits_per_axis"]
    i = bits_to_levels(bits[..., :b], b)
    q = bits_to_levels(bits[..., b:], b)
    return (i + 1j * q) / np.sqrt(mean_energy(fmt))


def random_bits(rng, shape, fmt):
    b = FORMATS[fmt]["bits_per_axis"]
    return rng.integers(0, 2, size=tuple(shape) + (2 * b,), dtype=np.int8)


def rotation_matrix(rng):
    """Random unitary 2x2 Jones matrix."""
    a = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(a)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def db(x):
    return 10 * np.log10(x)


def undb(x):
    return 10 ** (np.asarray(x) / 10)


def dbm_to_watt(p_dbm):
    return 1e-3 * undb(p_dbm)


def load_case(path):
    """Settings of a case file, one key=value a line, # starts a comment."""
    values = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, value = (part.strip() for part in line.split("=", 1))
            for kind in (int, float):
                try:
                    value = kind(value)
                    break
                except ValueError:
                    pass
            values[key.replace("-", "_")] = value
    return values
