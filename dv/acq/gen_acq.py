#!/usr/bin/env python3
"""Writes the acquisition cases of dv/tests/cases/acq_*.txt into build/cases/acq."""

import argparse
import glob
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
sys.path.insert(0, os.path.join(ROOT, "dv", "regs"))
import channel  # noqa: E402
import check_regmap  # noqa: E402
import coefs  # noqa: E402
import gen_top  # noqa: E402
import waveform as wf  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "acq")

STALL_CLOCKS = 0x001C
ING_LOS = 0x0108
SEQ_TR_ERR_MAX = 0x0D20
SCAN_CTRL = 0x0240
SCAN_STEP = 0x0244
MIMO_SING = 0x080C
PMON_SNR_MIN = 0x0C14

SUFFIXES = (".c64", ".bits", ".regs", ".cfg")

# keys handed to the testbench as they are
PASSED_KEYS = ("measure_words", "target_clocks", "locks", "est_tolerance", "ber_max_ppm", "new_secsum",
               "commit_after", "host_commit", "reacq_max")

# RW settings of a case without a host commit, each written only where the case gives it
RESET_PLAN_KEYS = (
    ("stall_clocks", STALL_CLOCKS, lambda case: int(case["stall_clocks"], 0)),
    ("scan_log2_blocks", SCAN_CTRL, lambda case: int(case["scan_log2_blocks"]) << 8),
    ("scan_coarse", SCAN_STEP, lambda case: int(case["scan_coarse"]) | (int(case.get("scan_fine", 25)) << 16)),
    ("tr_err_max", SEQ_TR_ERR_MAX, lambda case: int(case["tr_err_max"], 0)),
    ("cpr_slip", gen_top.CPR_SLIP, lambda case: int(case["cpr_slip"], 0)),
    ("snr_min", PMON_SNR_MIN, lambda case: int(case["snr_min"], 0)),
    ("mimo_sing", MIMO_SING, lambda case: int(case["mimo_sing"], 0)),
    ("mu_shift", gen_top.MIMO_CTRL, lambda case: int(case["mu_shift"]) | (1 << 9)),
)


def rw_masks():
    """Bits of the RW fields of each register whose other fields are all WO, from the register tables."""
    text = open(os.path.join(ROOT, "doc", "interface.rst"), encoding="utf-8").read()
    masks = {}
    for rows in check_regmap.list_tables(text):
        if not rows or rows[0][:2] != ["Address", "Name"] or "Type" not in rows[0]:
            continue
        header = rows[0]
        address = None
        for row in rows[1:]:
            cells = dict(zip(header, row + [""] * (len(header) - len(row))))
            if cells["Address"]:
                address, extra = check_regmap.parse_address(cells["Address"])
                masks[address] = None if extra else 0
            field = check_regmap.mask_of(cells["Bits"])
            if masks.get(address) is None:
                continue
            if cells["Type"] == "RW" and field:
                masks[address] |= field[0]
            elif cells["Type"] != "WO":
                masks[address] = None
    return masks


def reset_plan(case):
    """RW writes only, so that the shadow bank keeps its reset values and no commit is needed."""
    masks = rw_masks()
    writes = []
    for key, address, value in RESET_PLAN_KEYS:
        if key not in case:
            continue
        data = value(case)
        # a bit outside the RW fields would reach a shadow or sequencer field
        if not masks.get(address) or data & ~masks[address]:
            raise ValueError("%s: register %04x is no RW register or %08x sets other bits" % (key, address, data))
        writes.append((address, data))
    return writes


def register_plan(case, lanes):
    """Set-up writes before AUTO is set, and the writes of a later host commit."""
    if not int(case.get("host_commit", 1)):
        return reset_plan(case), []
    active = int(case.get("sections", 0))
    section_disp = float(case.get("section_disp", 0.0))
    taps = int(case.get("section_taps", 25))
    skew_word, skew_codes = coefs.skew_registers(gen_top.floats(case.get("skew", "0,0,0,0")))

    first = [(gen_top.ING_CTRL, 1 | 2 | 4 | (10 << 4) | (12 << 8) | (int(case.get("clip_freeze", 4)) << 16)),
             (gen_top.ING_SKEW_INT, skew_word)]
    for lane in range(4):
        for tap in range(coefs.SKEW_TAPS):
            first.append((gen_top.ING_SKEW_COEF + 4 * (8 * lane + tap), int(skew_codes[lane, tap]) & 0xFFF))
    first += [(gen_top.CD_TRIM, 0),
              (gen_top.CD_EDGE, coefs.band_edge(lanes)),
              (gen_top.TR_GAIN, 5 | (12 << 8))]
    for section in range(coefs.SECTIONS):
        if section < active:
            first += gen_top.section_writes(section, section_disp, taps, 0, False)
        else:
            first += gen_top.section_writes(section, 0.0, 25, 0, True)
    first += [(gen_top.MIMO_TAPS, 15),
              (gen_top.MIMO_CTRL, int(case.get("mu_shift", 9)) | (1 << 9)),
              (gen_top.MIMO_CMA_R2, int(case.get("cma_r2", 524288))),
              (gen_top.FOE_CTRL, int(case.get("foe_log2_avg", 4)) | (4 << 8) | (1 << 16)),
              (gen_top.CPR_WIN, 7),
              (gen_top.FORMAT, wf.FORMATS[case["format"]]["code"]),
              (gen_top.LLR_SCALE, 256),
              (SCAN_CTRL, int(case.get("scan_log2_blocks", 7)) << 8),
              (SCAN_STEP, int(case.get("scan_coarse", 150)) | (int(case.get("scan_fine", 25)) << 16))]
    if "start_format" in case:
        first.append((gen_top.FORMAT, wf.FORMATS[case["start_format"]]["code"]))
    if "tr_err_max" in case:
        first.append((SEQ_TR_ERR_MAX, int(case["tr_err_max"], 0)))
    if "los_words" in case:
        first.append((ING_LOS, 0x100 | (int(case["los_words"]) << 16)))

    # a later commit: the format of the record, or one section more
    second = []
    if "start_format" in case:
        second.append((gen_top.FORMAT, wf.FORMATS[case["format"]]["code"]))
    if int(case.get("add_section", 0)):
        second += gen_top.section_writes(active, section_disp, taps, 0, False)
    return first, second


def up_to_date(base, case_path):
    inputs = [case_path, __file__, channel.__file__, wf.__file__, coefs.__file__]
    newest_input = max(os.path.getmtime(path) for path in inputs)
    try:
        return all(os.path.getmtime(base + suffix) > newest_input for suffix in SUFFIXES)
    except OSError:
        return False


def write_case(name, case, case_path):
    base = os.path.join(OUT, name)
    # a long record takes about half a minute, so one that is newer than its inputs is kept
    if up_to_date(base, case_path):
        return False

    lanes = int(case["lanes"])
    words = int(case["words"])
    fmt = case["format"]
    symbols = words * lanes // wf.SPS + gen_top.SPARE_SYMBOLS
    jones = wf.rotation_matrix(np.random.default_rng(int(case["jones_seed"])))
    link = channel.LinearChannel(fmt, float(case["disp"]), float(case["snr_db"]), float(case["offset_hz"]),
                                 float(case.get("linewidth_hz", 0.0)), jones, int(case["seed"]))
    temporary = os.path.join(OUT, ".%s.%d" % (name, os.getpid()))
    channel.write_record(temporary, link, symbols)

    first, second = register_plan(case, lanes)
    with open(temporary + ".regs", "w") as handle:
        for phase, writes in ((1, first), (2, second)):
            for address, data in writes:
                handle.write("%d %04x %08x\n" % (phase, address, data))

    with open(temporary + ".cfg", "w") as handle:
        handle.write("lanes=%d\nwords=%d\nsamples=%d\n" % (lanes, words, symbols * wf.SPS))
        handle.write("format=%d\nbits_per_symbol=%d\n" % (wf.FORMATS[fmt]["code"],
                                                          2 * wf.FORMATS[fmt]["bits_per_axis"]))
        handle.write("rms=%s\nlink=%d\n" % (case.get("rms", "32"), int(round(float(case["disp"])))))
        for index, value in enumerate(gen_top.floats(case.get("skew", "0,0,0,0"))):
            handle.write("skew%d=%r\n" % (index, value))
        for index, value in enumerate(gen_top.floats(case.get("dc", "0,0,0,0"))):
            handle.write("dc%d=%r\n" % (index, value))
        for pol, value in enumerate(gen_top.floats(case.get("q_gain", "1,1"))):
            handle.write("q_gain%d=%r\n" % (pol, value))
        for pol, value in enumerate(gen_top.floats(case.get("q_phase_deg", "0,0"))):
            handle.write("q_phase%d=%.12g\n" % (pol, np.deg2rad(value)))
        handle.write("clip_gain=%s\n" % case.get("clip_gain", "1"))
        for key in PASSED_KEYS:
            if key in case:
                handle.write("%s=%s\n" % (key, case[key]))
        # bursts are start:words:gain, a gain of 0 silences the input
        for index, burst in enumerate(b for b in case.get("bursts", "").split(",") if b):
            start, length, gain = burst.split(":")
            handle.write("burst%d_start=%s\nburst%d_words=%s\nburst%d_gain=%s\n" %
                         (index, start, index, length, index, gain))
    for suffix in SUFFIXES:
        os.replace(temporary + suffix, base + suffix)
    return True


def main():
    parser = argparse.ArgumentParser(description="acquisition cases")
    parser.add_argument("--long", action="store_true", help="also write the long LANES = 256 records")
    parser.add_argument("cases", nargs="*", help="case files, default every dv/tests/cases/acq_*.txt")
    args = parser.parse_args()

    os.makedirs(OUT, exist_ok=True)
    paths = args.cases or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "acq_*.txt")))
    for path in paths:
        name = os.path.splitext(os.path.basename(path))[0]
        case = gen_top.read_case(path)
        if int(case.get("long", 0)) and not args.long and not args.cases:
            continue
        if write_case(name, case, path):
            print("wrote %s" % os.path.join(OUT, name))


if __name__ == "__main__":
    main()
