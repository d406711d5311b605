#!/usr/bin/env python3
"""Equalizer taps, singularity bins and output pairing of the bit-true chain on an acquisition record."""

import argparse
import ctypes
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import accuracy as acc  # noqa: E402
import channel  # noqa: E402
import coefs  # noqa: E402
import gen_top  # noqa: E402
import waveform as wf  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
RECORDS = os.path.join(ROOT, "build", "cases", "acq")
ACQ_LIBRARY = os.path.join(ROOT, "build", "acc", "libacq.so")
TAPS = 15
FILTERS = ("xx", "xy", "yx", "yy")

CTRL = 0x0008
CD_DISP = 0x0200
MIMO_CTRL = 0x0800
MIMO_SING = 0x080C
MIMO_TAP_SEL = 0x0810
MIMO_TAP_DATA = 0x0814
FOE_CTRL = 0x0900

# weights of the bin at +1/8 of the sample rate, the even taps carrying sqrt(2)
BIN_WEIGHTS = np.array([1 - 1j, -1j, -1 - 1j, -1, -1 + 1j, 1j, 1 + 1j, 1, 1 - 1j, -1j, -1 - 1j, -1, -1 + 1j, 1j, 1 + 1j])


def read_taps(chain):
    raw = np.zeros(8 * TAPS, dtype=np.int32)
    chain.lib.acc_mimo_taps(chain.handle, raw.ctypes.data)
    raw = raw.reshape(4, TAPS, 2)
    return raw[..., 0] + 1j * raw[..., 1]


def dc_check(taps):
    """Normalized |det|^2 of the tap sums, as the singularity check forms it in floating point."""
    s = taps.sum(axis=1) / 2
    det = s[0] * s[3] - s[1] * s[2]
    p_x = abs(s[0]) ** 2 + abs(s[1]) ** 2
    p_y = abs(s[2]) ** 2 + abs(s[3]) ** 2
    return abs(det) ** 2 / max(p_x * p_y, 1e-9)


def band_check(taps, bins):
    """The same ratio at several frequencies, in cycles per sample."""
    j = np.arange(TAPS) - TAPS // 2
    values = []
    for f in bins:
        s = taps @ np.exp(-2j * np.pi * f * j)
        det = s[0] * s[3] - s[1] * s[2]
        p_x = abs(s[0]) ** 2 + abs(s[1]) ** 2
        p_y = abs(s[2]) ** 2 + abs(s[3]) ** 2
        values.append(abs(det) ** 2 / max(p_x * p_y, 1e-9))
    return values


def sat16(value):
    return np.clip(value, -32767, 32767)


def singular_bins(taps, thresh=4096):
    """The integer singularity test of the MIMO page on stored taps (4, 15): one flag per bin (DC, +, -)."""
    h = np.round(taps.real).astype(np.int64), np.round(taps.imag).astype(np.int64)
    responses = [[sat16(h[part].sum(axis=1) >> 1) for part in range(2)]]
    for conj in (1, -1):
        w_re = BIN_WEIGHTS.real.astype(np.int64)
        w_im = conj * BIN_WEIGHTS.imag.astype(np.int64)
        full_re = h[0] * w_re - h[1] * w_im
        full_im = h[0] * w_im + h[1] * w_re
        odd_taps = np.arange(TAPS) % 2 == 1
        parts = []
        for full in (full_re, full_im):
            e_sum = full[:, odd_taps].sum(axis=1)
            o_sum = full[:, ~odd_taps].sum(axis=1)
            parts.append(sat16((e_sum >> 1) + (((o_sum >> 5) * 23170) >> 11)))
        responses.append(parts)
    flags = []
    for s_re, s_im in responses:
        det_re = s_re[0] * s_re[3] - s_im[0] * s_im[3] - (s_re[1] * s_re[2] - s_im[1] * s_im[2])
        det_im = s_re[0] * s_im[3] + s_im[0] * s_re[3] - (s_re[1] * s_im[2] + s_im[1] * s_re[2])
        p_x = s_re[0] ** 2 + s_im[0] ** 2 + s_re[1] ** 2 + s_im[1] ** 2
        p_y = s_re[2] ** 2 + s_im[2] ** 2 + s_re[3] ** 2 + s_im[3] ** 2
        d_re, d_im = sat16(det_re >> 12), sat16(det_im >> 12)
        q = (min(p_x >> 12, 65535) * min(p_y >> 12, 65535)) >> 16
        flags.append(bool(d_re * d_re + d_im * d_im < thresh * q))
    return flags


def output_xcorr(z, lags):
    """|E x·conj(y shifted by lag)| / sqrt(Px·Py) for each lag, in symbols."""
    x, y = z
    power = np.sqrt(np.mean(abs(x) ** 2) * np.mean(abs(y) ** 2))
    base = max(abs(lag) for lag in lags)
    n = len(x) - 2 * base - 1
    return [abs(np.mean(x[base:base + n] * np.conj(y[base + lag:base + lag + n]))) / power for lag in lags]


def sent_pairing(z, sent, offset, count=8192):
    """Normalized correlation of each output with each sent polarization, best over lags, and the lag."""
    table = np.zeros((2, 2))
    lags = np.zeros((2, 2), dtype=int)
    first = z.shape[1] - count
    turned = z[:, first:] * np.exp(-2j * np.pi * offset / wf.BAUD * np.arange(count))
    for p in range(2):
        for q in range(2):
            corr = abs(np.correlate(sent[q, first - count:first + count], turned[p], mode="valid"))
            table[p, q] = corr.max() / np.sqrt(np.sum(abs(turned[p]) ** 2) * count)
            lags[p, q] = int(corr.argmax())
    return table, lags


def control(mode, foe=0, cpr=0, timing=1):
    return (timing << 2) | (foe << 3) | (cpr << 4) | (mode << 5)


def build_acq_library():
    """The top-level model and the ADC model of the testbench in one library, rebuilt when a source is newer."""
    with open(os.path.join(ROOT, "dv", "model", "model.f")) as handle:
        model = [os.path.join(ROOT, line.strip()) for line in handle if line.strip().endswith(".c")]
    sources = [os.path.join(HERE, "acq_chain.c"), os.path.join(ROOT, "dv", "top", "adc_model.c")] + model
    headers = [os.path.join(ROOT, "dv", "top", "top_model.c"), os.path.join(ROOT, "dv", "model", "ldbm.h")]
    newest = max(os.path.getmtime(path) for path in sources + headers)
    if os.path.exists(ACQ_LIBRARY) and os.path.getmtime(ACQ_LIBRARY) >= newest:
        return
    root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], check=True, capture_output=True,
                          text=True).stdout.strip()
    os.makedirs(os.path.dirname(ACQ_LIBRARY), exist_ok=True)
    temporary = "%s.%d" % (ACQ_LIBRARY, os.getpid())
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-I" + os.path.join(root, "include", "vltstd"), "-o", temporary]
                   + sources + ["-lm"], check=True)
    os.replace(temporary, ACQ_LIBRARY)


def start_taps(name):
    """Singular starts of the unit tests: Y one symbol late on X, and the same with a boxcar on YY."""
    taps = np.zeros((4, TAPS), dtype=complex)
    taps[0, 7] = 8192
    taps[2, 9] = 8192
    if name == "sing2":
        taps[3, :8] = 1024
    return taps


def load_taps(lib, model, taps):
    """Host image written through MIMO_TAP_SEL and MIMO_TAP_DATA, then INIT from the image."""
    for f in range(4):
        for j in range(TAPS):
            value = (int(taps[f, j].real) & 0xFFFF) | ((int(taps[f, j].imag) & 0xFFFF) << 16)
            lib.top_model_write(model, MIMO_TAP_SEL, f | (j << 8))
            lib.top_model_write(model, MIMO_TAP_DATA, value)


def reflected(taps):
    """The restart of the MIMO page: X row kept, Y row reversed and conjugated from it."""
    out = taps.copy()
    out[2] = -np.conj(taps[1][::-1])
    out[3] = np.conj(taps[0][::-1])
    return out


def run_adc(args, case, lanes):
    """The top-level model with the testbench's ADC model and timing loop, settings as the sequencer gives them."""
    build_acq_library()
    lib = ctypes.CDLL(ACQ_LIBRARY)
    lib.top_model_new.restype = ctypes.c_void_p
    lib.top_model_new.argtypes = [ctypes.c_int]
    lib.top_model_write.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int]
    lib.top_model_commit_now.argtypes = [ctypes.c_void_p]
    lib.adc_open.argtypes = [ctypes.c_char_p]
    lib.acq_taps.argtypes = [ctypes.c_void_p, ctypes.c_void_p]
    lib.acq_restarts.argtypes = [ctypes.c_void_p]
    lib.acq_restarts.restype = ctypes.c_long
    lib.acq_run.argtypes = [ctypes.c_void_p, ctypes.c_long, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_long]
    lib.acq_run.restype = ctypes.c_long
    if lib.adc_open(os.path.join(RECORDS, args.case).encode()) != 0:
        raise RuntimeError("no record for %s" % args.case)
    model = lib.top_model_new(lanes)
    with open(os.path.join(RECORDS, args.case + ".regs")) as handle:
        for line in handle:
            phase, address, data = line.split()
            if phase == "1":
                lib.top_model_write(model, int(address, 16), int(data, 16))
    lib.top_model_write(model, CD_DISP, (int(round(float(case["disp"]))) + args.cd_error) & 0xFFFF)
    lib.top_model_write(model, MIMO_SING, args.sing)
    lib.top_model_write(model, CTRL, control(0))
    lib.top_model_commit_now(model)
    mu = int(case.get("mu_shift", 9))
    hold = args.sequence or 0
    spike = 1 << 9
    if args.start != "spike":
        load_taps(lib, model, start_taps(args.start))
        spike = 0
    schedule = {hold: [(MIMO_CTRL, mu | (1 << 8) | spike), (CTRL, control(1))],
                hold + 4096: [(FOE_CTRL, 4 | (4 << 8) | (1 << 16)), (CTRL, control(1, foe=1))],
                hold + 4096 + 256: [(FOE_CTRL, 4 | (4 << 8) | (args.acq_held << 16)), (CTRL, control(3, foe=1, cpr=1))]}
    phase = ctypes.c_int(0)
    syms = lanes // 2
    step = 128
    history = []
    outputs = []
    restarted = -(1 << 30)
    prototype_restarts = 0
    for start in range(0, args.words, step):
        for address, data in schedule.get(start, []):
            lib.top_model_write(model, address, data)

        # the three-bin rule applied to the taps of the last step, while CMA runs and no discard is pending
        in_cma = hold + 128 <= start < hold + 4096 + 256
        if args.rule and history and in_cma and start - restarted >= 128 and any(singular_bins(history[-1])):
            load_taps(lib, model, reflected(history[-1]))
            lib.top_model_write(model, MIMO_CTRL, mu | (1 << 8))
            restarted = start
            prototype_restarts += 1
            print("word %6d prototype restart, bins %s" % (start, singular_bins(history[-1])), flush=True)
        out = np.zeros((step + 8, 2, syms, 2), dtype=np.int16)
        produced = lib.acq_run(model, step, ctypes.byref(phase), out.ctypes.data, step + 8)
        out = out[:produced].astype(float)
        outputs.append((out[..., 0] + 1j * out[..., 1]).transpose(1, 0, 2).reshape(2, -1))
        raw = np.zeros(8 * TAPS, dtype=np.int32)
        lib.acq_taps(model, raw.ctypes.data)
        raw = raw.reshape(4, TAPS, 2)
        history.append(raw[..., 0] + 1j * raw[..., 1])
        if (start + step) % args.chunk == 0:
            report(start + step, lib.acq_restarts(model) + prototype_restarts, history[-1], phase.value)
    return history, np.concatenate(outputs, axis=1)


def run_chain(args, case, lanes, field):
    """The chain model on ideal ADC codes, without the timing loop."""
    fmt = case["format"]
    samples = args.words * lanes
    field = field[:, :samples]
    gain = float(case.get("rms", 32)) / np.sqrt(np.mean(abs(field) ** 2) / 2)
    codes = np.clip(np.floor(gain * field.real + 0.5), -128, 127) + 1j * np.clip(np.floor(gain * field.imag + 0.5),
                                                                                 -128, 127)
    acc.build_library()
    chain = acc.BitTrueChain(lanes)
    chain.lib.acc_mimo_taps.argtypes = [ctypes.c_void_p, ctypes.c_void_p]
    chain.lib.acc_mimo_point.argtypes = [ctypes.c_void_p, ctypes.c_int]
    chain.set(CD_DISP=int(round(float(case["disp"]))) + args.cd_error, CD_TRIM=0, CD_EDGE=coefs.band_edge(lanes),
              MIMO_TAPS=TAPS, CPR_WIN=7, FORMAT=wf.FORMATS[fmt]["code"], LLR_SCALE=256)
    through = np.zeros((13, 2), dtype=np.int64)
    through[0, 0] = coefs.COEF_ONE
    for s in range(coefs.SECTIONS):
        chain.section(s, 1, 25, 0, through)
    chain.set(MIMO_CTRL__INIT_SPIKE=1, MIMO_CTRL__MU_SHIFT=int(case.get("mu_shift", 9)), CTRL__MIMO_MODE=1,
              CTRL__FOE_EN=1, CTRL__CPR_EN=1, CTRL__LLR_EN=1, FOE_CTRL__ACQ=1, FOE_CTRL__LOG2_AVG=4,
              FOE_CTRL__GAIN_SHIFT=4, MIMO_SING__THRESH=args.sing)
    chain.lib.acc_set_r2(chain.handle, int(case.get("cma_r2", 524288)))
    chain.lib.acc_mimo_init(chain.handle)
    chain.lib.acc_commit_now(chain.handle)
    chain.lib.acc_mimo_point(chain.handle, 1)

    words = acc.adc_words(codes, lanes)
    history = []
    outputs = []
    schedule = {}
    if args.sequence is not None:
        hold = args.sequence
        chain.set(CTRL__MIMO_MODE=0, CTRL__FOE_EN=0, CTRL__CPR_EN=0, FOE_CTRL__ACQ=0)
        schedule = {hold: dict(CTRL__MIMO_MODE=1),
                    hold + 4096: dict(CTRL__FOE_EN=1, FOE_CTRL__ACQ=1),
                    hold + 4096 + 256: dict(CTRL__MIMO_MODE=3, CTRL__CPR_EN=1, FOE_CTRL__ACQ=0)}
    step = 128
    for start in range(0, args.words, step):
        if start in schedule:
            chain.set(**schedule[start])
            if start == args.sequence:
                chain.lib.acc_mimo_init(chain.handle)
            print("word %6d settings %s" % (start, schedule[start]))
        outputs.append(chain.run(words[start:start + step]))
        taps = read_taps(chain)
        history.append(taps)
        if (start + step) % args.chunk:
            continue
        report(start + step, chain.events()["restarts"], taps)
    return history, np.concatenate(outputs, axis=1)


def report(word, restarts, taps, phase=0):
    print("word %6d restarts %d phase %5d rule %s dc %.4f band %s" % (
        word, restarts, phase, "".join("S" if f else "-" for f in singular_bins(taps)), dc_check(taps),
        " ".join("%.3f" % v for v in band_check(taps, (-0.25, -0.125, 0.0, 0.125, 0.25)))), flush=True)


def main():
    parser = argparse.ArgumentParser(description="equalizer taps of the bit-true chain on an acquisition record")
    parser.add_argument("--case", default="acq_qpsk_pp")
    parser.add_argument("--words", type=int, default=12000)
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--sing", type=int, default=4096, help="MIMO_SING.THRESH")
    parser.add_argument("--sequence", type=int, default=None, metavar="WORDS",
                        help="follow the sequencer's settings: taps held for WORDS, then CMA, FREQ_ACQ and DD")
    parser.add_argument("--adc", action="store_true", help="the testbench's ADC model and the timing loop")
    parser.add_argument("--acq-held", type=int, default=0, choices=(0, 1),
                        help="FOE_CTRL.ACQ left set after FREQ_ACQ")
    parser.add_argument("--start", default="spike", choices=("spike", "sing1", "sing2"),
                        help="taps loaded at CMA entry (with --adc)")
    parser.add_argument("--rule", action="store_true",
                        help="restarts taken by the three-bin rule of this script every 128 words (with --adc); "
                        "set --sing 0 to leave the chain model's own check out")
    parser.add_argument("--cd-error", type=int, default=0, help="added to CD_DISP, ps/nm")
    parser.add_argument("--taps-out", default=None, help="npz file for the tap history")
    args = parser.parse_args()

    case = gen_top.read_case(os.path.join(CASES, args.case + ".txt"))
    lanes = int(case["lanes"])
    fmt = case["format"]
    field, bits = channel.read_record(os.path.join(RECORDS, args.case), fmt)
    if args.adc:
        history, z = run_adc(args, case, lanes)
    else:
        history, z = run_chain(args, case, lanes, field)
    taps = history[-1]
    np.set_printoptions(linewidth=200, precision=0, suppress=True)
    for f in range(4):
        print("%s re" % FILTERS[f], taps[f].real.astype(int))
        print("%s im" % FILTERS[f], taps[f].imag.astype(int))
        print("%s |h|" % FILTERS[f], abs(taps[f]).astype(int))
    tail = z[:, -min(z.shape[1], 200000):]
    print("out xcorr over lags -12..12:", " ".join("%.2f" % v for v in output_xcorr(tail, range(-12, 13))))
    sent = wf.map_bits(bits, fmt)
    table, best = sent_pairing(z, sent, float(case["offset_hz"]))
    print("output to sent correlation (rows out x, y; columns sent x, y): %.3f %.3f / %.3f %.3f" % tuple(
        table.ravel()), "lags", best.tolist())
    power = abs(tail) ** 2
    print("CMA cost per output: %.3f %.3f" % tuple(np.mean((power - power.mean(axis=1, keepdims=True)) ** 2, axis=1)
                                                 / power.mean(axis=1) ** 2))
    if args.taps_out:
        np.savez(args.taps_out, taps=np.array(history), z=z)
    return 0


if __name__ == "__main__":
    sys.exit(main())
