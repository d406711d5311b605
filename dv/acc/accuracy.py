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

import double_chain as dc  # noqa: E402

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
SECTION_COUNTS = (0, 1, 6)
MIMO_TAP_COUNTS = (7, 15)
WINDOWS = (8, 32, 64)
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

    def section(self, index, bypass, taps, gamma, codes, taylor2=0):
        real = np.ascontiguousarray(codes[:, 0], dtype=np.int32)
        imag = np.ascontiguousarray(codes[:, 1], dtype=np.int32)
        self.lib.acc_section(self.handle, index, bypass, int(taylor2), taps, gamma, real.ctypes.data,
                             imag.ctypes.data)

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
    """Sections of one plan, each of the same dispersion, taps and SEC_GAMMA, the others bypassed."""

    def __init__(self, disp, taps, gamma, sections=1, taylor=1, nearest=False):
        self.sections = sections
        self.taylor = taylor
        self.disp = disp
        self.taps = taps
        self.gamma = gamma
        self.gamma_real = np.full(sections, float(gamma))
        self.half_taps = [coefs.lsco_taps(disp, taps)] * sections
        if nearest:
            self.codes = [coefs.quantize_sec_coef(self.half_taps[0], taps)] * sections
        else:
            self.codes = coefs.cascade_sec_coef(self.half_taps, taps)

    def total_disp(self):
        return self.sections * self.disp


def host_image(mimo_taps):
    """Matched filter on XX and YY, centred on tap 7, in tap units (8192 = 1.0)."""
    taps = np.zeros((2, 2, MIMO_TAPS))
    first = (MIMO_TAPS - mimo_taps) // 2
    taps[0, 0, first:first + mimo_taps] = fc.matched_taps(mimo_taps) * MIMO_ONE
    taps[1, 1] = taps[0, 0]
    return taps


def program_bit_true(chain, args, fmt, snr_db, plan, taps=None, mimo_taps=MIMO_TAPS, cpr_m1=CPR_M1):
    lanes = args.lanes
    chain.set(CD_DISP=bulk_disp(args, plan), CD_TRIM=0, CD_EDGE=coefs.band_edge(lanes), MIMO_TAPS=mimo_taps,
              CPR_WIN=cpr_m1, FORMAT=wf.FORMATS[fmt]["code"], LLR_SCALE=256)
    through = np.zeros((13, 2), dtype=np.int64)
    through[0, 0] = coefs.COEF_ONE
    sections = plan.sections if plan is not None else 0
    for s in range(coefs.SECTIONS):
        if s < sections:
            chain.section(s, 0, plan.taps, plan.gamma, plan.codes[s], plan.taylor == 2)
        else:
            chain.section(s, 1, 25, 0, through)

    # the equalizer starts from the matched filter, as the float chain does
    if taps is None:
        taps = host_image(mimo_taps)
    for filter_index, (out, into) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        for j in range(MIMO_TAPS):
            value = taps[out, into, j]
            chain.lib.acc_mimo_tap(chain.handle, filter_index, j, int(coefs.round_half_up(value.real)),
                                   int(coefs.round_half_up(value.imag)))
    chain.set(MIMO_CTRL__INIT_SPIKE=0, MIMO_CTRL__MU_SHIFT=args.cma_shift, CTRL__MIMO_MODE=1, CTRL__FOE_EN=1,
              CTRL__CPR_EN=1, CTRL__LLR_EN=1, FOE_CTRL__ACQ=1,
              FOE_CTRL__LOG2_AVG=foe_log2_avg(lanes), FOE_CTRL__GAIN_SHIFT=2)
    chain.lib.acc_set_r2(chain.handle, cma_r2(fmt, snr_db))
    chain.lib.acc_mimo_init(chain.handle)
    chain.lib.acc_foe_write(chain.handle, 0)
    chain.lib.acc_commit_now(chain.handle)


def foe_log2_avg(lanes):
    return int(np.log2(FOE_AVERAGE_SYMBOLS * 2 // lanes))


def bulk_disp(args, plan):
    return int(coefs.round_half_up(args.disp - (plan.total_disp() if plan else 0.0)))


def foe_known_freq(args):
    return int(round(args.offset / wf.BAUD * (1 << 24)))


def run_bit_true(codes, args, fmt, snr_db, plan, taps=None, mimo_taps=MIMO_TAPS, cpr_m1=CPR_M1):
    chain = BitTrueChain(args.lanes)
    program_bit_true(chain, args, fmt, snr_db, plan, taps, mimo_taps, cpr_m1)
    if args.foe_known:
        # the known offset in FOE_FREQ, and a tracking gain too small to move it
        chain.lib.acc_foe_write(chain.handle, foe_known_freq(args))
        chain.set(FOE_CTRL__ACQ=0, FOE_CTRL__GAIN_SHIFT=15)
    if taps is not None:
        chain.set(CTRL__MIMO_MODE=0)
    words = adc_words(codes, args.lanes)
    switch = TRACK_FROM // (args.lanes // 2)
    blind = chain.run(words[:switch])
    chain.set(MIMO_CTRL__MU_SHIFT=args.track_shift, FOE_CTRL__ACQ=0)
    if args.foe_track is not None:
        try:
            chain.set(FOE_CTRL__TRACK=1, FOE_TRACK__GAIN=min(args.foe_track, dc.TRACK_GAIN_MAX))
        except KeyError as error:
            raise RuntimeError("the bit-true chain has no field %s" % error) from None
    if taps is None:
        chain.set(CTRL__MIMO_MODE=args.track_mode)
    symbols = np.concatenate([blind, chain.run(words[switch:])], axis=1)
    return symbols, chain.events()


def run_double(codes, args, fmt, snr_db, plan, taps=None, mimo_taps=MIMO_TAPS, cpr_m1=CPR_M1):
    """The same program on the chain without rounding, saturation or tables."""
    lanes = args.lanes
    words = adc_words(codes, lanes)
    sections = [] if plan is None else [(plan.gamma, plan.half_taps[s], plan.taps) for s in range(plan.sections)]
    if args.coef_codes and plan is not None:
        coded = [(code[:, 0] + 1j * code[:, 1]) / coefs.COEF_ONE for code in plan.codes]
        sections = [(gamma, code, taps) for (gamma, _, taps), code in zip(sections, coded)]
    samples = dc.front_end(words, lanes, bulk_disp(args, plan), sections, plan is not None and plan.taylor == 2,
                           edge=coefs.band_edge(lanes))

    chain = dc.DoubleChain(lanes)
    chain.set(MIMO_TAPS=mimo_taps, CPR_WIN=cpr_m1, FORMAT=wf.FORMATS[fmt]["code"], MIMO_MODE=1,
              MU_SHIFT=args.cma_shift, CMA_R2=cma_r2(fmt, snr_db), FOE_EN=1, CPR_EN=1, ACQ=1,
              LOG2_AVG=foe_log2_avg(lanes), GAIN_SHIFT=2, FOE_FREQ=0)
    chain.taps(host_image(mimo_taps) if taps is None else taps)
    if args.foe_known:
        chain.set(FOE_FREQ=args.offset / wf.BAUD * (1 << 24), ACQ=0, GAIN_SHIFT=15)
    if taps is not None:
        chain.set(MIMO_MODE=0)

    # the tracking step reaches the equalizer with the chain word that the bit-true run switches at
    total = dc.equalizer_words(len(words))
    switch = dc.equalizer_words(TRACK_FROM // (lanes // 2))
    blind = chain.run(samples[:, :switch * lanes])
    chain.set(MU_SHIFT=args.track_shift, ACQ=0)
    if args.foe_track is not None:
        chain.set(TRACK=1, TRACK_GAIN=args.foe_track)
    if taps is None:
        chain.set(MIMO_MODE=args.track_mode)
    symbols = np.concatenate([blind, chain.run(samples[:, switch * lanes:total * lanes])], axis=1)
    return symbols, {"counted_slips": chain.slips(), "events": chain.events()}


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


def run_float(codes, bits, args, fmt, plan, start, stop, mimo_taps=MIMO_TAPS, cpr_m1=CPR_M1):
    """Float chain on the measured symbols and a guard on either side of them."""
    first = start - args.guard
    last = stop + args.guard
    settings = fc.Settings(fmt, lanes=args.lanes, bulk_disp=float(bulk_disp(args, plan)), plan=plan,
                           taylor=plan.taylor if plan else 1, mimo_taps=mimo_taps, cpr_groups=cpr_m1 + 1)
    return fc.run(4.0 * codes[:, wf.SPS * first:wf.SPS * last], bits[:, first:last], settings, lsb_per_unit=1.0,
                  guard=args.guard)


class Row:
    """One setting of the chain: format, SNR, sections, rotation order, MIMO taps, window and sign."""

    def __init__(self, fmt, snr_db, sections, taylor, mimo_taps, window, sign, index):
        self.fmt = fmt
        self.snr = snr_db
        self.sections = sections
        self.taylor = taylor
        self.mimo_taps = mimo_taps
        self.window = window
        self.sign = sign
        self.index = index

    def cpr_m1(self):
        return self.window // fc.CPR_GROUP - 1

    def label(self):
        order = "-" if self.sections == 0 else "T%d" % self.taylor
        return "%s/%g/S%d%s/M%d/W%d/%s" % (self.fmt, self.snr, self.sections, order, self.mimo_taps, self.window,
                                          "+" if self.sign > 0 else "-")


def row_set(formats, snrs):
    """Three rows for every format and SNR, in which each value of every parameter appears once or more.

    Row r takes sections (0, 1, 6)[r]. The window, the tap count and the sign turn with r + f + s and r + f,
    and the rotation order of rows 1 and 2 swaps with f + s, so both orders, both tap counts and both signs
    appear for every format and SNR.
    """
    rows = []
    for position, fmt in enumerate(formats):
        # a part of the set keeps the rows that the whole set gives
        f = FORMATS.index(fmt) if fmt in FORMATS else position
        for place, snr in enumerate(snrs):
            s = SNRS.index(snr) if snr in SNRS else place
            for r, sections in enumerate(SECTION_COUNTS):
                turn = r + f + s
                taylor = 1 + (r + f + s) % 2 if sections else 1
                rows.append(Row(fmt, snr, sections, taylor, MIMO_TAP_COUNTS[turn % 2], WINDOWS[turn % 3],
                                1 if (r + f) % 2 == 0 else -1, r))
    return rows


def run_row(job):
    row, args = job
    fmt, snr_db = row.fmt, row.snr
    begin = time.time()
    seed = args.seed + 10 * FORMATS.index(fmt) + int(snr_db) + 1000 * row.index
    jones = wf.rotation_matrix(np.random.default_rng(seed + 7))
    row_args = argparse.Namespace(**vars(args))
    row_args.disp = row.sign * args.disp
    link = channel.LinearChannel(fmt, row_args.disp, snr_db, args.offset, args.linewidth, jones, seed)
    field, _, bits = link.record(args.symbols)
    codes = adc_codes(field)
    plan = Section(row.sign * args.section_disp, args.section_taps, args.section_gamma, row.sections,
                   row.taylor, args.nearest_codes) if row.sections else None
    settings = {"mimo_taps": row.mimo_taps, "cpr_m1": row.cpr_m1()}

    start, stop = MEASURE_FROM, args.symbols - TAIL_SYMBOLS
    reference = run_float(codes, bits, row_args, fmt, plan, start, stop, **settings)
    taps = held_taps(reference.taps, codes, fmt) if args.held_taps else None
    if taps is not None and row.mimo_taps < MIMO_TAPS:
        raise ValueError("held taps need 15 MIMO taps")

    result = {"row": row, "symbols": stop - start}
    chains = [("bit_true", run_bit_true), ("double", run_double)]
    chains = [(name, runner) for name, runner in chains if name in args.chains]
    outputs = {}
    for name, runner in chains:
        symbols, extra = runner(codes, row_args, fmt, snr_db, plan, taps, **settings)
        outputs[name] = symbols
        aligned, sent_bits, covered = align_bit_true(symbols[:, start - ALIGN_MARGIN:], bits[:, start - ALIGN_MARGIN:],
                                                     fmt)
        # a chain that lost the signal finds no delay, and its row has no figure
        if covered < stop - start + ALIGN_MARGIN:
            result[name] = float("nan")
            result["slips_" + name] = -1
        else:
            measured = slice(ALIGN_MARGIN, stop - start + ALIGN_MARGIN)
            measure = fc.measure(aligned[:, measured], sent_bits[:, measured], fmt, guard=0)
            result[name] = measure.snr_db
            result["slips_" + name] = measure.slips
        if name == "bit_true":
            result["counted_bit_true"] = extra["counted_slips"]
            result["events_bit_true"] = extra["shifts"] + extra["restarts"]
        else:
            result["counted_double"] = extra["counted_slips"]
            result["events_double"] = extra["events"]
    for name in ("bit_true", "double"):
        if name not in outputs:
            result.update({name: float("nan"), "slips_" + name: 0, "counted_" + name: 0, "events_" + name: 0})
    result["agree"] = agreement(outputs["bit_true"], outputs["double"], start, stop) if len(outputs) == 2 \
        else float("nan")
    result.update({"float": reference.snr_db, "slips_float": reference.slips, "seconds": time.time() - begin})
    return result


def agreement(bit_true, double, start, stop):
    """Power of the double output over that of its difference to the bit-true output, quarter turn per block."""
    z = bit_true[:, start:stop]
    reference = double[:, start:stop]
    blocks = (stop - start) // fc.TURN_BLOCK
    count = blocks * fc.TURN_BLOCK
    z = z[:, :count].reshape(2, blocks, -1)
    reference = reference[:, :count].reshape(2, blocks, -1)
    turn = np.round(np.angle(np.sum(z * np.conj(reference), axis=2)) / (np.pi / 2))
    difference = z - reference * (1j) ** turn[:, :, None]
    return wf.db(np.mean(np.abs(reference) ** 2) / np.mean(np.abs(difference) ** 2))


def table(rows, args, seconds):
    lines = ["%-7s %6s %4s %4s %4s %4s %6s %8s %8s %8s %7s %6s %6s %6s %7s %7s %6s %6s %6s  %s" % (
        "format", "snr_dB", "sec", "ord", "taps", "win", "disp", "bit_dB", "dbl_dB", "float_dB", "diff_dB",
        "sl_bit", "sl_dbl", "sl_fl", "cnt_bit", "cnt_dbl", "ev_bit", "ev_dbl", "agree", "result")]
    for result in rows:
        row = result["row"]
        difference = result["double"] - result["bit_true"]
        # a reference far below the bit-true chain has lost what the bit-true chain held, so the row decides nothing
        result["pass"] = -TARGET_DB <= difference <= TARGET_DB
        verdict = "PASS" if result["pass"] else "FAIL diverged" if difference < -TARGET_DB else \
            "FAIL" if difference > TARGET_DB else "NONE"
        if min(result["slips_bit_true"], result["slips_double"]) < 0:
            verdict = "FAIL unaligned"
        elif result["slips_bit_true"] or result["slips_double"]:
            verdict += " slips"
        lines.append("%-7s %6.1f %4d %4s %4d %4d %+6.0f %8.3f %8.3f %8.3f %7.3f %6d %6d %6d %7d %7d %6d %6d %6.1f  %s" % (
            row.fmt, row.snr, row.sections, "-" if row.sections == 0 else str(row.taylor), row.mimo_taps,
            row.window, row.sign * args.disp, result["bit_true"], result["double"], result["float"], difference,
            result["slips_bit_true"], result["slips_double"], result["slips_float"], result["counted_bit_true"],
            result["counted_double"], result["events_bit_true"], result["events_double"], result["agree"], verdict))
    failed = sum(not result["pass"] for result in rows)
    lines.append("target: double minus bit-true effective SNR at most %.1f dB, and not below -%.1f dB, "
                 "%d of %d rows miss" % (TARGET_DB, TARGET_DB, failed, len(rows)))
    lines.append("LANES %d, %d symbols per polarization, measured on sent symbols %d to %d, link %.0f ps/nm of "
                 "the sign in the row, sections of %.0f ps/nm with %d taps and SEC_GAMMA %d, LO offset %.3g Hz, "
                 "linewidth %.3g Hz, seed %d" % (
                     args.lanes, args.symbols, MEASURE_FROM, MEASURE_FROM + rows[0]["symbols"], args.disp,
                     args.section_disp, args.section_taps, args.section_gamma, args.offset, args.linewidth,
                     args.seed))
    if args.foe_known:
        lines.append("FOE_FREQ held at the link's offset")
    if args.coef_codes:
        lines.append("double chain on the SEC_COEF codes")
    lines.append("SEC_COEF codes %s" % ("nearest to the taps of each section" if args.nearest_codes else
                                        "designed on the cascade response"))
    if args.foe_track is not None:
        lines.append("decision-aided frequency tracking from the tracking step, FOE_TRACK.GAIN %d" % args.foe_track)
    if args.held_taps:
        lines.append("equalizers held at the float chain's final taps, run time %.0f s" % seconds)
    else:
        step = "decision-directed" if args.track_mode == 3 else "CMA"
        lines.append("MU_SHIFT %d for CMA, %d for %s from symbol %d, run time %.0f s" % (
            args.cma_shift, args.track_shift, step, TRACK_FROM, seconds))
    return "\n".join(lines)


def main_parser():
    parser = argparse.ArgumentParser(description="effective SNR of the bit-true chain against the double chain")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--formats", default=",".join(FORMATS))
    parser.add_argument("--snrs", default=",".join("%g" % s for s in SNRS))
    parser.add_argument("--rows", default=None, help="row numbers of the set, 0 to 2, comma separated")
    parser.add_argument("--symbols", type=int, default=1 << 19)
    parser.add_argument("--guard", type=int, default=256)
    parser.add_argument("--disp", type=float, default=1200.0, help="link dispersion magnitude, ps/nm")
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
                        help="both equalizers held at the float chain's final taps")
    parser.add_argument("--foe-track", type=int, default=None, metavar="GAIN",
                        help="decision-aided frequency tracking at FOE_TRACK.GAIN from the tracking step")
    parser.add_argument("--chains", default="bit_true,double",
                        help="chains to run besides the float chain; a run without both has no verdict")
    parser.add_argument("--coef-codes", action="store_true",
                        help="the double chain takes the SEC_COEF codes instead of the exact section taps")
    parser.add_argument("--nearest-codes", action="store_true",
                        help="every section takes the nearest codes of its own taps instead of the cascade design")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--out", default=os.path.join(BUILD, "accuracy.txt"))
    return parser


def main():
    parser = main_parser()
    args = parser.parse_args()
    if args.symbols <= MEASURE_FROM + TAIL_SYMBOLS + args.guard:
        parser.error("the record must reach past symbol %d" % MEASURE_FROM)

    build_library()
    dc.build_library()
    rows = row_set(args.formats.split(","), [float(s) for s in args.snrs.split(",")])
    if args.rows is not None:
        keep = {int(r) for r in args.rows.split(",")}
        rows = [row for row in rows if row.index in keep]
    if args.held_taps:
        rows = [row for row in rows if row.mimo_taps == MIMO_TAPS]
    begin = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_row, [(row, args) for row in rows]))
    text = table(results, args, time.time() - begin)
    print(text)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    print("table in %s" % os.path.relpath(args.out, ROOT))
    return 0 if all(result["pass"] for result in results) else 1


if __name__ == "__main__":
    sys.exit(main())
