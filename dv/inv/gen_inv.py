#!/usr/bin/env python3
"""Writes the linear-invariant cases of dv/tests/cases/inv_*.txt into build/cases/inv."""

import glob
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
import channel  # noqa: E402
import coefs  # noqa: E402
import inv_model  # noqa: E402
import waveform as wf  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "inv")

ING_CTRL = 0x0100
ING_SKEW_INT = 0x0140
ING_SKEW_COEF = 0x0180
CD_DISP = 0x0200
CD_TRIM = 0x0204
CD_EDGE = 0x0208
SEC_BASE = 0x0400
SEC_STRIDE = 0x80

# ingress output is in quarter ADC LSB
ING_PER_ADC = 4


def read_case(path):
    case = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                key, value = line.split("=", 1)
                case[key.strip()] = value.strip()
    return case


def numbers(text, kind=float):
    return [kind(v) for v in text.split(",") if v.strip()]


def section_plan(case):
    """Settings of all six sections, bypassed where the case leaves them out."""
    active = numbers(case.get("sections", ""), int)
    disps = numbers(case.get("section_disp", ""), int)
    taps = numbers(case.get("section_taps", ""), int)
    if not len(active) == len(disps) == len(taps):
        raise ValueError("sections, section_disp and section_taps differ in length")
    order = sorted(range(len(active)), key=lambda i: active[i])
    designed = coefs.cascade_sec_coef([coefs.lsco_taps(disps[i], taps[i]) for i in order], [taps[i] for i in order])
    cascade = {active[i]: codes for i, codes in zip(order, designed)}
    plan = []
    for s in range(coefs.SECTIONS):
        if s in active:
            i = active.index(s)
            plan.append({"section": s, "bypass": 0, "disp": disps[i], "taps": taps[i],
                         "codes": cascade[s].tolist()})
        else:
            codes = np.zeros((13, 2), dtype=np.int64)
            codes[0, 0] = coefs.COEF_ONE
            plan.append({"section": s, "bypass": 1, "disp": 0, "taps": 25, "codes": codes.tolist()})
    return plan


def register_writes(case, lanes, plan):
    skew_word, skew_codes = coefs.skew_registers([0.0, 0.0, 0.0, 0.0])
    writes = [(ING_CTRL, 0), (ING_SKEW_INT, skew_word)]
    for lane in range(4):
        for tap in range(coefs.SKEW_TAPS):
            writes.append((ING_SKEW_COEF + 4 * (8 * lane + tap), int(skew_codes[lane, tap]) & 0xFFF))
    writes += [(CD_DISP, int(case["bulk_disp"]) & 0xFFFF),
               (CD_TRIM, int(case.get("trim", 0)) & 0x1F),
               (CD_EDGE, coefs.band_edge(lanes))]
    for entry in plan:
        base = SEC_BASE + SEC_STRIDE * entry["section"]
        writes += [(base + 0x00, entry["bypass"] | (entry["taps"] << 8)),
                   (base + 0x04, entry["disp"] & 0xFFFF),
                   (base + 0x08, 0),
                   (base + 0x0C, 512)]
        for j, word in enumerate(coefs.sec_coef_words(np.array(entry["codes"]))):
            writes.append((base + 0x40 + 4 * j, word))
    return writes


def ingress_estimate(field, rms):
    """Ingress words as the ADC model and a pass-through ingress give them, for the bound only."""
    gain = rms / np.sqrt(np.mean(np.abs(field) ** 2) / 2)
    codes = lambda v: np.clip(np.floor(gain * v + 0.5), -128, 127)  # noqa: E731
    return ING_PER_ADC * (codes(field.real) + 1j * codes(field.imag))


def write_case(name, case):
    lanes = int(case["lanes"])
    words = int(case["words"])
    plan = section_plan(case)
    config = inv_model.Config(lanes, int(case["bulk_disp"]), int(case.get("trim", 0)),
                              coefs.band_edge(lanes), plan)

    # the field carries the summed dispersion, so the compensated output is clean qpsk
    symbols = words * lanes // wf.SPS + 256
    link = channel.LinearChannel("qpsk", config.total_disp(), None, 0.0, 0.0, None, int(case["seed"]))
    base = os.path.join(OUT, name)
    temporary = os.path.join(OUT, ".%s.%d" % (name, os.getpid()))
    channel.write_record(temporary, link, symbols)

    with open(temporary + ".regs", "w") as handle:
        for address, data in register_writes(case, lanes, plan):
            handle.write("1 %04x %08x\n" % (address, data))

    # bound from the double-precision chain of the same settings on the same field
    field, _ = channel.read_record(temporary, "qpsk")
    samples = ingress_estimate(field[:, :words * lanes], float(case["rms"]))
    bound = inv_model.bound(samples, config)

    with open(temporary + ".cfg", "w") as handle:
        handle.write("lanes=%d\nwords=%d\nsamples=%d\n" % (lanes, words, symbols * wf.SPS))
        handle.write("rms=%s\ngap=%s\n" % (case["rms"], case.get("gap", "0")))
    with open(temporary + ".json", "w") as handle:
        json.dump({"config": config.to_dict(), "bound": bound}, handle, indent=1)
    for suffix in (".c64", ".bits", ".regs", ".cfg", ".json"):
        os.replace(temporary + suffix, base + suffix)
    return bound


def main():
    os.makedirs(OUT, exist_ok=True)
    paths = sys.argv[1:] or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "inv_*.txt")))
    for path in paths:
        name = os.path.splitext(os.path.basename(path))[0]
        bound = write_case(name, read_case(path))
        print("wrote %s: double precision %.2f dB, bound %.2f dB" % (
            os.path.join(OUT, name), bound["float_snr_db"], bound["min_snr_db"]))


if __name__ == "__main__":
    main()
