#!/usr/bin/env python3
import argparse
import ctypes
import os
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor

# rows run in parallel processes, so each keeps to one thread
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
import channel  # noqa: E402
import coefs  # noqa: E402
import float_chain as fc  # noqa: E402
import waveform as wf  # noqa: E402

BUILD = os.path.join(ROOT, "build", "acc")
LIBRARY = os.path.join(BUILD, "libacc.so")
MODEL_FILES = ("ldbm_common.c", "ldbm_fft.c", "ldbm_cd.c", "ldbm_dbp.c", "ldbm_ingress.c", "ldbm_cpr.c",
               "ldbm_output.c", "ldbm_foe.c", "ldbm_mimo.c", "ldbm_chain.c", "ldbm_timing.c")
SOURCES = [os.path.join(HERE, "acc_chain.c")] + [os.path.join(ROOT, "dv", "model", name) for name in MODEL_FILES]
HEADERS = [os.path.join(ROOT, "dv", "model", "ldbm.h")]

TARGET_DB = 0.3
FORMATS = ("qpsk", "16qam", "64qam")
SNRS = (10.0, 15.0, 20.0)
ADC_LIMIT = 127
MIMO_ONE = 8192
MIMO_TAPS = 15
CPR_M1 = 7
R2_LIMIT = (1 << 20) - 1

FOE_AVERAGE_SYMBOLS = 1 << 15

# program of the bit-true chain, in symbols from the first word
TRACK_FROM = 3 << 15
MEASURE_FROM = 3 << 16

# the bit-true output ends a few words before the record
TAIL_SYMBOLS = 2048

# polarizations and delays are found from here on, because the mapping may change during acquisition
ALIGN_MARGIN = 4096


def build_library():
    newest = max(os.path.getmtime(path) for path in SOURCES + HEADERS)
    if os.path.exists(LIBRARY) and os.path.getmtime(LIBRARY) >= newest:
        return
    os.makedirs(BUILD, exist_ok=True)
    # built under a temporary name, because parallel runs may load the library
    temporary = "%s.%d" % (LIBRARY, os.getpid())
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", temporary] + SOURCES + ["-lm"], check=True)
    os.replace(temporary, LIBRARY)


class BitTrueChain:
    def __init__(self, lanes):
        lib = ctypes.CDLL(LIBRARY)
        lib.acc_new.restype = ctypes.c_void_p
        lib.acc_new.argtypes = [ctypes.c_int]
        lib.acc_free.argtypes = [ctypes.c_void_p]
        lib.acc_set.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.c_int]
        lib.acc_set_r2.argtypes = [ctypes.c_void_p, ctypes.c_uint]
        lib.acc_section.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 5 + [ctypes.c_void_p] * 2
        lib.acc_mimo_tap.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 4
        lib.acc_mimo_init.argtypes = [ctypes.c_void_p]
        lib.acc_foe_write.argtypes = [ctypes.c_void_p, ctypes.c_int]
        lib.acc_commit_now.argtypes = [ctypes.c_void_p]
        lib.acc_events.restype = ctypes.c_long
        lib.acc_events.argtypes = [ctypes.c_void_p, ctypes.c_int]
        lib.acc_run.restype = ctypes.c_long
        lib.acc_run.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.c_long, ctypes.c_void_p, ctypes.c_long]
        self.lib = lib
        self.lanes = lanes
        self.handle = lib.acc_new(lanes)
        if not self.handle:
            raise ValueError("no chain at LANES = %d" % lanes)

    def __del__(self):
        if getattr(self, "handle", None):
            self.lib.acc_free(self.handle)

    def set(self, **fields):
        for name, value in fields.items():
            if self.lib.acc_set(self.handle, name.replace("__", ".").encode(), int(value)) != 0:
                raise KeyError(name)

    def events(self):
        """Restarts, centering shifts and the slips that the chain's own counters hold."""
        counts = [self.lib.acc_events(self.handle, which) for which in range(5)]
        return {"restarts": counts[0], "shifts": counts[1] + counts[2], "counted_slips": counts[3] + counts[4]}

    def section(self, index, bypass, taps, gamma, codes):
        real = np.ascontiguousarray(codes[:, 0], dtype=np.int32)
        imag = np.ascontiguousarray(codes[:, 1], dtype=np.int32)
        self.lib.acc_section(self.handle, index, bypass, 0, taps, gamma, real.ctypes.data, imag.ctypes.data)

    def run(self, codes):
        """ADC words (words, 4, LANES) int8 to CPR output symbols (2, symbols), MIMO output units."""
        words = codes.shape[0]
        syms = self.lanes // 2
        out = np.zeros((words, 2, syms, 2), dtype=np.int16)
        codes = np.ascontiguousarray(codes, dtype=np.int8)
        produced = self.lib.acc_run(self.handle, codes.ctypes.data, words, out.ctypes.data, words)
        if produced < 0:
            raise RuntimeError("more output words than input words")
        out = out[:produced].astype(float)
        return (out[..., 0] + 1j * out[..., 1]).transpose(1, 0, 2).reshape(2, -1)


def adc_codes(field, rms=fc.ADC_RMS):
    """8-bit codes of both polarizations at rms codes per part, as complex values."""
    gain = rms / np.sqrt(np.mean(np.abs(field) ** 2) / 2)

    def part(v):
        return np.clip(np.floor(gain * v + 0.5), -ADC_LIMIT - 1, ADC_LIMIT)

    return part(field.real) + 1j * part(field.imag)


def adc_words(codes, lanes):
    words = codes.shape[1] // lanes
    parts = np.stack([codes[0].real, codes[0].imag, codes[1].real, codes[1].imag])[:, :words * lanes]
    return parts.reshape(4, words, lanes).transpose(1, 0, 2).astype(np.int8)


def cma_r2(fmt, snr_db):
    """R2 at which CMA settles with the total output power at the nominal constellation power."""
    nominal = wf.FORMATS[fmt]["grid"] ** 2 * wf.mean_energy(fmt)
    snr = wf.undb(snr_db)
    signal = nominal * snr / (1 + snr)
    noise = nominal / (1 + snr)
    fourth = fc.cma_radius(fmt) * signal ** 2 + 4 * signal * noise + 2 * noise ** 2
    return int(min(R2_LIMIT, round(fourth / nominal)))


class Section:
    """One section of the float plan, the others bypassed."""

    def __init__(self, disp, taps, gamma):
        self.sections = 1
        self.disp = disp
        self.taps = taps
        self.gamma = gamma
        self.gamma_real = np.array([float(gamma)])
        self.half_taps = [coefs.lsco_taps(disp, taps)]
        self.codes = coefs.quantize_sec_coef(self.half_taps[0], taps)


def program_bit_true(chain, args, fmt, snr_db, plan, taps=None):
    lanes = args.lanes
    chain.set(CD_DISP=bulk_disp(args, plan), CD_TRIM=0, CD_EDGE=coefs.band_edge(lanes), MIMO_TAPS=MIMO_TAPS,
              CPR_WIN=CPR_M1, FORMAT=wf.FORMATS[fmt]["code"], LLR_SCALE=256)
    through = np.zeros((13, 2), dtype=np.int64)
    through[0, 0] = coefs.COEF_ONE
    for s in range(coefs.SECTIONS):
        if plan is not None and s == 0:
            chain.section(s, 0, plan.taps, plan.gamma, plan.codes)
        else:
            chain.section(s, 1, 25, 0, through)

    # the equalizer starts from the matched filter, as the float chain does
    if taps is None:
        taps = np.zeros((2, 2, MIMO_TAPS))
        taps[0, 0] = taps[1, 1] = fc.matched_taps(MIMO_TAPS) * MIMO_ONE
    for filter_index, (out, into) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        for j in range(MIMO_TAPS):
            value = taps[out, into, j]
            chain.lib.acc_mimo_tap(chain.handle, filter_index, j, int(coefs.round_half_up(value.real)),
                                   int(coefs.round_half_up(value.imag)))
    chain.set(MIMO_CTRL__INIT_SPIKE=0, MIMO_CTRL__MU_SHIFT=args.cma_shift, CTRL__MIMO_MODE=1, CTRL__FOE_EN=1,
              CTRL__CPR_EN=1, CTRL__LLR_EN=1, FOE_CTRL__ACQ=1,
              FOE_CTRL__LOG2_AVG=int(np.log2(FOE_AVERAGE_SYMBOLS * 2 // lanes)), FOE_CTRL__GAIN_SHIFT=2)
    chain.lib.acc_set_r2(chain.handle, cma_r2(fmt, snr_db))
    chain.lib.acc_mimo_init(chain.handle)
    chain.lib.acc_foe_write(chain.handle, 0)
    chain.lib.acc_commit_now(chain.handle)


def bulk_disp(args, plan):
    return int(coefs.round_half_up(args.disp - (plan.disp if plan else 0.0)))


def run_bit_true(codes, args, fmt, snr_db, plan, taps=None):
    chain = BitTrueChain(args.lanes)
    program_bit_true(chain, args, fmt, snr_db, plan, taps)
    if args.foe_known:
        # the known offset in FOE_FREQ, and a tracking gain too small to move it
        chain.lib.acc_foe_write(chain.handle, int(round(args.offset / wf.BAUD * (1 << 24))))
        chain.set(FOE_CTRL__ACQ=0, FOE_CTRL__GAIN_SHIFT=15)
    if taps is not None:
        chain.set(CTRL__MIMO_MODE=0)
    words = adc_words(codes, args.lanes)
    switch = TRACK_FROM // (args.lanes // 2)
    blind = chain.run(words[:switch])
    chain.set(MIMO_CTRL__MU_SHIFT=args.track_shift, FOE_CTRL__ACQ=0)
    if taps is None:
        chain.set(CTRL__MIMO_MODE=args.track_mode)
    symbols = np.concatenate([blind, chain.run(words[switch:])], axis=1)
    return symbols, chain.events()


def held_taps(taps, codes, fmt):
    """Taps of the float chain in the units of the MIMO page, scaled for the nominal output power."""
    samples = 4.0 * codes
    rms = np.sqrt(np.mean(np.abs(samples) ** 2))
    out = np.einsum("pjt,jkt->pk", taps, fc.mimo_windows(samples / rms, MIMO_TAPS))
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    return taps * MIMO_ONE * grid / (4 * rms * np.sqrt(np.mean(np.abs(out) ** 2)))


def align_bit_true(symbols, bits, fmt):
    """Output turned into sent order and index, and the number of sent symbols it covers."""
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    order, lags = fc.align(symbols / grid, wf.map_bits(bits, fmt))
    rolled = np.array([np.roll(symbols[p], -lags[p]) for p in range(2)])
    return rolled, bits[list(order)], symbols.shape[1] - max(lags)


def run_float(codes, bits, args, fmt, plan, start, stop):
    """Float chain on the measured symbols and a guard on either side of them."""
    first = start - args.guard
    last = stop + args.guard
    settings = fc.Settings(fmt, lanes=args.lanes, bulk_disp=float(bulk_disp(args, plan)), plan=plan, taylor=1,
                           mimo_taps=MIMO_TAPS, cpr_groups=CPR_M1 + 1)
    return fc.run(4.0 * codes[:, wf.SPS * first:wf.SPS * last], bits[:, first:last], settings, lsb_per_unit=1.0,
                  guard=args.guard)


def run_row(job):
    fmt, snr_db, args = job
    begin = time.time()
    seed = args.seed + 10 * FORMATS.index(fmt) + int(snr_db)
    jones = wf.rotation_matrix(np.random.default_rng(seed + 7))
    link = channel.LinearChannel(fmt, args.disp, snr_db, args.offset, args.linewidth, jones, seed)
    field, _, bits = link.record(args.symbols)
    codes = adc_codes(field)
    plan = Section(args.section_disp, args.section_taps, args.section_gamma) if args.sections else None

    start, stop = MEASURE_FROM, args.symbols - TAIL_SYMBOLS
    reference = run_float(codes, bits, args, fmt, plan, start, stop)
    taps = held_taps(reference.taps, codes, fmt) if args.held_taps else None

    symbols, events = run_bit_true(codes, args, fmt, snr_db, plan, taps)
    aligned, sent_bits, covered = align_bit_true(symbols[:, start - ALIGN_MARGIN:], bits[:, start - ALIGN_MARGIN:], fmt)
    if covered < stop - start + ALIGN_MARGIN:
        raise RuntimeError("the bit-true chain delivered %d symbols, %d are measured" % (
            covered + start - ALIGN_MARGIN, stop))
    measured = slice(ALIGN_MARGIN, stop - start + ALIGN_MARGIN)
    bit_true = fc.measure(aligned[:, measured], sent_bits[:, measured], fmt, guard=0)
    return {"format": fmt, "snr": snr_db, "bit_true": bit_true.snr_db, "float": reference.snr_db,
            "slips_bit_true": bit_true.slips, "slips_float": reference.slips, "symbols": stop - start,
            "seconds": time.time() - begin, **events}


def table(rows, args, seconds):
    lines = ["%-7s %8s %10s %10s %8s %12s %10s %10s %8s  %s" % (
        "format", "snr_dB", "bit_dB", "float_dB", "diff_dB", "slips_bit", "slips_fl", "cnt_slip", "shifts",
        "result")]
    for row in rows:
        difference = row["float"] - row["bit_true"]
        verdict = "PASS" if difference <= TARGET_DB else "FAIL"
        if row["slips_bit_true"] or row["slips_float"]:
            verdict += " slips"
        row["pass"] = difference <= TARGET_DB
        lines.append("%-7s %8.1f %10.3f %10.3f %8.3f %12d %10d %10d %8d  %s" % (
            row["format"], row["snr"], row["bit_true"], row["float"], difference, row["slips_bit_true"],
            row["slips_float"], row["counted_slips"], row["shifts"] + row["restarts"], verdict))
    lines.append("target: float minus bit-true effective SNR at most %.1f dB" % TARGET_DB)
    lines.append("LANES %d, %d symbols per polarization, measured on sent symbols %d to %d, link %.0f ps/nm, "
                 "%s, LO offset %.3g Hz, linewidth %.3g Hz, seed %d" % (
                     args.lanes, args.symbols, MEASURE_FROM, MEASURE_FROM + rows[0]["symbols"], args.disp,
                     "one section of %.0f ps/nm with %d taps and SEC_GAMMA %d" % (
                         args.section_disp, args.section_taps, args.section_gamma) if args.sections
                     else "sections bypassed", args.offset, args.linewidth, args.seed))
    if args.foe_known:
        lines.append("FOE_FREQ held at the link's offset")
    if args.held_taps:
        lines.append("bit-true equalizer held at the float chain's final taps, run time %.0f s" % seconds)
    else:
        step = "decision-directed" if args.track_mode == 3 else "CMA"
        lines.append("MU_SHIFT %d for CMA, %d for %s from symbol %d, run time %.0f s" % (
            args.cma_shift, args.track_shift, step, TRACK_FROM, seconds))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="effective SNR of the bit-true chain against the float chain")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--formats", default=",".join(FORMATS))
    parser.add_argument("--snrs", default=",".join("%g" % s for s in SNRS))
    parser.add_argument("--symbols", type=int, default=1 << 19)
    parser.add_argument("--guard", type=int, default=256)
    parser.add_argument("--disp", type=float, default=1200.0, help="link dispersion, register sign, ps/nm")
    parser.add_argument("--sections", type=int, default=1, choices=(0, 1), help="section 0 on or all bypassed")
    parser.add_argument("--section-disp", type=float, default=120.0)
    parser.add_argument("--section-taps", type=int, default=25)
    parser.add_argument("--section-gamma", type=int, default=200)
    parser.add_argument("--offset", type=float, default=1e9, help="LO offset, Hz")
    parser.add_argument("--linewidth", type=float, default=100e3, help="combined linewidth, Hz")
    parser.add_argument("--cma-shift", type=int, default=10)
    parser.add_argument("--track-shift", type=int, default=12,
                        help="MU_SHIFT of the tracking step")
    parser.add_argument("--track-mode", type=int, default=1, choices=(1, 3),
                        help="MIMO_MODE of the tracking step, 1 CMA or 3 decision-directed")
    parser.add_argument("--foe-known", action="store_true",
                        help="FOE_FREQ written with the link's offset and held, instead of estimated")
    parser.add_argument("--held-taps", action="store_true",
                        help="bit-true equalizer held at the float chain's final taps")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=min(9, os.cpu_count() or 1))
    parser.add_argument("--out", default=os.path.join(BUILD, "accuracy.txt"))
    args = parser.parse_args()
    if args.symbols <= MEASURE_FROM + TAIL_SYMBOLS + args.guard:
        parser.error("the record must reach past symbol %d" % MEASURE_FROM)

    build_library()
    jobs = [(fmt, float(snr), args) for fmt in args.formats.split(",") for snr in args.snrs.split(",")]
    begin = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(run_row, jobs))
    text = table(rows, args, time.time() - begin)
    print(text)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    print("table in %s" % os.path.relpath(args.out, ROOT))
    return 0 if all(row["pass"] for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
