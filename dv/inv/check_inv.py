#!/usr/bin/env python3
"""Compares the words captured at the section output with one ideal filter of the summed dispersion."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import inv_model  # noqa: E402

SAMPLE_W = 10
# output words still held in look-ahead: one in the bulk filter, two per section
HELD_WORDS = 1 + 2 * 6
# settings of the old commit reach this far into the new one through the section windows
SETTLE_WORDS = 16
DELAY_SEARCH = 3


class Checker:
    def __init__(self, name):
        self.name = name
        self.checks = 0
        self.failures = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            print("inv %s: FAIL %s" % (self.name, message))


def signed(value):
    return value - (1 << SAMPLE_W) if value >= 1 << (SAMPLE_W - 1) else value


def read_capture(path, lanes):
    """Word indices, token bits and samples (2, words * lanes) of one boundary."""
    indices, tokens, rows = [], [], []
    mask = (1 << SAMPLE_W) - 1
    with open(path) as handle:
        for line in handle:
            index, token, x, y = line.split()
            indices.append(int(index))
            tokens.append(int(token))
            row = []
            for bus in (int(x, 16), int(y, 16)):
                fields = [signed((bus >> (SAMPLE_W * k)) & mask) for k in range(2 * lanes)]
                row.append(np.array(fields[0::2]) + 1j * np.array(fields[1::2]))
            rows.append(row)
    samples = np.zeros((2, len(rows) * lanes), dtype=complex)
    for w, (x, y) in enumerate(rows):
        samples[0, w * lanes:(w + 1) * lanes] = x
        samples[1, w * lanes:(w + 1) * lanes] = y
    return np.array(indices), np.array(tokens), samples


def shifted(ref, shift):
    out = np.zeros_like(ref)
    if shift >= 0:
        out[:, shift:] = ref[:, :ref.shape[1] - shift]
    else:
        out[:, :shift] = ref[:, -shift:]
    return out


def main():
    parser = argparse.ArgumentParser(description="linear invariant of the back-propagation chain")
    parser.add_argument("--case", required=True, help="case base name, without suffix")
    parser.add_argument("--capture", required=True, help="folder with ing.txt and dbp.txt")
    parser.add_argument("--name", required=True)
    args = parser.parse_args()

    with open(args.case + ".json") as handle:
        case = json.load(handle)
    config = inv_model.Config.from_dict(case["config"])
    bound = case["bound"]["min_snr_db"]
    lanes = config.lanes
    check = Checker(args.name)

    ing_index, ing_token, ing = read_capture(os.path.join(args.capture, "ing.txt"), lanes)
    dbp_index, dbp_token, dbp = read_capture(os.path.join(args.capture, "dbp.txt"), lanes)
    ing_words, dbp_words = len(ing_index), len(dbp_index)

    # stream structure
    check.expect(ing_words > 0 and np.array_equal(ing_index, np.arange(ing_words)), "ingress word indices")
    check.expect(dbp_words > 0 and np.array_equal(dbp_index, np.arange(dbp_words)), "section word indices")
    check.expect(ing_words - HELD_WORDS - 1 <= dbp_words <= ing_words - HELD_WORDS + 1,
                 "%d section words for %d ingress words" % (dbp_words, ing_words))
    check.expect(np.all(ing.real > -512) and np.all(ing.imag > -512), "code -512 at the ingress output")
    check.expect(np.all(dbp.real > -512) and np.all(dbp.imag > -512), "code -512 at the section output")
    ing_tokens = np.flatnonzero(ing_token)
    dbp_tokens = np.flatnonzero(dbp_token)
    check.expect(len(ing_tokens) == 1 and len(dbp_tokens) == 1,
                 "tokens at words %s (ingress) and %s (sections), one each expected"
                 % (list(ing_tokens), list(dbp_tokens)))
    if len(ing_tokens) != 1 or len(dbp_tokens) != 1:
        write_result(args.capture, check, 0.0, bound)
        return 1
    token = int(dbp_tokens[0])
    check.expect(token == int(ing_tokens[0]) and token % 2 == 0,
                 "token on ingress word %d and section word %d" % (ing_tokens[0], token))

    # comparison with the ideal filter
    ref = inv_model.reference(ing, config, dbp.shape[1])
    first, last = inv_model.window(config, token + SETTLE_WORDS, dbp_words, ing_words)
    check.expect(last - first >= 8192, "only %d samples to compare" % (last - first))
    ratio, power = inv_model.error_ratio(dbp, ref, first, last)
    snr = inv_model.snr_db(ratio)
    per_pol = [inv_model.snr_db(inv_model.error_ratio(dbp[p:p + 1], ref[p:p + 1], first, last)[0])
               for p in range(2)]
    check.expect(snr >= bound, "SNR %.2f dB below the bound %.2f dB" % (snr, bound))

    # the stated delay must be the best one
    trial = {d: inv_model.error_ratio(dbp, shifted(ref, d), first + DELAY_SEARCH, last - DELAY_SEARCH)[0]
             for d in range(-DELAY_SEARCH, DELAY_SEARCH + 1)}
    best = min(trial, key=trial.get)
    check.expect(best == 0, "best alignment %+d samples from the stated delay of %d" % (best, config.delay()))

    # double precision on the same ingress words, for the report
    model = inv_model.float_chain_output(ing, config)[:, :dbp.shape[1]]
    model_ratio, _ = inv_model.error_ratio(model, ref, first, last)
    rounding_ratio, model_power = inv_model.error_ratio(dbp, model, first, last)
    rounding = rounding_ratio * model_power
    allowed = inv_model.ROUNDING_MARGIN * inv_model.rounding_noise(config)
    check.expect(rounding <= allowed, "error against double precision %.3f LSB^2, allowed %.3f LSB^2"
                 % (rounding, allowed))

    print("inv %s: total dispersion %d ps/nm, %d of 6 sections active, %d samples from word %d"
          % (args.name, config.total_disp(), len(config.active()), last - first, first // lanes))
    print("inv %s: SNR %.2f dB (X %.2f, Y %.2f), bound %.2f dB, double precision %.2f dB, "
          "design against double precision %.2f dB (%.3f LSB^2), signal %.0f LSB^2"
          % (args.name, snr, per_pol[0], per_pol[1], bound, inv_model.snr_db(model_ratio),
             inv_model.snr_db(rounding_ratio), rounding, power))
    with open(os.path.join(args.capture, "summary.json"), "w") as handle:
        json.dump({"name": args.name, "total_disp": config.total_disp(), "active": len(config.active()),
                   "snr_db": snr, "snr_x_db": per_pol[0], "snr_y_db": per_pol[1], "bound_db": bound,
                   "float_snr_db": inv_model.snr_db(model_ratio),
                   "generator_float_snr_db": case["bound"]["float_snr_db"],
                   "rounding_snr_db": inv_model.snr_db(rounding_ratio), "rounding_lsb2": rounding,
                   "rounding_allowed_lsb2": allowed, "samples": last - first}, handle,
                  indent=1)
    write_result(args.capture, check, snr, bound)
    return 1 if check.failures else 0


def write_result(folder, check, snr, bound):
    with open(os.path.join(folder, "result.txt"), "w") as handle:
        handle.write("%d %d %.4f %.4f\n" % (check.checks, check.failures, snr, bound))


if __name__ == "__main__":
    sys.exit(main())
