"""Blind CD scan reference, written from the scan page, and a band generator for its tests."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "py"))
import channel  # noqa: E402

DISP_CONST = 1015068
PARALLEL = 8


def table(r):
    return math.floor(1024 * math.cos(2 * math.pi * r / 1024) + 0.5)


def sincos(index):
    quadrant, r = (index >> 8) & 3, index & 255
    if quadrant == 0:
        return table(r), table(256 - r)
    if quadrant == 1:
        return -table(256 - r), table(r)
    if quadrant == 2:
        return -table(r), -table(256 - r)
    return table(256 - r), -table(r)


def round_sat(value, shift, width):
    if shift > 0:
        value += 1 << (shift - 1)
    value >>= shift
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, value))


def scan_range(lanes):
    return 8400 * lanes // 256


def floor_log2_blocks(lanes):
    return max(int(math.log2(lanes)) - 2, 3)


def fine_log2_blocks(log2_blocks):
    return min(log2_blocks + 4, 15)


def gaps(lanes):
    return lanes // 8 + 4, lanes // 8 + 24


def coarse_list(lanes, coarse):
    span = scan_range(lanes)
    step = max(coarse, 1)
    out = []
    value = -span
    while value <= span:
        out.append(value)
        value += step
    return out


def fine_list(lanes, winner, fine):
    span = scan_range(lanes)
    step = max(fine, 1)
    low = max(winner - 3 * step, -span)
    high = min(low + 7 * step, span)
    out = []
    value = low
    while value <= high:
        out.append(value)
        value += step
    return out


def ramp(lanes, disp):
    """(cos, sin) of the candidate's phase index for delta = -L/8 .. L/8-1."""
    log2_n = int(math.log2(4 * lanes))
    modulus = 1 << (24 + log2_n)
    freq = (-DISP_CONST * disp) % modulus
    phase = ((1 << (13 + log2_n)) - (lanes // 8) * freq) % modulus
    out = []
    for _ in range(lanes // 4):
        out.append(sincos((phase >> (14 + log2_n)) & 1023))
        phase = (phase + freq) % modulus
    return out


def tone_sums(lanes, band_block):
    """Polarization-summed tone products P(delta) of one block; band_block[pol][delta] = (u, v)."""
    shift = 12 - int(math.log2(4 * lanes))
    out = []
    for delta in range(lanes // 4):
        total_re = total_im = 0
        for pol in range(2):
            (ur, ui), (vr, vi) = band_block[pol][delta]
            total_re += round_sat(ur * vr + ui * vi, shift, 16)
            total_im += round_sat(ui * vr - ur * vi, shift, 16)
        out.append((total_re, total_im))
    return out


def block_power(lanes, tones, ramp_values):
    sum_re = sum_im = 0
    for (pr, pi), (cr, ci) in zip(tones, ramp_values):
        sum_re += round_sat(pr * cr - pi * ci, 11, 16)
        sum_im += round_sat(pr * ci + pi * cr, 11, 16)
    shift = int(math.log2(lanes)) - 4
    value_re = round_sat(sum_re, shift, 16)
    value_im = round_sat(sum_im, shift, 16)
    return value_re * value_re + value_im * value_im


def run_phase(lanes, tones_blocks, candidates, log2_blocks):
    """Costs of the candidates and the compare-and-hold winner; tones_blocks is consumed in order."""
    blocks = 1 << log2_blocks
    costs = []
    used = 0
    for first in range(0, len(candidates), PARALLEL):
        group = candidates[first:first + PARALLEL]
        ramps = [ramp(lanes, disp) for disp in group]
        sums = [0] * len(group)
        for block in range(blocks):
            tones = tones_blocks[used + block]
            for slot, values in enumerate(ramps):
                sums[slot] += block_power(lanes, tones, values)
        used += blocks
        costs += [total >> log2_blocks for total in sums]
    best = 0
    for index in range(1, len(costs)):
        if costs[index] > costs[best]:
            best = index
    return candidates[best], costs[best], costs, used


def refine(candidates, costs, best, fine):
    """Fine winner moved to the parabola vertex through it and its neighbours, in quarter steps."""
    index = candidates.index(best)
    if index == 0 or index == len(candidates) - 1:
        return best
    low, centre, high = costs[index - 1], costs[index], costs[index + 1]
    curve = 2 * centre - low - high
    slope = 4 * (high - low)
    if slope > 3 * curve:
        quarters = 2
    elif slope > curve:
        quarters = 1
    elif slope < -3 * curve:
        quarters = -2
    elif slope < -curve:
        quarters = -1
    else:
        quarters = 0
    return best + (quarters * max(fine, 1) + 2) // 4


def scan(lanes, tones_blocks, log2_blocks, coarse, fine):
    """Whole scan over tone sums of consecutive valid blocks from block 0; returns the result dict."""
    log2_blocks = max(log2_blocks, floor_log2_blocks(lanes))
    gap0, gap1 = gaps(lanes)
    position = gap0
    coarse_cands = coarse_list(lanes, coarse)
    winner, _, coarse_costs, used = run_phase(lanes, tones_blocks[position:], coarse_cands, log2_blocks)
    position += used + gap1
    fine_cands = fine_list(lanes, winner, fine)
    est, cost, fine_costs, used = run_phase(lanes, tones_blocks[position:], fine_cands,
                                            fine_log2_blocks(log2_blocks))
    position += used
    est = refine(fine_cands, fine_costs, est, fine)
    return dict(est=est, cost=cost, coarse=winner, coarse_costs=coarse_costs, fine_costs=fine_costs,
                blocks=position, last_block=position - 1)


def band_blocks(lanes, disp, snr_db, offset_hz, num_blocks, seed, sigma=100.0, jones=None):
    """Band bins of consecutive blocks as the forward FFT gives them: [block][pol][delta] = (u, v)."""
    size = 4 * lanes
    samples = 2 * lanes * (num_blocks + 1)
    chan = channel.LinearChannel("qpsk", disp_psnm=disp, snr_db=snr_db, freq_offset_hz=offset_hz,
                                 seed=seed, jones=jones, chunk_symbols=max(4096, samples // 2 + 8))
    field, _, _ = chan.record(samples // 2 + 8)
    field = field[:, :samples]
    scale = sigma / np.sqrt(np.mean(np.abs(field) ** 2))
    field = field * scale
    quant = np.clip(np.round(field.real), -511, 511) + 1j * np.clip(np.round(field.imag), -511, 511)
    out = []
    for block in range(num_blocks):
        start = 2 * lanes * block
        segment = quant[:, start:start + size]
        bins = np.fft.fft(segment, axis=1) * (32.0 / size)
        rounded = np.clip(np.round(bins.real), -32767, 32767) + 1j * np.clip(np.round(bins.imag), -32767, 32767)
        pols = []
        for pol in range(2):
            row = []
            for delta in range(-lanes // 8, lanes // 8):
                u = rounded[pol, (-lanes + delta) % size]
                v = rounded[pol, (lanes + delta) % size]
                row.append(((int(u.real), int(u.imag)), (int(v.real), int(v.imag))))
            pols.append(row)
        out.append(pols)
    return out


def float_costs(lanes, band, candidates):
    """Double-precision cost per candidate over all blocks, for a check independent of the rounding."""
    deltas = np.arange(-lanes // 8, lanes // 8)
    total = np.zeros(lanes // 4, dtype=complex)
    powers = np.zeros(len(candidates))
    a = channel.wf.turns_per_psnm()
    for blk in band:
        tones = np.zeros(lanes // 4, dtype=complex)
        for pol in range(2):
            for i, ((ur, ui), (vr, vi)) in enumerate(blk[pol]):
                tones[i] += complex(ur, ui) * complex(vr, -vi)
        for j, disp in enumerate(candidates):
            c = np.exp(-2j * np.pi * a * disp * deltas / (4 * lanes))
            powers[j] += abs(np.sum(tones * c)) ** 2
    del total
    return powers


def parse_hex_band(lanes, text_x, text_y, half):
    """Band of one bin clock from two hex words: [pol][slot] = (u, v)."""
    out = []
    for text in (text_x, text_y):
        value = int(text, 16)
        row = []
        for slot in range(lanes // 8):
            pair = (value >> (64 * slot)) & ((1 << 64) - 1)
            fields = [(pair >> (16 * i)) & 0xFFFF for i in range(4)]
            fields = [f - (1 << 16) if f & 0x8000 else f for f in fields]
            row.append(((fields[0], fields[1]), (fields[2], fields[3])))
        out.append(row)
    return out


def check_record(record_path, out_path, lanes):
    """Expected results of every scan start in a testbench record of the scan input."""
    starts = []
    stops = []
    clocks = []
    with open(record_path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] in ("S", "X"):
                stops.append(len(clocks))
            if parts[0] == "S":
                starts.append((len(clocks), int(parts[1]), int(parts[2]), int(parts[3])))
            elif parts[0] == "B":
                clocks.append((int(parts[1]), parts[2], parts[3]))
    results = []
    for first_clock, log2_blocks, coarse, fine in starts:
        later = [stop for stop in stops if stop > first_clock]
        end_clock = later[0] if later else len(clocks)
        blocks = []
        pending = None
        for ordinal in range(first_clock, end_clock):
            half, text_x, text_y = clocks[ordinal]
            band = parse_hex_band(lanes, text_x, text_y, half)
            if half == 0:
                pending = band
            elif pending is not None:
                pols = []
                for pol in range(2):
                    row = [None] * (lanes // 4)
                    for slot in range(lanes // 8):
                        row[2 * slot] = pending[pol][slot]
                        row[2 * slot + 1] = band[pol][slot]
                    pols.append(row)
                blocks.append((pols, ordinal))
                pending = None
        tones = [tone_sums(lanes, b[0]) for b in blocks]
        try:
            result = scan(lanes, tones, log2_blocks, coarse, fine)
        except IndexError:
            results.append("A 0 0 -1 0")
            continue
        last_ordinal = blocks[result["last_block"]][1]
        results.append(f"D {result['est']} {result['cost']} {last_ordinal} {result['coarse']}")
    with open(out_path, "w") as handle:
        handle.write("\n".join(results) + "\n")


if __name__ == "__main__":
    if len(sys.argv) == 5 and sys.argv[1] == "check":
        check_record(sys.argv[2], sys.argv[3], int(sys.argv[4]))
    else:
        sys.exit("usage: scan_model.py check RECORD OUT LANES")
