#!/usr/bin/env python3
"""Writes the blind CD scan test cases into build/cases/scan."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import scan_model  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "cases", "scan")
OFFSET = 2.5e9
SNR_DB = 10
EXTRA_BLOCKS = 40

# segment: true dispersion (None when only exactness is checked), offset, scan settings,
# and the block of a restart or an abort (-1 for none)
CASE_SEGMENTS = {
    "l256_pos": (256, [
        dict(disp=8400, offset=OFFSET, log2=7, coarse=150, fine=25),
        dict(disp=5000, offset=-OFFSET, log2=7, coarse=150, fine=25),
        dict(disp=1234, offset=OFFSET, log2=7, coarse=150, fine=25),
    ]),
    "l256_neg": (256, [
        dict(disp=-8400, offset=-OFFSET, log2=7, coarse=150, fine=25),
        dict(disp=-5000, offset=OFFSET, log2=7, coarse=150, fine=25),
        dict(disp=-300, offset=-OFFSET, log2=7, coarse=150, fine=25),
    ]),
    "l256_restart": (256, [
        dict(disp=3000, offset=OFFSET, log2=7, coarse=150, fine=25, restart=300),
        dict(disp=-2000, offset=-OFFSET, log2=7, coarse=150, fine=25, restart=1100),
        dict(disp=6500, offset=OFFSET, log2=7, coarse=150, fine=25, abort=500),
    ]),
    "l64": (64, [
        dict(disp=1875, offset=OFFSET, log2=8, coarse=150, fine=25, exact_only=True),
        dict(disp=-1875, offset=-OFFSET, log2=2, coarse=150, fine=25, exact_only=True),
    ]),
    "l64_interp": (64, [
        dict(disp=disp, offset=offset, log2=4, coarse=150, fine=fine, snr=snr, exact_only=True)
        for disp, offset, fine, snr in [(-1381, 0.0, 40, 30), (-1377, -OFFSET, 30, SNR_DB), (-640, 0.0, 25, SNR_DB),
                                        (-95, OFFSET, 7, SNR_DB), (526, OFFSET, 40, 30), (1098, OFFSET, 120, SNR_DB),
                                        (1555, -OFFSET, 33, SNR_DB), (-755, OFFSET, 90, SNR_DB)]
    ]),
    "l16": (16, [
        dict(disp=300, offset=OFFSET, log2=0, coarse=0, fine=7, exact_only=True),
        dict(disp=-450, offset=0.0, log2=4, coarse=100, fine=0, exact_only=True),
    ]),
}

# A coarse step of 75 at L = 64 puts the last coarse candidate on +R_s, alone in its pass, and a band
# of zeros gives every candidate the same cost.
EDGE_SEGMENTS = [
    dict(disp=2050, offset=OFFSET, log2=4, coarse=75, fine=25, exact_only=True),
    dict(disp=0, offset=0.0, log2=4, coarse=300, fine=25, exact_only=True, zero=True),
    dict(disp=-2080, offset=-OFFSET, log2=4, coarse=75, fine=40, exact_only=True),
]


def segment_blocks(lanes, seg):
    log2 = max(seg["log2"], scan_model.floor_log2_blocks(lanes))
    coarse = len(scan_model.coarse_list(lanes, seg["coarse"]))
    gap0, gap1 = scan_model.gaps(lanes)
    used = gap0 + gap1 + (1 << log2) * -(-coarse // 8) + (1 << scan_model.fine_log2_blocks(log2))
    first = max(seg.get("restart", -1), seg.get("abort", -1), 0)
    if "abort" in seg:
        first += 100
    return first + used + EXTRA_BLOCKS


def band_hex(lanes, block, half):
    words = []
    for pol in range(2):
        value = 0
        for slot in range(lanes // 8):
            (ur, ui), (vr, vi) = block[pol][2 * slot + half]
            pair = (ur & 0xFFFF) | ((ui & 0xFFFF) << 16) | ((vr & 0xFFFF) << 32) | ((vi & 0xFFFF) << 48)
            value |= pair << (64 * slot)
        words.append(f"{value:0{2 * lanes}x}")
    return words


def write_case(name, lanes, segments, seed):
    lines = [f"{len(segments)}"]
    band_lines = []
    for index, seg in enumerate(segments):
        count = segment_blocks(lanes, seg)
        blocks = scan_model.band_blocks(lanes, seg["disp"], seg.get("snr", SNR_DB), seg["offset"], count,
                                        seed + index)
        if seg.get("zero"):
            blocks = [[[((0, 0), (0, 0)) for _ in bins] for bins in block] for block in blocks]
        true_disp = -100000 if seg.get("exact_only") else seg["disp"]
        restart = seg.get("restart", -1)
        abort = seg.get("abort", -1)
        restart_after_abort = abort + 100 if abort >= 0 else -1
        lines.append(f"{count} {seg['log2']} {seg['coarse']} {seg['fine']} {true_disp} {restart} {abort} "
                     f"{restart_after_abort}")
        for block in blocks:
            for half in range(2):
                band_lines.extend(band_hex(lanes, block, half))
    with open(os.path.join(CASES, f"{name}.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(CASES, f"{name}.band"), "w") as handle:
        handle.write("\n".join(band_lines) + "\n")


def write_bulk_case(lanes, seed):
    """Time-domain words for the bulk CD unit in front of the scan, at a dispersion inside the range."""
    words = 3600
    disp = 1200
    import channel  # noqa: E402
    chan = channel.LinearChannel("qpsk", disp_psnm=disp, snr_db=SNR_DB, freq_offset_hz=OFFSET, seed=seed,
                                 chunk_symbols=words * lanes // 2 + 64)
    field, _, _ = chan.record(words * lanes // 2 + 8)
    field = field[:, :words * lanes]
    field = field * (100.0 / np.sqrt(np.mean(np.abs(field) ** 2)))
    re = np.clip(np.round(field.real), -511, 511).astype(int)
    im = np.clip(np.round(field.imag), -511, 511).astype(int)
    lines = []
    for word in range(words):
        for pol in range(2):
            value = 0
            for lane in range(lanes):
                n = word * lanes + lane
                value |= ((int(re[pol, n]) & 0x3FF) | ((int(im[pol, n]) & 0x3FF) << 10)) << (20 * lane)
            lines.append(f"{value:0{5 * lanes}x}")
    with open(os.path.join(CASES, f"bulk_l{lanes}.words"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(CASES, f"bulk_l{lanes}.txt"), "w") as handle:
        handle.write(f"{words} {disp}\n")


def main():
    os.makedirs(CASES, exist_ok=True)
    for seed, (name, (lanes, segments)) in enumerate(sorted(CASE_SEGMENTS.items())):
        write_case(name, lanes, segments, 100 + 10 * seed)
    write_case("l64_edges", 64, EDGE_SEGMENTS, 300)
    write_bulk_case(64, 77)


if __name__ == "__main__":
    main()
