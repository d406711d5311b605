#!/usr/bin/env python3
import math
import sys

import numpy as np

TWIDDLE_SIZE = 1024
EXPONENT_OF_QUARTER = (0, 2, 1, 3)

# forward and round-trip SNR in dB for sigma = 64, from the accuracy table
ACCURACY_SNR = {64: (48.8, 50.4), 256: (42.7, 41.2)}
# 100 blocks keep the spread of the SNR estimate near 0.15 dB
SNR_MARGIN = 0.5
MIN_GAUSS_BLOCKS = 100
# a full-scale tone comes back within this many LSB at every sample, because
# the butterflies round ties to even and leave no bias at time zero
TONE_BOUND = 1.5
LABEL_GAUSS = 1
LABEL_TONE = 2
# largest errors in LSB allowed by the tests, from the measured errors on the FFT page; other
# widths use the analytic bounds alone
FORWARD_LIMIT = {16: 2.5, 64: 2.5, 256: 3.0}
INVERSE_LIMIT = {16: 1.0, 64: 1.0, 256: 1.0}
ROUND_TRIP_LIMIT = {16: 1.5, 64: 2.0, 256: 4.5}
# the tone case: every inverse block is the tone, and the first kept sample carries no bias
MIN_TONE_BLOCKS = 100
TONE_BIAS_LIMIT = 0.25


def twiddle_table():
    m = np.arange(TWIDDLE_SIZE)
    re = np.floor(16384.0 * np.cos(2 * np.pi * m / TWIDDLE_SIZE) + 0.5)
    im = np.floor(-16384.0 * np.sin(2 * np.pi * m / TWIDDLE_SIZE) + 0.5)
    exact = np.exp(-2j * np.pi * m / TWIDDLE_SIZE) * 16384.0
    error = np.maximum(np.abs(re - exact.real), np.abs(im - exact.imag)) / 16384.0
    inexact = (re % 16384 != 0) | (im % 16384 != 0)
    return error, inexact


def stage_errors(n, peak):
    """Largest rounding error per part added by the twiddle of each odd stage."""
    error, inexact = twiddle_table()
    stages = int(math.log2(n))
    result = {}
    for stage in range(1, stages, 2):
        span = n >> (stage + 1)
        group = 4 * span
        entries = set()
        for r in range(group):
            quarter, i = divmod(r, span)
            entries.add((i * EXPONENT_OF_QUARTER[quarter] * (TWIDDLE_SIZE // group)) % TWIDDLE_SIZE)
        entries = np.array(sorted(entries))
        rounding = 0.5 if inexact[entries].any() else 0.0
        result[stage] = rounding + math.sqrt(2) * peak * error[entries].max()
    return result


def forward_bound(n):
    stages = int(math.log2(n))
    peak = 32 * 511 * math.sqrt(2) + 2 * stages
    twiddle = stage_errors(n, peak)
    per_part = sum(0.5 + twiddle.get(stage, 0.0) for stage in range(stages))
    gain = (1 + math.sqrt(2) * 0.5 / 16384) ** stages
    return math.sqrt(2) * per_part * gain


def inverse_bound(n, peak):
    """Bound in output LSB for bins whose magnitudes add up to peak."""
    twiddle = stage_errors(n, peak)
    before = sum(2 ** (stage + 1) * math.sqrt(2) * error for stage, error in twiddle.items())
    return before / 32 + 0.5 * math.sqrt(2)


def read_records(path):
    records = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            tag, label, count = fields[0], int(fields[1]), int(fields[2])
            values = np.array(fields[3:], dtype=np.int64)
            if values.size != 2 * count:
                raise ValueError("short record: " + line[:40])
            records.append((tag, label, values[0::2] + 1j * values[1::2]))
    return records


def snr_db(signal, error):
    return 10 * math.log10(signal / error) if error > 0 else math.inf


def main():
    arguments = [a for a in sys.argv[1:] if a != "--tone"]
    tone_case = "--tone" in sys.argv[1:]
    if len(arguments) != 2:
        print("usage: fft_numpy.py RECORD_FILE LANES [--tone]")
        return 2
    path, lanes = arguments[0], int(arguments[1])
    n = 4 * lanes
    records = read_records(path)
    failures = 0
    checks = 0

    f_bound = forward_bound(n)
    f_limit = min(f_bound, FORWARD_LIMIT.get(lanes, math.inf))
    i_limit = INVERSE_LIMIT.get(lanes, math.inf)
    r_limit = ROUND_TRIP_LIMIT.get(lanes, math.inf)
    worst = {"forward": 0.0, "inverse": 0.0, "round trip": 0.0}
    gauss = {"fs": 0.0, "fe": 0.0, "rs": 0.0, "re": 0.0, "blocks": 0}
    tone = {"blocks": 0, "worst": 0.0, "sample": 0, "first": []}
    skipped = 0
    last_x = last_bins = None

    for index, (tag, label, values) in enumerate(records):
        if tag == "FX":
            last_x = values
        elif tag == "FB":
            last_bins = values
            reference = 32.0 / n * np.fft.fft(last_x)
            error = np.abs(values - reference)
            worst["forward"] = max(worst["forward"], error.max())
            checks += 1
            if error.max() > f_limit:
                failures += 1
                print("forward block %d: error %.2f over limit %.2f" % (index, error.max(), f_limit))
            if label == LABEL_GAUSS:
                gauss["fs"] += np.sum(np.abs(reference) ** 2)
                gauss["fe"] += np.sum(error**2)
        elif tag == "IB":
            bins = values
        elif tag == "IY":
            full = n * np.fft.ifft(bins)[2 * lanes :] / 32.0
            reference = np.clip(full.real, -511, 511) + 1j * np.clip(full.imag, -511, 511)
            if last_bins is not None and np.array_equal(bins, last_bins):
                expected = last_x[2 * lanes :]
                bound = n * f_bound / 32.0 + inverse_bound(n, 32767) + 0.5 * math.sqrt(2)
                bound = min(bound, r_limit)
                error = np.abs(values - expected)
                worst["round trip"] = max(worst["round trip"], error.max())
                checks += 1
                if error.max() > bound:
                    failures += 1
                    print("round trip %d: error %.2f over bound %.2f" % (index, error.max(), bound))
                if label == LABEL_GAUSS:
                    gauss["rs"] += np.sum(np.abs(expected) ** 2)
                    gauss["re"] += np.sum(error**2)
                    gauss["blocks"] += 1
                if label == LABEL_TONE:
                    tone["blocks"] += 1
                    tone["first"].append(values[0] - expected[0])
                    checks += 1
                    if error.max() > tone["worst"]:
                        tone["worst"], tone["sample"] = error.max(), int(np.argmax(error))
                    if error.max() > TONE_BOUND:
                        failures += 1
                        print("tone round trip %d: error %.2f at sample %d over %.1f"
                              % (index, error.max(), 2 * lanes + int(np.argmax(error)), TONE_BOUND))
            peak = np.sum(np.abs(bins)) * 1.001 + 4 * n
            if peak > 32767:
                skipped += 1
                continue
            bound = min(inverse_bound(n, peak), i_limit)
            error = np.abs(values - reference)
            worst["inverse"] = max(worst["inverse"], error.max())
            checks += 1
            if error.max() > bound:
                failures += 1
                print("inverse block %d: error %.2f over bound %.2f" % (index, error.max(), bound))

    print("forward bound %.2f LSB, limit %.2f, worst %.2f" % (f_bound, f_limit, worst["forward"]))
    print("inverse worst %.2f, round trip worst %.2f, %d saturating blocks not compared"
          % (worst["inverse"], worst["round trip"], skipped))

    if tone["blocks"] == 0:
        failures += 1
        print("no full-scale tone block in the records")
    else:
        print("full-scale tone blocks %d: round trip worst %.2f LSB at sample %d"
              % (tone["blocks"], tone["worst"], 2 * lanes + tone["sample"]))

    if tone_case:
        bias = abs(np.mean(tone["first"])) if tone["first"] else math.inf
        print("tone case: mean error %.2f LSB at the first kept sample" % bias)
        checks += 1
        if tone["blocks"] < MIN_TONE_BLOCKS:
            failures += 1
            print("only %d tone blocks, %d needed" % (tone["blocks"], MIN_TONE_BLOCKS))
        if bias > TONE_BIAS_LIMIT:
            failures += 1
            print("mean error of the first kept sample over %.2f LSB" % TONE_BIAS_LIMIT)

    if tone_case:
        print("tone case, SNR not compared")
    elif lanes in ACCURACY_SNR:
        forward_table, trip_table = ACCURACY_SNR[lanes]
        if gauss["blocks"] < MIN_GAUSS_BLOCKS:
            failures += 1
            print("only %d Gaussian blocks, %d needed" % (gauss["blocks"], MIN_GAUSS_BLOCKS))
        else:
            forward = snr_db(gauss["fs"], gauss["fe"])
            trip = snr_db(gauss["rs"], gauss["re"])
            print("Gaussian blocks %d: forward SNR %.2f dB (table %.1f), round trip %.2f dB (table %.1f)"
                  % (gauss["blocks"], forward, forward_table, trip, trip_table))
            checks += 2
            if forward < forward_table - SNR_MARGIN or trip < trip_table - SNR_MARGIN:
                failures += 1
                print("SNR below the accuracy table")
    else:
        print("no accuracy figure for LANES = %d, SNR not compared" % lanes)

    if checks == 0:
        print("no records compared")
        return 1
    print("numpy checks=%d failures=%d" % (checks, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
