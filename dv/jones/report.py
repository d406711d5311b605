#!/usr/bin/env python3
"""Table of the top-level Jones tests from their logs; exit status 1 when a rotation misses or a test fails."""

import os
import re
import sys

LINE = re.compile(r"^jones (\S+): reference SNR (\S+) dB, rotated SNR (\S+) dB, change (\S+) dB, limit (\S+) dB")


def main():
    build, test_list = sys.argv[1], sys.argv[2]
    with open(test_list) as handle:
        names = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    rows = ["%-16s %10s %10s %10s  %s" % ("test", "ref_dB", "rot_dB", "change_dB", "result")]
    passed = True
    for name in names:
        log = os.path.join(build, name, "sim.log")
        figures = None
        text = ""
        if os.path.exists(log):
            with open(log, errors="replace") as handle:
                text = handle.read()
            for line in text.splitlines():
                match = LINE.match(line)
                if match and match.group(1) == name:
                    figures = [float(value) for value in match.groups()[1:]]
        test_passed = re.search(r"^PASS %s checks=[1-9]" % re.escape(name), text, re.M) is not None
        if figures is None:
            passed = False
            rows.append("%-16s %10s %10s %10s  FAIL, no figures in the log" % (name, "-", "-", "-"))
            continue
        reference, rotated, change, limit = figures
        within = abs(change) < limit
        if not within:
            verdict = "FAIL, change of %.2f dB or more" % limit
        elif not test_passed:
            verdict = "FAIL, the test failed another check"
        else:
            verdict = "PASS"
        passed &= within and test_passed
        rows.append("%-16s %10.3f %10.3f %10.3f  %s" % (name, reference, rotated, change, verdict))
    print("\n".join(rows))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
