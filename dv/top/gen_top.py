#!/usr/bin/env python3
"""Writes the top-level cases of dv/tests/cases/top_*.txt into build/cases/top."""

import glob
import hashlib
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
import channel  # noqa: E402
import coefs  # noqa: E402
import float_chain as fc  # noqa: E402
import waveform as wf  # noqa: E402

OUT = os.path.join(ROOT, "build", "cases", "top")

ING_CTRL = 0x0100
ING_SKEW_INT = 0x0140
ING_SKEW_COEF = 0x0180
CD_DISP = 0x0200
CD_TRIM = 0x0204
CD_EDGE = 0x0208
TR_GAIN = 0x0220
SEC_BASE = 0x0400
SEC_STRIDE = 0x80
MIMO_CTRL = 0x0800
MIMO_TAPS = 0x0804
MIMO_CMA_R2 = 0x0808
MIMO_TAP_SEL = 0x0810
MIMO_TAP_DATA = 0x0814
FOE_CTRL = 0x0900
FOE_TRACK = 0x090C
CPR_WIN = 0x0A00
CPR_SLIP = 0x0A04
FORMAT = 0x0B00
LLR_SCALE = 0x0B04

SPARE_SYMBOLS = 256

# the testbench measures the last measure_words words but 32, the float chain the same symbols
TAIL_WORDS = 32
FLOAT_GUARD = 256


def read_case(path):
    case = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                key, value = line.split("=", 1)
                case[key.strip()] = value.strip()
    return case


def floats(text):
    return [float(v) for v in text.split(",")]


def section_writes(section, disp, taps, gamma, bypass, taylor=0):
    base = SEC_BASE + SEC_STRIDE * section
    writes = [(base + 0x00, (0 if not bypass else 1) | (taylor << 1) | (taps << 8)),
              (base + 0x04, int(coefs.round_half_up(disp)) & 0xFFFF),
              (base + 0x08, gamma)]
    if bypass:
        codes = np.zeros((13, 2), dtype=np.int64)
        codes[0, 0] = coefs.COEF_ONE
    else:
        codes = coefs.quantize_sec_coef(coefs.lsco_taps(disp, taps), taps)
    for j, word in enumerate(coefs.sec_coef_words(codes)):
        writes.append((base + 0x40 + 4 * j, word))
    return writes


def per_section(case, key, count, kind):
    """A list of count values from a single value or a comma list of the case."""
    values = [kind(float(v)) for v in str(case[key]).split(",") if v.strip()]
    if len(values) == 1:
        values = values * count
    if len(values) < count:
        raise ValueError("%s has %d values for %d sections" % (key, len(values), count))
    return values[:count]


FORMAT_SETTINGS = {
    "16qam": {"cma_r2": "873856", "foe_ctrl": "0x10408", "swap_dd": "1", "dd_mu_shift": "11",
              "dd_foe_ctrl": "0x20408", "ctrl_dd": "0x7E", "min_snr_db10": "180", "max_ser_ppm": "2000"},
    "64qam": {"cma_r2": "955597", "mimo_start": "matched", "foe_ctrl": "0x1040A", "swap_dd": "1",
              "dd_mu_shift": "12", "dd_foe_ctrl": "0x2040A", "ctrl_dd": "0x7E", "min_snr_db10": "200",
              "max_ser_ppm": "22000"},
}


def random_case(case):
    """Fills the run-time settings of a case from its random_seed, within the ranges of the pages."""
    rng = np.random.default_rng(int(case["random_seed"]))
    lanes = int(case["lanes"])
    fmt = case.get("format") or str(rng.choice(["qpsk", "16qam", "64qam"]))
    limit = 7500.0 * lanes / 256
    active = int(rng.integers(0, coefs.SECTIONS + 1))
    section_disp = [float(rng.uniform(-coefs.SECTION_LIMIT_PSNM, coefs.SECTION_LIMIT_PSNM)) for _ in range(active)]
    # the bulk filter keeps the rest inside its own range
    bulk_limit = limit - abs(sum(section_disp))
    disp = float(rng.uniform(-bulk_limit, bulk_limit)) + sum(section_disp)
    filled = {
        "format": fmt,
        "disp": "%.1f" % disp,
        "sections": str(active),
        "section_disp": ",".join("%.1f" % d for d in section_disp) or "0",
        "section_taps": ",".join(str(int(2 * rng.integers(2, 13) + 1)) for _ in range(active)) or "25",
        "section_gamma": ",".join(str(int(rng.integers(0, 400))) for _ in range(active)) or "0",
        "taylor": ",".join(str(int(rng.integers(0, 2))) for _ in range(active)) or "0",
        "mimo_taps": str(int(2 * rng.integers(3, 8) + 1)),
        "cpr_win": str(int(rng.integers(0, 8))),
        "swap_bulk": "%.1f" % (disp - sum(section_disp)),
        "snr_db": {"qpsk": "15", "16qam": "21", "64qam": "27"}[fmt],
        "mu_shift": {"qpsk": "10", "16qam": "10", "64qam": "10"}[fmt],
    }
    # 16QAM and 64QAM take the settings of their loop cases, and switch to decision-directed
    # updates with frequency tracking before the first swap
    if fmt != "qpsk":
        filled.update(FORMAT_SETTINGS[fmt])
    for key, value in filled.items():
        case.setdefault(key, value)
    return case


class TurnedSource:
    """Symbols of a source turned by a transmitter carrier phase given per symbol index."""

    def __init__(self, source, phase):
        self.source = source
        self.phase = phase

    def take(self, start, count):
        symbols, bits = self.source.take(start, count)
        return symbols * np.exp(1j * self.phase(np.arange(start, start + count))), bits


class ProfiledChannel(channel.LinearChannel):
    """Linear channel with an extra carrier phase given per sample, and one of the transmitter per symbol."""

    def __init__(self, extra, start_phase, *args, transmit=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.extra = extra
        self.phase = start_phase
        self.sample = 0
        if transmit is not None:
            self.source = TurnedSource(self.source, transmit)

    def carrier_phase(self, count):
        phase = super().carrier_phase(count)
        index = self.sample + np.arange(count)
        self.sample += count
        return phase + self.extra(index // wf.SPS)


def extra_frequency(case, symbol):
    """Extra carrier frequency in Hz at a symbol index, from the case's frequency steps and ramp."""
    symbol = np.asarray(symbol, dtype=float)
    hz = np.zeros(symbol.shape)
    for step in filter(None, case.get("freq_steps", "").split(",")):
        at, step_hz = step.split(":")
        hz += np.where(symbol >= int(at), float(step_hz), 0.0)
    if case.get("freq_ramp"):
        first, last, ramp_hz = floats(case["freq_ramp"])
        hz += ramp_hz * np.clip((symbol - first) / (last - first), 0.0, 1.0)
    return hz


def extra_frequency_phase(case, symbol):
    """Phase in radians that the extra frequency has turned through up to a symbol index."""
    symbol = np.asarray(symbol, dtype=float)
    phase = np.zeros(symbol.shape)
    for step in filter(None, case.get("freq_steps", "").split(",")):
        at, step_hz = step.split(":")
        phase += 2 * np.pi * float(step_hz) / wf.BAUD * np.maximum(symbol - int(at), 0.0)
    if case.get("freq_ramp"):
        first, last, ramp_hz = floats(case["freq_ramp"])
        inside = np.clip(symbol, first, last) - first
        phase += 2 * np.pi * ramp_hz / wf.BAUD * inside ** 2 / (2 * (last - first))
        phase += 2 * np.pi * ramp_hz / wf.BAUD * np.maximum(symbol - last, 0.0)
    return phase


def phase_profile(case):
    """Extra carrier phase in radians of a symbol index, from the case's drift, steps, boundaries and
    frequency changes."""
    drift = case.get("phase_drift")
    steps = case.get("phase_steps")
    boundaries = case.get("phase_boundaries")

    def extra(symbol):
        phase = np.zeros(len(symbol))
        if drift:
            start_deg, end_deg, first, last = floats(drift)
            fraction = np.clip((symbol - first) / (last - first), 0.0, 1.0)
            phase += np.deg2rad(start_deg + (end_deg - start_deg) * fraction)
        if steps:
            for step in steps.split(","):
                at, degrees = step.split(":")
                phase += np.where(symbol >= int(at), np.deg2rad(float(degrees)), 0.0)
        if boundaries:
            # midpoint between test phases b and b+1, each held for a stretch of symbols
            hold = int(boundaries)
            b = (symbol // hold) % 32
            phase += 2 * np.pi * (b - 16 + 0.5) / 128.0
        if case.get("freq_steps") or case.get("freq_ramp"):
            phase += extra_frequency_phase(case, symbol)
        return phase

    return extra


def transmit_profile(case):
    """Carrier phase in radians of the transmitter by symbol index, from the case's tx_phase_steps, or None.

    The bulk filter spreads a jump of the receiver's carrier over the dispersion of the link, about ten
    symbols at 300 ps/nm. A jump of the transmitter passes the dispersion with the signal and stays sharp
    after the compensation.
    """
    steps = case.get("tx_phase_steps")
    if not steps:
        return None

    def phase(symbol):
        turned = np.zeros(len(symbol))
        for step in steps.split(","):
            at, degrees = step.split(":")
            turned += np.where(symbol >= int(at), np.deg2rad(float(degrees)), 0.0)
        return turned

    return phase


def tap_word(value):
    return (int(coefs.round_half_up(value.real)) & 0xFFFF) | ((int(coefs.round_half_up(value.imag)) & 0xFFFF) << 16)


def mimo_start_writes(start, jones):
    """Host taps of a start: the RRC matched filter on XX and YY, a singular start with both outputs on X,
    Y at zero lag or one symbol late, or both outputs on sent X through the inverse of the case's Jones
    matrix with Y the given number of symbols late (delay1 to delay3). The band starts (band1 to band3)
    add half of the other polarization's row to taps 5 and 9 of the Y row, which cancel at bins + and -
    of the singularity check, so the rows stay equal there and differ at DC."""
    if start == "matched":
        taps = [int(coefs.round_half_up(8192 * value)) & 0xFFFF for value in fc.matched_taps(15)]
        entries = [(filter_index, tap, value) for filter_index in (0, 3) for tap, value in enumerate(taps)]
    elif start.startswith("delay") or start.startswith("band"):
        late = 7 + 2 * int(start[-1])
        row = 8192 * np.conj(jones[:, 0])
        y_row = np.zeros((2, 15), dtype=complex)
        y_row[:, late] = row
        if start.startswith("band"):
            y_row[:, 5] += 0.5 * 8192 * np.conj(jones[:, 1])
            y_row[:, 9] += 0.5 * 8192 * np.conj(jones[:, 1])
        entries = [(0, 7, tap_word(row[0])), (1, 7, tap_word(row[1]))]
        entries += [(2 + pol, tap, tap_word(y_row[pol, tap])) for pol in range(2) for tap in range(15)
                    if y_row[pol, tap] != 0]
    else:
        late = {"sing0": 7, "sing1": 9}[start]
        entries = [(0, 7, 8192), (2, late, 8192)]
    writes = []
    for filter_index, tap, value in entries:
        writes += [(MIMO_TAP_SEL, filter_index | (tap << 8)), (MIMO_TAP_DATA, value)]
    return writes


def register_plan(case, lanes):
    disp = float(case["disp"])
    active = int(case.get("sections", 1))
    taps = per_section(case, "section_taps", max(active, 1), int)
    gamma = per_section(case, "section_gamma", max(active, 1), int)
    taylor = per_section(case, "taylor", max(active, 1), int) if "taylor" in case else [0] * max(active, 1)
    section_disp = per_section(case, "section_disp", max(active, 1), float)[:active]
    skew_word, skew_codes = coefs.skew_registers(floats(case["skew"]))

    first = [(ING_CTRL, 1 | 2 | 4 | (10 << 4) | (12 << 8) | (4 << 16)),
             (ING_SKEW_INT, skew_word)]
    for lane in range(4):
        for tap in range(coefs.SKEW_TAPS):
            first.append((ING_SKEW_COEF + 4 * (8 * lane + tap), int(skew_codes[lane, tap]) & 0xFFF))
    first += [(CD_DISP, int(coefs.round_half_up(disp - sum(section_disp))) & 0xFFFF),
              (CD_TRIM, 0),
              (CD_EDGE, coefs.band_edge(lanes)),
              (TR_GAIN, 5 | (12 << 8))]
    for section in range(coefs.SECTIONS):
        if section < active:
            first += section_writes(section, section_disp[section], taps[section], gamma[section], False,
                                    taylor[section])
        else:
            first += section_writes(section, 0.0, 25, 0, True)
    spike = 0 if "mimo_start" in case else 1 << 9
    first += [(MIMO_TAPS, int(case.get("mimo_taps", 15))),
              (MIMO_CTRL, int(case.get("mu_shift", 7)) | spike),
              (MIMO_CMA_R2, int(case.get("cma_r2", 524288))),
              (FOE_CTRL, int(case.get("foe_ctrl", "0x10404"), 0)),
              (CPR_WIN, int(case.get("cpr_win", 7))),
              (FORMAT, wf.FORMATS[case["format"]]["code"]),
              (LLR_SCALE, 256)]
    if "cpr_slip" in case:
        first.append((CPR_SLIP, int(case["cpr_slip"], 0)))

    # new banks for the bulk filter and every active section, same total dispersion
    swap_bulk = float(case["swap_bulk"])
    second = [(CD_DISP, int(coefs.round_half_up(swap_bulk)) & 0xFFFF)]
    if active:
        moved = (disp - swap_bulk) / active
        for section in range(active):
            second += section_writes(section, moved, taps[section], gamma[section], False, taylor[section])
    if "mimo_start" in case:
        first += mimo_start_writes(case["mimo_start"], jones_matrix(case))

    # decision-directed step, written while no word is in flight
    third = []
    if "dd_at" in case or "swap_dd" in case:
        third = [(MIMO_CTRL, int(case.get("dd_mu_shift", case.get("mu_shift", 7)))),
                 (FOE_CTRL, int(case.get("dd_foe_ctrl", "0x404"), 0))]
        if "track_gain" in case:
            third.append((FOE_TRACK, int(case["track_gain"])))
    return first, second, third


def jones_matrix(case):
    """Identity, or a random unitary matrix with a random common phase when the case asks for one."""
    if case["jones_seed"] == "identity":
        return np.eye(2, dtype=complex)
    rng = np.random.default_rng(int(case["jones_seed"]))
    jones = wf.rotation_matrix(rng)
    if case.get("common_phase", "0") != "0":
        jones = jones * np.exp(2j * np.pi * rng.random())
    return jones


class FloatPlan:
    """Sections of a case for the float chain, with the real SEC_GAMMA of each."""

    def __init__(self, section_disp, taps, gamma):
        self.sections = len(section_disp)
        self.gamma_real = np.array(gamma[:self.sections], dtype=float)
        self.half_taps = [coefs.lsco_taps(disp, count) for disp, count in zip(section_disp, taps)]


def float_snr(base, case):
    """Effective SNR of the float chain on the measured stretch of the record, and its slips.

    The float chain takes the record through an ideal 8-bit ADC at the symbol-aligned phase, so the
    skew, DC, IQ imbalance, clip bursts and timing loop of the testbench ADC are not part of it.
    """
    lanes = int(case["lanes"])
    words = int(case["words"])
    fmt = case["format"]
    active = int(case.get("sections", 1))
    section_disp = per_section(case, "section_disp", max(active, 1), float)[:active]
    taps = per_section(case, "section_taps", max(active, 1), int)
    gamma = per_section(case, "section_gamma", max(active, 1), int)
    # the float chain takes one order for every section, that of section 0 (1 first, 2 second order)
    taylor = 1 + (per_section(case, "taylor", max(active, 1), int)[0] if "taylor" in case else 0)
    field, bits = channel.read_record(base, fmt)

    measure = int(case.get("measure_words", words // 4))
    per_word = lanes // wf.SPS
    first = max(0, (words - measure - TAIL_WORDS) * per_word - FLOAT_GUARD)
    last = min(bits.shape[1], (words - TAIL_WORDS) * per_word + FLOAT_GUARD)
    gain = float(case["rms"]) / np.sqrt(np.mean(np.abs(field) ** 2) / 2)

    def part(v):
        return np.clip(np.floor(gain * v + 0.5), -128, 127)

    codes = part(field.real) + 1j * part(field.imag)
    settings = fc.Settings(fmt, lanes=lanes,
                           bulk_disp=float(coefs.round_half_up(float(case["disp"]) - sum(section_disp))),
                           plan=FloatPlan(section_disp, taps, gamma) if active else None, taylor=taylor,
                           mimo_taps=int(case.get("mimo_taps", 15)), cpr_groups=int(case.get("cpr_win", 7)) + 1)
    # second-order rotation at large phases grows the float field without bound, which is reported as no figure
    try:
        with np.errstate(over="raise", invalid="raise"):
            result = fc.run(4.0 * codes[:, wf.SPS * first:wf.SPS * last], bits[:, first:last], settings,
                            lsb_per_unit=1.0, guard=FLOAT_GUARD)
    except FloatingPointError:
        return None, 0
    return result.snr_db, result.slips


def float_key(base, case):
    digest = hashlib.sha256(repr(sorted(case.items())).encode())
    sources = [os.path.abspath(__file__)] + [os.path.join(ROOT, "dv", "py", name) for name in
                                              ("float_chain.py", "coefs.py", "waveform.py")]
    for path in [base + ".c64", base + ".bits"] + sources:
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def float_reference(base, path, case):
    """Float SNR of the record at base, kept in path and reused while the record and the chain are unchanged."""
    key = float_key(base, case)
    if os.path.exists(path):
        with open(path) as handle:
            fields = handle.read().split()
        if len(fields) == 3 and fields[0] == key:
            return None if fields[1] == "none" else float(fields[1]), int(fields[2])
    snr_db, slips = float_snr(base, case)
    temporary = "%s.%d" % (path, os.getpid())
    with open(temporary, "w") as handle:
        handle.write("%s %s %d\n" % (key, "none" if snr_db is None else "%.4f" % snr_db, slips))
    os.replace(temporary, path)
    return snr_db, slips


def frequency_lsb(hz):
    """NCO frequency word of a frequency in Hz, in 2^-24 turn per symbol."""
    return hz / wf.BAUD * 2 ** 24


def tracking_checks(case):
    """Stretches of FOE words over which the decision-aided loop must hold the NCO frequency within
    track_tol_khz of the sent offset: from track_settle words after the tracking step, after every frequency
    step, after FREEZE is cleared and after the format returns, and along a ramp, where the first-order loop lags
    by r*8192/GAIN. A stretch ends where FREEZE is set or the format changes, and none starts before the end of
    either."""
    syms = int(case["lanes"]) // 2
    words = int(case["words"])
    settle = int(case.get("track_settle", 1000))
    gain = int(case.get("track_gain", 32))
    offset = float(case["offset_hz"])
    changes = [int(case["dd_at"])]
    changes += [int(step.split(":")[0]) // syms for step in filter(None, case.get("freq_steps", "").split(","))]
    ramp = floats(case["freq_ramp"]) if case.get("freq_ramp") else None
    if ramp:
        changes += [int(ramp[0]) // syms]
    frozen = None
    if "freeze_from" in case:
        frozen = (int(case["freeze_from"]), int(case["freeze_to"]))
    elif "format_from" in case:
        frozen = (int(case["format_from"]), int(case["format_to"]))
    if frozen:
        changes += [frozen[1]]
    changes = sorted(changes)
    bounds = changes[1:] + [words - 32]
    if frozen:
        bounds = [frozen[0] if start < frozen[0] < end else end for start, end in zip(changes, bounds)]
        changes = [words if frozen[0] <= start < frozen[1] else start for start in changes]
    stretches = []
    for start, end in zip(changes, bounds):
        first = start + settle
        if ramp and start == int(ramp[0]) // syms:
            # along the ramp the loop lags, and the ramp's end is a change of its own
            ramp_end = int(ramp[1]) // syms
            slope = frequency_lsb(ramp[2]) / ((ramp[1] - ramp[0]) / syms)
            lag = slope * 8192.0 / gain
            if first < min(ramp_end, end):
                expect = frequency_lsb(offset + extra_frequency(case, first * syms)) - lag
                stretches.append((first, min(ramp_end, end), expect, slope))
            first = ramp_end + settle
        if first < end:
            stretches.append((first, end, frequency_lsb(offset + extra_frequency(case, first * syms)), 0.0))
    return stretches


def write_case(name, case, out=OUT, link=None):
    """Record, register plan and settings of a case, from the linear channel unless a link is given."""
    if "random_seed" in case:
        case = random_case(case)
    lanes = int(case["lanes"])
    words = int(case["words"])
    fmt = case["format"]
    symbols = words * lanes // wf.SPS + SPARE_SYMBOLS
    if link is None:
        link = ProfiledChannel(phase_profile(case), np.deg2rad(float(case.get("carrier_deg", 0.0))), fmt,
                               float(case["disp"]), float(case["snr_db"]), float(case["offset_hz"]),
                               float(case.get("linewidth_hz", 0.0)), jones_matrix(case), int(case["seed"]),
                               transmit=transmit_profile(case))
    # files are written under a temporary name and renamed, because a run may be reading them
    base = os.path.join(out, name)
    temporary = os.path.join(out, ".%s.%d" % (name, os.getpid()))
    channel.write_record(temporary, link, symbols)
    float_db, float_slips = float_reference(temporary, base + ".float", case)

    first, second, third = register_plan(case, lanes)
    with open(temporary + ".regs", "w") as handle:
        for phase, writes in ((1, first), (2, second), (3, third)):
            for address, data in writes:
                handle.write("%d %04x %08x\n" % (phase, address, data))

    bursts = case.get("clip_bursts", "")
    with open(temporary + ".cfg", "w") as handle:
        handle.write("lanes=%d\nwords=%d\nsamples=%d\n" % (lanes, words, symbols * wf.SPS))
        handle.write("format=%d\nbits_per_symbol=%d\n" % (wf.FORMATS[fmt]["code"],
                                                          2 * wf.FORMATS[fmt]["bits_per_axis"]))
        handle.write("rms=%s\n" % case["rms"])
        for index, value in enumerate(floats(case["skew"])):
            handle.write("skew%d=%r\n" % (index, value))
        for index, value in enumerate(floats(case["dc"])):
            handle.write("dc%d=%r\n" % (index, value))
        for pol, value in enumerate(floats(case["q_gain"])):
            handle.write("q_gain%d=%r\n" % (pol, value))
        for pol, value in enumerate(floats(case["q_phase_deg"])):
            handle.write("q_phase%d=%.12g\n" % (pol, np.deg2rad(value)))
        handle.write("clip_gain=%s\n" % case.get("clip_gain", "1"))
        if float_db is None:
            handle.write("float_diverged=1\n")
        else:
            handle.write("float_snr_cdb=%d\nfloat_slips=%d\n" % (int(round(100 * float_db)), float_slips))
        if "mimo_start" in case:
            handle.write("mimo_init=1\n")
        for key in ("ctrl", "tr_start", "reset_words", "measure_words", "mimo_init", "loops", "dd_at",
                    "ctrl_dd", "min_snr_db10", "max_ser_ppm", "expect_slips", "expect_turns",
                    "expect_restarts", "swaps", "reset_idle", "swap_gap", "converge", "ready_test",
                    "jones_limit_cdb", "max_ser_ppm_pol", "restart_by", "freeze_from", "freeze_to",
                    "format_from", "format_to", "track_gaps", "min_slips",
                    "swap_dd"):
            if key in case:
                handle.write("%s=%s\n" % (key, case[key]))
        if "format_code" in case:
            handle.write("format_code=%d\n" % wf.FORMATS[case["format_code"]]["code"])
        if "dd_foe_ctrl" in case:
            handle.write("dd_foe_ctrl=%d\n" % int(case["dd_foe_ctrl"], 0))
        if "track_tol_khz" in case:
            stretches = tracking_checks(case)
            handle.write("track_tol=%d\ntrack_checks=%d\n" % (
                int(round(frequency_lsb(1e3 * float(case["track_tol_khz"])))), len(stretches)))
            for index, (first, last, expect, slope) in enumerate(stretches):
                handle.write("track_first%d=%d\ntrack_last%d=%d\ntrack_expect%d=%d\ntrack_slope%d=%d\n" % (
                    index, first, index, last, index, int(round(expect)), index, int(round(1000 * slope))))
        for index, burst in enumerate(b for b in bursts.split(",") if b):
            start, length = burst.split(":")
            handle.write("burst%d_start=%s\nburst%d_words=%s\n" % (index, start, index, length))
    for suffix in (".c64", ".bits", ".regs", ".cfg"):
        os.replace(temporary + suffix, base + suffix)


def write_file(path):
    name = os.path.splitext(os.path.basename(path))[0]
    write_case(name, read_case(path))
    return os.path.join(OUT, name)


def main():
    os.makedirs(OUT, exist_ok=True)
    paths = sys.argv[1:] or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "top_*.txt")))
    with ProcessPoolExecutor(max_workers=min(4, os.cpu_count() or 1)) as pool:
        for written in pool.map(write_file, paths):
            print("wrote %s" % written)


if __name__ == "__main__":
    main()
