"""Stable output scales of the radius-directed error against SNR."""

import argparse
import os
import re
import sys

import numpy as np
from scipy import stats, optimize

UNIT2 = {"16qam": 256 * 256, "64qam": 128 * 128}
GRID_LEVELS = {"16qam": 4, "64qam": 8}
CMA_R2_64 = 58 * UNIT2["64qam"]
CUT_64 = 106 * UNIT2["64qam"]
CMA_R2_16 = 865075
CUT_16 = 1409024
PULL_16 = 65536
LIMIT = 0.022
STEP = 0.01


def constellation(fmt):
    levels = np.arange(1 - GRID_LEVELS[fmt], GRID_LEVELS[fmt], 2, dtype=float)
    points = (levels[:, None] + 1j * levels[None, :]).ravel()
    rings, counts = np.unique(np.round(np.abs(points) ** 2), return_counts=True)
    return rings, counts / counts.sum()


def thresholds(rings, unit2):
    # in grid units squared, the same compare as THR in output LSB squared
    return np.ceil(((np.sqrt(rings[:-1]) + np.sqrt(rings[1:])) / 2) ** 2 * unit2) / unit2


def integer_targets(rings):
    return [(4 * int(round(r)) * UNIT2["64qam"] + CMA_R2_64 + 2) // 5 for r in rings]


def integer_targets_16(rings):
    return [(int(round(r)) * UNIT2["16qam"] + 3 * CMA_R2_16 + 2) // 4 for r in rings]


def power_density(rings, weights, snr_db, power):
    """Density of |a + n|^2 over the constellation, n complex Gaussian of Es/N0 = snr_db."""
    noise = np.sum(weights * rings) / 10 ** (snr_db / 10)
    half = noise / 2
    return sum(w * stats.ncx2.pdf(power / half, 2, r / half) / half for r, w in zip(rings, weights))


class Rule:
    def __init__(self, name, thr, targets, cut, pull=0.0):
        self.name = name
        self.thr = np.asarray(thr, dtype=float)
        self.targets = np.asarray(targets, dtype=float)
        self.cut = cut
        self.pull = pull

    def distance(self, p):
        d = self.targets[np.searchsorted(self.thr, p, side="right")] - p
        return np.where(p >= self.cut, -self.pull, d)


def drive(rule, density, power, gain):
    """Mean of Re(e z*) at output gain g, positive when the taps grow."""
    p = gain * gain * power
    return np.sum(density * p * rule.distance(p)) * STEP


def stable_scales(rule, density, power, low=0.3, high=1.5, points=241):
    gains = np.linspace(low, high, points)
    values = np.array([drive(rule, density, power, g) for g in gains])
    found = []
    for i in range(points - 1):
        if values[i] > 0 and values[i + 1] <= 0:
            found.append(optimize.brentq(lambda g: drive(rule, density, power, g), gains[i], gains[i + 1]))
    return found


def include_values(path):
    text = open(path).read()
    values = {}
    for name, value in re.findall(r"localparam \[\d+:0\] (\w+) = \d+'d(\d+);", text):
        values[name] = int(value)
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--format", choices=sorted(UNIT2), default="64qam")
    parser.add_argument("--snr", type=float, nargs="+", default=list(range(10, 31, 2)))
    parser.add_argument("--include", default="rtl/include/ldb_mimo_rings.vh")
    parser.add_argument("--out", default=None)
    args = parser.parse_args()
    out = args.out or f"build/py/rde_scale_{args.format}.txt"

    rings, weights = constellation(args.format)
    unit2 = UNIT2[args.format]
    thr = thresholds(rings, unit2)
    rules = [Rule("nominal rings", thr, rings, np.inf)]
    failures = 0
    if args.format == "64qam":
        failures = check_include(args.include, rings, thr)
        rules.append(Rule("blended targets, cut", thr, np.array(integer_targets(rings)) / unit2, CUT_64 / unit2))
    else:
        failures = check_include_16(args.include, rings, thr)
        rules.append(Rule("blended targets, fixed pull", thr, np.array(integer_targets_16(rings)) / unit2,
                          CUT_16 / unit2, PULL_16 / unit2))

    power = np.arange(0.0, 4.0 * rings[-1], STEP)
    lines = ["SNR dB  " + "  ".join(f"{r.name:>28}" for r in rules)]
    worst = 0.0
    false_scales = 0
    for snr in args.snr:
        density = power_density(rings, weights, snr, power)
        cells = []
        for index, rule in enumerate(rules):
            found = stable_scales(rule, density, power)
            cells.append(" ".join(f"{g:.3f}" for g in found) or "none")
            if index == len(rules) - 1:
                worst = max(worst, min((abs(g - 1) for g in found), default=1.0))
                false_scales += max(len(found) - 1, 0)
        lines.append(f"{snr:6.1f}  " + "  ".join(f"{c:>28}" for c in cells))
    lines.append(f"largest distance of the nearest stable scale of the {rules[-1].name} rule from nominal: {worst:.4f}")
    if args.format == "16qam":
        lines.append(f"further stable scales of the {rules[-1].name} rule: {false_scales}")
        # the 64QAM rule keeps a second scale above 1.1 at 28 dB and above, which its page accepts
        if worst > LIMIT or false_scales:
            failures += 1

    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if failures:
        sys.exit(1)


def check_include_16(path, rings, thr):
    """The include file must hold the 16QAM table that is analysed here."""
    unit2 = UNIT2["16qam"]
    constants = include_values(path)
    expected = {f"TARGET16_{i}": value for i, value in enumerate(integer_targets_16(rings))}
    expected.update({f"THR16_{t}": int(round(value * unit2)) for t, value in enumerate(thr)})
    expected["CUT16"] = CUT_16
    failures = 0
    for name, value in expected.items():
        if constants.get(name) != value:
            print(f"rde_scale: {name} is {constants.get(name)}, expected {value}")
            failures += 1
    return failures


def check_include(path, rings, thr):
    """The include file must hold the 64QAM table that is analysed here."""
    unit2 = UNIT2["64qam"]
    targets = integer_targets(rings)
    failures = 0
    constants = include_values(path)
    for i, value in enumerate(targets):
        if constants.get(f"TARGET64_{i}") != value:
            print(f"rde_scale: TARGET64_{i} is {constants.get(f'TARGET64_{i}')}, expected {value}")
            failures += 1
    for t, value in enumerate(thr):
        if constants.get(f"THR64_{t}") != int(round(value * unit2)):
            print(f"rde_scale: THR64_{t} is {constants.get(f'THR64_{t}')}, expected {int(round(value * unit2))}")
            failures += 1
    if constants.get("CUT64") != CUT_64:
        print(f"rde_scale: CUT64 is {constants.get('CUT64')}, expected {CUT_64}")
        failures += 1
    return failures


if __name__ == "__main__":
    main()
