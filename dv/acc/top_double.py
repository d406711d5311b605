#!/usr/bin/env python3
import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import accuracy as acc  # noqa: E402
import double_chain as dc  # noqa: E402
import gen_top  # noqa: E402

acc.LIBRARY = os.path.join(acc.BUILD, "libacc_top.so")
dc.LIBRARY = os.path.join(dc.BUILD, "libdouble_top.so")

RECORDS = os.path.join(acc.BUILD, "top")
CASES = ("top_dd64_p2g", "top_dd64_m2g", "top_q64_walk", "top_q64_jumps")
TRACK_GAIN = 32


class Program:
    """Settings of a loop case before and after its decision-directed step, from the case file."""

    def __init__(self, case):
        self.lanes = int(case["lanes"])
        self.format = case["format"]
        self.words = int(case["words"])
        self.active = int(case.get("sections", 1))
        self.section_disp = gen_top.per_section(case, "section_disp", max(self.active, 1), float)[:self.active]
        self.taps = gen_top.per_section(case, "section_taps", max(self.active, 1), int)
        self.gamma = gen_top.per_section(case, "section_gamma", max(self.active, 1), int)
        self.taylor = gen_top.per_section(case, "taylor", max(self.active, 1), int) if "taylor" in case \
            else [0] * max(self.active, 1)
        self.bulk = int(gen_top.coefs.round_half_up(float(case["disp"]) - sum(self.section_disp)))
        self.mimo_taps = int(case.get("mimo_taps", 15))
        self.cpr_m1 = int(case.get("cpr_win", 7))
        self.r2 = int(case.get("cma_r2", 524288))
        self.mu_shift = int(case.get("mu_shift", 7))
        self.ctrl = int(case.get("ctrl", "0x3E"), 0)
        self.foe_ctrl = int(case.get("foe_ctrl", "0x10404"), 0)
        self.dd_at = int(case.get("dd_at", 0))
        self.dd_mu_shift = int(case.get("dd_mu_shift", self.mu_shift))
        self.dd_foe_ctrl = int(case.get("dd_foe_ctrl", "0x404"), 0)
        self.ctrl_dd = int(case.get("ctrl_dd", "0x7E"), 0)
        self.track_gain = int(case.get("track_gain", TRACK_GAIN))
        self.measure = int(case.get("measure_words", self.words // 4))
        self.rms = float(case["rms"])
        if case.get("mimo_start", "matched") != "matched":
            raise ValueError("only the matched-filter start is programmed")

    def section_codes(self, s):
        return gen_top.coefs.quantize_sec_coef(gen_top.coefs.lsco_taps(self.section_disp[s], self.taps[s]),
                                               self.taps[s])


def mode(ctrl):
    return (ctrl >> 5) & 3


def foe_fields(word):
    return {"LOG2_AVG": word & 15, "GAIN_SHIFT": (word >> 8) & 15, "ACQ": (word >> 16) & 1,
            "TRACK": (word >> 17) & 1}


def run_bit_true(words, program):
    chain = acc.BitTrueChain(program.lanes)
    chain.set(CD_DISP=program.bulk, CD_TRIM=0, CD_EDGE=gen_top.coefs.band_edge(program.lanes),
              MIMO_TAPS=program.mimo_taps, CPR_WIN=program.cpr_m1, FORMAT=acc.wf.FORMATS[program.format]["code"],
              LLR_SCALE=256)
    through = np.zeros((13, 2), dtype=np.int64)
    through[0, 0] = gen_top.coefs.COEF_ONE
    for s in range(gen_top.coefs.SECTIONS):
        if s < program.active:
            chain.section(s, 0, program.taps[s], program.gamma[s], program.section_codes(s), program.taylor[s])
        else:
            chain.section(s, 1, 25, 0, through)
    taps = acc.host_image(15)
    for filter_index, (out, into) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        for j in range(acc.MIMO_TAPS):
            value = taps[out, into, j]
            chain.lib.acc_mimo_tap(chain.handle, filter_index, j, int(gen_top.coefs.round_half_up(value.real)),
                                   int(gen_top.coefs.round_half_up(value.imag)))
    before = foe_fields(program.foe_ctrl)
    chain.set(MIMO_CTRL__INIT_SPIKE=0, MIMO_CTRL__MU_SHIFT=program.mu_shift, CTRL__MIMO_MODE=mode(program.ctrl),
              CTRL__FOE_EN=(program.ctrl >> 3) & 1, CTRL__CPR_EN=(program.ctrl >> 4) & 1, CTRL__LLR_EN=1,
              FOE_CTRL__ACQ=before["ACQ"], FOE_CTRL__TRACK=before["TRACK"], FOE_CTRL__LOG2_AVG=before["LOG2_AVG"],
              FOE_CTRL__GAIN_SHIFT=before["GAIN_SHIFT"], FOE_TRACK__GAIN=program.track_gain)
    chain.lib.acc_set_r2(chain.handle, program.r2)
    chain.lib.acc_mimo_init(chain.handle)
    chain.lib.acc_foe_write(chain.handle, 0)
    chain.lib.acc_commit_now(chain.handle)

    first = chain.run(words[:program.dd_at])
    after = foe_fields(program.dd_foe_ctrl)
    chain.set(MIMO_CTRL__MU_SHIFT=program.dd_mu_shift, CTRL__MIMO_MODE=mode(program.ctrl_dd),
              FOE_CTRL__ACQ=after["ACQ"], FOE_CTRL__TRACK=after["TRACK"], FOE_CTRL__LOG2_AVG=after["LOG2_AVG"],
              FOE_CTRL__GAIN_SHIFT=after["GAIN_SHIFT"])
    return np.concatenate([first, chain.run(words[program.dd_at:])], axis=1), chain.events()["counted_slips"]


def run_double(words, program):
    lanes = program.lanes
    sections = [(program.gamma[s], gen_top.coefs.lsco_taps(program.section_disp[s], program.taps[s]),
                 program.taps[s]) for s in range(program.active)]
    if any(program.taylor[:program.active]) and not all(program.taylor[:program.active]):
        raise ValueError("the double chain takes one rotation order for every section")
    samples = dc.front_end(words, lanes, program.bulk, sections, bool(program.taylor[0]),
                           edge=gen_top.coefs.band_edge(lanes))
    chain = dc.DoubleChain(lanes)
    before = foe_fields(program.foe_ctrl)
    chain.set(MIMO_TAPS=program.mimo_taps, CPR_WIN=program.cpr_m1, FORMAT=acc.wf.FORMATS[program.format]["code"],
              MIMO_MODE=mode(program.ctrl), MU_SHIFT=program.mu_shift, CMA_R2=program.r2,
              FOE_EN=(program.ctrl >> 3) & 1, CPR_EN=(program.ctrl >> 4) & 1, TRACK_GAIN=program.track_gain,
              FOE_FREQ=0, **before)
    chain.taps(acc.host_image(15))
    total = dc.equalizer_words(len(words))
    switch = dc.equalizer_words(program.dd_at)
    first = chain.run(samples[:, :switch * lanes])
    chain.set(MU_SHIFT=program.dd_mu_shift, MIMO_MODE=mode(program.ctrl_dd), **foe_fields(program.dd_foe_ctrl))
    return np.concatenate([first, chain.run(samples[:, switch * lanes:total * lanes])], axis=1), chain.slips()


def figures(symbols, bits, fmt, first, last):
    """SNR, symbol errors on the fixed grid, symbols and quarter turns over sent symbols first to last."""
    margin = acc.ALIGN_MARGIN
    start = max(0, first - margin)
    aligned, sent_bits, covered = acc.align_bit_true(symbols[:, start:], bits[:, start:], fmt)
    if covered < last - start:
        return None
    keep = slice(first - start, last - start)
    grid = acc.wf.FORMATS[fmt]["grid"]
    scale = np.sqrt(acc.wf.mean_energy(fmt))
    levels = 1 << (acc.wf.FORMATS[fmt]["bits_per_axis"] - 1)
    errors = 0
    fitted = 0
    count = 0
    turns = 0
    scales = []
    for p in range(2):
        z = aligned[p, keep]
        sent = np.round(acc.wf.map_bits(sent_bits[p, keep], fmt) * scale)
        turn = acc.fc.block_turns(z, sent, acc.fc.TURN_BLOCK)
        turns += int(np.count_nonzero(np.diff(turn)))
        z = z * (1j) ** (-np.repeat(turn, acc.fc.TURN_BLOCK)[:len(z)])

        def decide(v):
            return 2 * np.clip(np.floor(v / grid / 2), -levels, levels - 1) + 1

        errors += int(np.count_nonzero((decide(z.real) != sent.real) | (decide(z.imag) != sent.imag)))
        count += len(z)

        # the same decisions at the fitted output scale, which tells a scale error from noise
        scaled = z * grid * np.vdot(sent, sent).real / abs(np.vdot(sent, z))
        fitted += int(np.count_nonzero((decide(scaled.real) != sent.real) | (decide(scaled.imag) != sent.imag)))
        scales.append(abs(np.vdot(sent, z)) / np.vdot(sent, sent).real / grid)
    snr = acc.fc.measure(aligned[:, keep], sent_bits[:, keep], fmt, guard=0).snr_db
    return snr, errors, count, turns, fitted, scales


def run_case(name):
    begin = time.time()
    case = gen_top.read_case(os.path.join(ROOT, "dv", "tests", "cases", name + ".txt"))
    program = Program(case)
    base = os.path.join(RECORDS, name)
    symbols = program.words * program.lanes // acc.wf.SPS + gen_top.SPARE_SYMBOLS
    link = gen_top.ProfiledChannel(gen_top.phase_profile(case), np.deg2rad(float(case.get("carrier_deg", 0.0))),
                                   program.format, float(case["disp"]), float(case["snr_db"]),
                                   float(case["offset_hz"]), float(case.get("linewidth_hz", 0.0)),
                                   gen_top.jones_matrix(case), int(case["seed"]))
    acc.channel.write_record(base, link, symbols)
    field, bits = acc.channel.read_record(base, program.format)

    # the ideal ADC of the float figure of the case, at the symbol-aligned phase
    gain = program.rms / np.sqrt(np.mean(np.abs(field) ** 2) / 2)

    def part(v):
        return np.clip(np.floor(gain * v + 0.5), -128, 127)

    codes = part(field.real) + 1j * part(field.imag)
    words = acc.adc_words(codes, program.lanes)[:program.words]
    per_word = program.lanes // acc.wf.SPS
    first = (program.words - program.measure - gen_top.TAIL_WORDS) * per_word
    last = (program.words - gen_top.TAIL_WORDS) * per_word

    result = {"name": name, "limit_ser": int(case["max_ser_ppm"]), "limit_snr": int(case["min_snr_db10"]) / 10.0}
    for chain_name, runner in (("bit_true", run_bit_true), ("double", run_double)):
        out, counted = runner(words, program)
        result[chain_name] = figures(out, bits, program.format, first, last)
        result["counted_" + chain_name] = counted
    result["seconds"] = time.time() - begin
    return result


def main():
    parser = argparse.ArgumentParser(description="bit-true and double chains on the records of top-level cases")
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=os.path.join(acc.BUILD, "top_double.txt"))
    args = parser.parse_args()

    os.makedirs(RECORDS, exist_ok=True)
    acc.build_library()
    dc.build_library()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_case, args.cases))

    lines = ["%-16s %-9s %8s %8s %8s %9s %13s %9s %6s %8s  %s" % (
        "case", "chain", "snr_dB", "errors", "symbols", "ser_ppm", "scale", "fit_ppm", "turns", "counted", "limits")]
    for result in results:
        for chain_name in ("bit_true", "double"):
            figure = result[chain_name]
            if figure is None:
                lines.append("%-16s %-9s no alignment" % (result["name"], chain_name))
                continue
            snr, errors, count, turns, fitted, scale = figure
            lines.append("%-16s %-9s %8.2f %8d %8d %9.0f %6.4f/%6.4f %9.0f %6d %8d  %.1f dB, %d ppm" % (
                result["name"], chain_name.replace("_", "-"), snr, errors, count, 1e6 * errors / count, *scale,
                1e6 * fitted / count, turns, result["counted_" + chain_name], result["limit_snr"],
                result["limit_ser"]))
    lines.append("ideal 8-bit ADC at the symbol-aligned phase, IQ adaptation and timing loop off, "
                 "run time %.0f s" % max(r["seconds"] for r in results))
    text = "\n".join(lines)
    print(text)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
