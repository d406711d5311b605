#!/usr/bin/env python3
"""Estimate error of the scan reference over random links at 10 dB and a 2.5 GHz offset of either sign."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import scan_model  # noqa: E402
import channel  # noqa: E402

SNR_DB = 10
OFFSET = 2.5e9
TOLERANCE = 25
COARSE = 150
FINE = 25
LOG2_BLOCKS = 7


def blocks_needed(lanes, log2_blocks):
    log2_blocks = max(log2_blocks, scan_model.floor_log2_blocks(lanes))
    coarse = len(scan_model.coarse_list(lanes, COARSE))
    gap0, gap1 = scan_model.gaps(lanes)
    return gap0 + gap1 + (1 << log2_blocks) * -(-coarse // 8) + (1 << scan_model.fine_log2_blocks(log2_blocks))


def block_bias(lanes, link, multiple, blocks=600, seed=11):
    """Vertex of the double-precision cost around the link with FFT blocks of multiple*N samples, no noise."""
    size = 4 * lanes * multiple
    samples = 2 * lanes * (blocks + 2 * multiple)
    link_model = channel.LinearChannel("qpsk", disp_psnm=link, seed=seed, chunk_symbols=max(4096, samples // 2 + 8))
    field = link_model.record(samples // 2 + 8)[0][:, :samples]
    turns = channel.wf.turns_per_psnm()
    deltas = np.arange(-lanes // 8, lanes // 8)
    candidates = np.arange(link - 100, link + 101, 5)
    ramps = np.exp(-2j * np.pi * turns * np.outer(candidates, deltas) / (4 * lanes))
    power = np.zeros(len(candidates))
    for block in range(blocks):
        bins = np.fft.fft(field[:, 2 * lanes * block:2 * lanes * block + size], axis=1)
        low = ((-lanes + deltas) * multiple) % size
        high = ((lanes + deltas) * multiple) % size
        tones = np.sum(bins[:, low] * np.conj(bins[:, high]), axis=0)
        power += np.abs(ramps @ tones) ** 2
    best = int(np.argmax(power))
    below, centre, above = power[best - 1], power[best], power[best + 1]
    return candidates[best] + 5 * (below - above) / (2 * (below - 2 * centre + above))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=256)
    parser.add_argument("--cases", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--log2-blocks", type=int, default=LOG2_BLOCKS)
    parser.add_argument("--link", type=int, default=None, help="one link dispersion for every case, ps/nm")
    parser.add_argument("--block-bias", action="store_true",
                        help="peak of the noise-free double-precision cost at --link for blocks of N, 2N and 4N")
    args = parser.parse_args()

    if args.block_bias:
        link = 5000 if args.link is None else args.link
        for multiple in (1, 2, 4):
            vertex = block_bias(args.lanes, link, multiple)
            print(f"lanes {args.lanes}, link {link}: blocks of {multiple}N peak at {vertex:.1f} ps/nm "
                  f"({vertex - link:+.1f})", flush=True)
        return 0

    span = scan_model.scan_range(args.lanes)
    count = blocks_needed(args.lanes, args.log2_blocks)
    rng = np.random.default_rng(args.seed)
    errors = []
    for case in range(args.cases):
        disp = int(rng.integers(-span, span + 1))
        if args.link is not None:
            disp = args.link
        offset = OFFSET if case % 2 == 0 else -OFFSET
        band = scan_model.band_blocks(args.lanes, disp, SNR_DB, offset, count, args.seed * 1000 + case)
        tones = [scan_model.tone_sums(args.lanes, block) for block in band]
        result = scan_model.scan(args.lanes, tones, args.log2_blocks, COARSE, FINE)
        error = result["est"] - disp
        errors.append(error)
        print(f"case {case}: link {disp} offset {offset / 1e9:+.1f} GHz estimate {result['est']} "
              f"coarse {result['coarse']} error {error:+d}", flush=True)

    errors = np.array(errors)
    inside = int(np.sum(np.abs(errors) <= TOLERANCE))
    print(f"lanes {args.lanes}: {inside} of {len(errors)} within {TOLERANCE} ps/nm, "
          f"rms {np.sqrt(np.mean(errors.astype(float) ** 2)):.1f} ps/nm, "
          f"largest {int(np.max(np.abs(errors)))} ps/nm, {count} blocks")
    return 0 if inside == len(errors) else 1


if __name__ == "__main__":
    sys.exit(main())
