import argparse
import os

import numpy as np

import channel as ch
import waveform as wf

DISPERSION = 17.0
GAMMA = 1.3
ALPHA_DB = 0.2
NOISE_FIGURE_DB = 4.5
MANAKOV = 8.0 / 9.0

# self-phase modulation adds positive phase here, because the section rotation
# exp(-j*phi) undoes that sign. a span of D*L ps/nm then turns the bins as a
# register dispersion of +D*L does.
REGISTER_SIGN = 1.0


def neper_per_km(alpha_db):
    return alpha_db / (10 * np.log10(np.e))


def register_dispersion(length_km, disp=DISPERSION):
    return REGISTER_SIGN * disp * length_km


def transmit(bits, fmt, launch_dbm, oversampling):
    """RRC field of a periodic record at oversampling samples per symbol, in sqrt(W)."""
    symbols = wf.map_bits(bits, fmt)
    count = symbols.shape[1] * oversampling
    stuffed = np.zeros((2, count), dtype=complex)
    stuffed[:, ::oversampling] = symbols
    field = np.fft.ifft(np.fft.fft(stuffed, axis=1) * wf.rrc_response(count, wf.BAUD * oversampling), axis=1)
    power = np.mean(np.sum(np.abs(field) ** 2, axis=0))
    return field * np.sqrt(wf.dbm_to_watt(launch_dbm) / power), symbols


def propagate(field, sample_rate, length_km, disp=DISPERSION, gamma=GAMMA, alpha_db=ALPHA_DB,
              phase_step=0.005, max_step_km=10.0):
    """Symmetric split-step Fourier solution of the Manakov equation, returns (field, steps)."""
    alpha = neper_per_km(alpha_db)
    omega = 2 * np.pi * np.fft.fftfreq(field.shape[1], 1 / sample_rate)
    beta2 = -disp * 1e-6 * wf.WAVELENGTH ** 2 / (2 * np.pi * wf.LIGHT_SPEED) * 1e3

    def linear(spectrum, length):
        return spectrum * np.exp(0.5j * beta2 * omega ** 2 * length - alpha * length / 2)

    # the linear halves of neighbouring steps are merged into one pass
    spectrum = np.fft.fft(field, axis=1)
    power = np.mean(np.sum(np.abs(field) ** 2, axis=0))
    pending = 0.0
    position = 0.0
    steps = 0
    while position < length_km - 1e-9:
        step = max_step_km
        if gamma > 0 and power > 0:
            step = min(step, phase_step / (MANAKOV * gamma * power))
        step = min(step, length_km - position)

        field = np.fft.ifft(linear(spectrum, pending + step / 2), axis=1)
        instant = np.sum(np.abs(field) ** 2, axis=0)
        if gamma > 0:
            effective = 2 * np.sinh(alpha * step / 2) / alpha if alpha > 0 else step
            field = field * np.exp(1j * MANAKOV * gamma * effective * instant)
        spectrum = np.fft.fft(field, axis=1)

        power = np.mean(instant) * np.exp(-alpha * step / 2)
        pending = step / 2
        position += step
        steps += 1
    return np.fft.ifft(linear(spectrum, pending), axis=1), steps


def preamplifier(field, sample_rate, length_km, alpha_db=ALPHA_DB, noise_figure_db=NOISE_FIGURE_DB,
                 seed=1, noise=True):
    """Gain equal to the span loss and ASE of that gain and noise figure."""
    gain = np.exp(neper_per_km(alpha_db) * length_km)
    field = field * np.sqrt(gain)
    if not noise:
        return field
    photon = wf.PLANCK * wf.LIGHT_SPEED / wf.WAVELENGTH
    density = (wf.undb(noise_figure_db) * gain - 1) / 2 * photon
    sigma2 = density * sample_rate
    rng = np.random.default_rng(seed)
    draw = rng.normal(size=(2, 2) + field.shape[1:]) * np.sqrt(sigma2 / 2)
    return field + draw[0] + 1j * draw[1]


def ase_density(length_km, alpha_db=ALPHA_DB, noise_figure_db=NOISE_FIGURE_DB):
    gain = np.exp(neper_per_km(alpha_db) * length_km)
    photon = wf.PLANCK * wf.LIGHT_SPEED / wf.WAVELENGTH
    return (wf.undb(noise_figure_db) * gain - 1) / 2 * photon


def decimate(field, factor):
    """Ideal low-pass and decimation of a periodic record by an integer factor."""
    count = field.shape[1]
    kept = count // factor
    spectrum = np.fft.fft(field, axis=1)
    bins = np.fft.fftfreq(count, 1 / count).astype(int)
    low = np.zeros((field.shape[0], kept), dtype=complex)
    select = np.abs(bins) < kept // 2
    low[:, bins[select] % kept] = spectrum[:, select]
    return np.fft.ifft(low, axis=1) * kept / count


class Span:
    """One span with its preamplifier, simulated on a short periodic record."""

    def __init__(self, fmt="16qam", length_km=250.0, launch_dbm=10.0, oversampling=8,
                 disp=DISPERSION, gamma=GAMMA, alpha_db=ALPHA_DB,
                 noise_figure_db=NOISE_FIGURE_DB, phase_step=0.005, noise=True, seed=1,
                 jones=None, freq_offset_hz=0.0, linewidth_hz=0.0):
        self.fmt = fmt
        self.length = length_km
        self.launch_dbm = launch_dbm
        self.oversampling = oversampling
        self.disp = disp
        self.gamma = gamma
        self.alpha_db = alpha_db
        self.noise_figure_db = noise_figure_db
        self.phase_step = phase_step
        self.noise = noise
        self.seed = seed
        self.jones = jones
        self.freq_offset = freq_offset_hz
        self.linewidth = linewidth_hz
        self.steps = 0

    def run(self, bits):
        """Field at 2 samples per symbol (sqrt(W) at launch level) and the sent symbols."""
        rate = wf.BAUD * self.oversampling
        field, symbols = transmit(bits, self.fmt, self.launch_dbm, self.oversampling)
        field, self.steps = propagate(field, rate, self.length, self.disp, self.gamma,
                                      self.alpha_db, self.phase_step)
        field = preamplifier(field, rate, self.length, self.alpha_db, self.noise_figure_db,
                             self.seed, self.noise)
        field = decimate(field, self.oversampling // wf.SPS)
        return ch.impair(field, self.jones, self.freq_offset, self.linewidth, self.seed + 1), symbols

    def register_dispersion(self):
        return register_dispersion(self.length, self.disp)

    def ase_snr_db(self):
        """Es/N0 per polarization set by the preamplifier alone."""
        power = wf.dbm_to_watt(self.launch_dbm) / 2
        return wf.db(power / (wf.BAUD * ase_density(self.length, self.alpha_db, self.noise_figure_db)))


def main():
    parser = argparse.ArgumentParser(description="split-step record of one span at 2 samples per symbol")
    parser.add_argument("--case", default=None, help="key=value file whose values replace the defaults")
    parser.add_argument("--format", default="16qam", choices=sorted(wf.FORMATS))
    parser.add_argument("--symbols", type=int, default=1 << 13)
    parser.add_argument("--length", type=float, default=250.0, help="km")
    parser.add_argument("--launch", type=float, default=10.0, help="dBm, both polarizations")
    parser.add_argument("--oversampling", type=int, default=8)
    parser.add_argument("--offset", type=float, default=0.0, help="LO offset, Hz")
    parser.add_argument("--linewidth", type=float, default=0.0, help="combined linewidth, Hz")
    parser.add_argument("--jones-seed", type=int, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/py/span")
    args = parser.parse_args()
    if args.case:
        case = wf.load_case(args.case)
        unknown = sorted(set(case) - set(vars(args)))
        if unknown:
            parser.error(f"unknown keys in {args.case}: {', '.join(unknown)}")
        parser.set_defaults(**case)
        args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    bits = wf.random_bits(rng, (args.symbols, 2), args.format).transpose(1, 0, 2)
    jones = None
    if args.jones_seed is not None:
        jones = wf.rotation_matrix(np.random.default_rng(args.jones_seed))
    span = Span(args.format, args.length, args.launch, args.oversampling, seed=args.seed,
                jones=jones, freq_offset_hz=args.offset, linewidth_hz=args.linewidth)
    field, _ = span.run(bits)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    np.savez(args.out + ".npz", field=field, bits=bits, register_dispersion=span.register_dispersion(),
             launch_dbm=args.launch, fmt=args.format)
    print(f"wrote {args.out}.npz: {span.steps} steps, register dispersion {span.register_dispersion():.1f} ps/nm, "
          f"ASE SNR {span.ase_snr_db():.2f} dB")


if __name__ == "__main__":
    main()
