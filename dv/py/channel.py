import argparse
import os

import numpy as np

import waveform as wf


class SymbolSource:
    """Symbols of both polarizations by index, random or repeated from a record."""

    def __init__(self, fmt, seed=1, bits=None):
        self.fmt = fmt
        self.rng = np.random.default_rng(seed)
        self.record = bits
        self.start = None
        self.bits = None

    def take(self, start, count):
        if self.record is not None:
            index = np.arange(start, start + count) % self.record.shape[1]
            bits = self.record[:, index]
            return wf.map_bits(bits, self.fmt), bits

        if self.start is None:
            self.start = start
            self.bits = random_block(self.rng, 0, self.fmt)
        if start < self.start:
            raise ValueError("symbol source only moves forward")
        end = start + count
        have = self.start + self.bits.shape[1]
        if end > have:
            self.bits = np.concatenate([self.bits, random_block(self.rng, end - have, self.fmt)], axis=1)
        drop = start - self.start
        self.bits = self.bits[:, drop:]
        self.start = start
        bits = self.bits[:, :count]
        return wf.map_bits(bits, self.fmt), bits


def random_block(rng, count, fmt):
    # draw symbol by symbol so the stream does not depend on the chunk size
    return wf.random_bits(rng, (count, 2), fmt).transpose(1, 0, 2)


class LinearChannel:
    """Dual-polarization linear channel at 2 samples per symbol, streamed by overlap-save."""

    def __init__(self, fmt="qpsk", disp_psnm=0.0, snr_db=None, freq_offset_hz=0.0,
                 linewidth_hz=0.0, jones=None, seed=1, bits=None, amplitude=1.0,
                 chunk_symbols=8192, pulse_symbols=128):
        self.fmt = fmt
        self.disp = disp_psnm
        self.snr_db = snr_db
        self.freq_offset = freq_offset_hz
        self.linewidth = linewidth_hz
        self.amplitude = amplitude
        self.source = SymbolSource(fmt, seed, bits)
        self.noise_rng = np.random.default_rng(seed + 1000)
        self.phase_rng = np.random.default_rng(seed + 2000)
        self.jones = np.eye(2) if jones is None else np.asarray(jones)

        # overlap covers the rrc tails and the dispersion spread, rounded up to a multiple of 4
        spread = 2 * wf.turns_per_psnm() * abs(disp_psnm) * (1 + wf.ROLLOFF) / 2
        overlap = int(np.ceil((wf.SPS * pulse_symbols + spread + 16) / 4)) * 4
        self.overlap = overlap
        self.step = wf.SPS * chunk_symbols
        self.fft_size = self.step + overlap
        self.response = truncated_response(disp_psnm, overlap, self.fft_size)
        self.position = 0
        self.phase = 0.0

    def block(self):
        """Next field block (2, step) and the symbols and bits it carries."""
        half = self.overlap // 2
        first = self.position - half
        symbols, bits = self.source.take(first // wf.SPS, self.fft_size // wf.SPS)
        stuffed = np.zeros((2, self.fft_size), dtype=complex)
        stuffed[:, ::wf.SPS] = symbols
        field = np.fft.ifft(np.fft.fft(stuffed, axis=1) * self.response, axis=1)
        field = self.amplitude * field[:, half:half + self.step]

        kept = slice(half // wf.SPS, (half + self.step) // wf.SPS)
        sent, bits = symbols[:, kept], bits[:, kept]
        field = self.jones @ field
        field = field * np.exp(1j * self.carrier_phase(self.step))
        if self.snr_db is not None:
            sigma2 = self.amplitude ** 2 / (wf.SPS * wf.undb(self.snr_db))
            noise = self.noise_rng.normal(size=(2, 2, self.step)) * np.sqrt(sigma2 / 2)
            field = field + noise[0] + 1j * noise[1]
        self.position += self.step
        return field, sent, bits

    def carrier_phase(self, count):
        steps = np.full(count, 2 * np.pi * self.freq_offset / wf.SAMPLE_RATE)
        if self.linewidth > 0:
            sigma = np.sqrt(2 * np.pi * self.linewidth / wf.SAMPLE_RATE)
            steps = steps + sigma * self.phase_rng.normal(size=count)
        phase = self.phase + np.cumsum(steps)
        self.phase = phase[-1]
        return phase

    def stream(self, num_symbols):
        """Yield (field, symbols, bits) chunks until num_symbols symbols are out."""
        left = num_symbols
        while left > 0:
            field, symbols, bits = self.block()
            take = min(left, symbols.shape[1])
            yield field[:, :wf.SPS * take], symbols[:, :take], bits[:, :take]
            left -= take

    def record(self, num_symbols):
        parts = list(self.stream(num_symbols))
        return tuple(np.concatenate(p, axis=1) for p in zip(*parts))


def truncated_response(disp_psnm, overlap, fft_size):
    """RRC and dispersion cut to overlap + 1 centred taps, so every chunking gives one result."""
    grid = 1 << int(np.ceil(np.log2(8 * overlap)))
    taps = np.fft.ifft(wf.rrc_response(grid, wf.SAMPLE_RATE) * wf.dispersion_response(disp_psnm, grid))
    half = overlap // 2
    placed = np.zeros(fft_size, dtype=complex)
    placed[:half + 1] = taps[:half + 1]
    placed[-half:] = taps[-half:]
    return np.fft.fft(placed)


def matched_filter(field, sps=wf.SPS):
    """Periodic RRC matched filter, scaled so a clean symbol comes out as sent."""
    size = field.shape[-1]
    rrc = wf.rrc_response(size, wf.BAUD * sps)
    out = np.fft.ifft(np.fft.fft(field, axis=-1) * rrc, axis=-1) * sps
    return out[..., ::sps]


def impair(field, jones=None, freq_offset_hz=0.0, linewidth_hz=0.0, seed=1, sample_rate=wf.SAMPLE_RATE):
    """Jones rotation, LO offset and laser phase noise on a whole record."""
    if jones is not None:
        field = np.asarray(jones) @ field
    count = field.shape[-1]
    steps = np.full(count, 2 * np.pi * freq_offset_hz / sample_rate)
    if linewidth_hz > 0:
        rng = np.random.default_rng(seed)
        steps = steps + np.sqrt(2 * np.pi * linewidth_hz / sample_rate) * rng.normal(size=count)
    return field * np.exp(1j * np.cumsum(steps))


def write_record(path, channel, num_symbols):
    """Stream a record to disk as complex64 (X, Y interleaved per sample) with its bits."""
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path + ".c64", "wb") as field_file, open(path + ".bits", "wb") as bit_file:
        for field, _, bits in channel.stream(num_symbols):
            field.T.astype(np.complex64).tofile(field_file)
            np.ascontiguousarray(bits.transpose(1, 0, 2)).astype(np.int8).tofile(bit_file)


def read_record(path, fmt):
    """Field (2, samples) and bits (2, symbols, bits) of a record that write_record made."""
    field = np.fromfile(path + ".c64", dtype=np.complex64).reshape(-1, 2).T.astype(complex)
    width = 2 * wf.FORMATS[fmt]["bits_per_axis"]
    bits = np.fromfile(path + ".bits", dtype=np.int8).reshape(-1, 2, width).transpose(1, 0, 2)
    return field, bits


def main():
    parser = argparse.ArgumentParser(description="linear channel record at 2 samples per symbol")
    parser.add_argument("--case", default=None, help="key=value file whose values replace the defaults")
    parser.add_argument("--format", default="qpsk", choices=sorted(wf.FORMATS))
    parser.add_argument("--symbols", type=int, default=1 << 16)
    parser.add_argument("--disp", type=float, default=0.0, help="register dispersion, ps/nm")
    parser.add_argument("--snr", type=float, default=None, help="Es/N0 per polarization, dB")
    parser.add_argument("--offset", type=float, default=0.0, help="LO offset, Hz")
    parser.add_argument("--linewidth", type=float, default=0.0, help="combined linewidth, Hz")
    parser.add_argument("--jones-seed", type=int, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/py/channel")
    args = parser.parse_args()
    if args.case:
        case = wf.load_case(args.case)
        unknown = sorted(set(case) - set(vars(args)))
        if unknown:
            parser.error(f"unknown keys in {args.case}: {', '.join(unknown)}")
        parser.set_defaults(**case)
        args = parser.parse_args()

    jones = None
    if args.jones_seed is not None:
        jones = wf.rotation_matrix(np.random.default_rng(args.jones_seed))
    channel = LinearChannel(args.format, args.disp, args.snr, args.offset, args.linewidth,
                            jones, args.seed)
    write_record(args.out, channel, args.symbols)
    print(f"wrote {args.out}.c64 and {args.out}.bits ({args.symbols} symbols)")


if __name__ == "__main__":
    main()
