#!/usr/bin/env python3
"""SNR of the design and the bit-true model beside the double-precision chain on the same record."""

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import channel  # noqa: E402
import float_chain as fc  # noqa: E402
import gen_top  # noqa: E402

RESULT = re.compile(r"^result (\S+): design SNR (\S+) dB, BER (\d+)/(\d+); model SNR (\S+) dB, BER (\d+)/(\d+)")


def float_snr(name):
    case = gen_top.read_case(os.path.join(ROOT, "dv", "tests", "cases", name + ".txt"))
    base = os.path.join(ROOT, "build", "cases", "top", name)
    field, bits = channel.read_record(base, case["format"])
    settings = fc.Settings(case["format"], lanes=int(case["lanes"]), bulk_disp=float(case["disp"]))
    return fc.run(field, bits, settings).snr_db


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    rows = []
    status = 0
    for name in args.names:
        path = os.path.join(args.logs, name, "sim.log")
        if not os.path.exists(path):
            print("%s: no log" % name)
            status = 1
            continue
        found = None
        with open(path) as handle:
            for line in handle:
                match = RESULT.match(line)
                if match:
                    found = match
        if found is None:
            continue
        try:
            reference = float_snr(name)
        except (OSError, KeyError, ValueError) as error:
            print("%s: double-precision run failed: %s" % (name, error))
            status = 1
            continue
        rows.append((name, float(found.group(2)), int(found.group(3)), int(found.group(4)),
                     float(found.group(5)), reference))

    if rows:
        print("%-24s %12s %14s %12s %16s" % ("test", "design (dB)", "design BER", "model (dB)",
                                              "double (dB)"))
        for name, design, errors, bits, model, reference in rows:
            print("%-24s %12.2f %14s %12.2f %16.2f" % (name, design, "%d/%d" % (errors, bits), model,
                                                        reference))
        print("design and model over the measured words, double precision over the whole record "
              "without the ADC impairments")
    return status


if __name__ == "__main__":
    sys.exit(main())
