import argparse

import numpy as np
import scipy.linalg
import scipy.optimize

import fiber
import waveform as wf

SECTIONS = 6
SECTION_LIMIT_PSNM = 150.0
MAX_OFFSET_HZ = 2.5e9
COEF_ONE = 256
COEF_MAX = 511
COEF_MIN = -512
GAMMA_MAX = 65535
SKEW_ONE = 1024
SKEW_LIMIT = 2047
SKEW_TAPS = 8
SKEW_CENTRE = 3
STEP_FACTOR = 0.4


def round_half_up(x):
    return np.floor(np.asarray(x) + 0.5).astype(np.int64)


def passband(offset_hz=MAX_OFFSET_HZ, sample_rate=wf.SAMPLE_RATE):
    """Highest normalized frequency the filters must serve: signal band plus offset."""
    return ((1 + wf.ROLLOFF) * wf.BAUD / 2 + offset_hz) / sample_rate


def fir_response(half_taps, freq):
    """Response of a symmetric FIR given by taps h(0) .. h(M) at normalized frequencies."""
    half_taps = np.asarray(half_taps)
    index = np.arange(len(half_taps))
    basis = np.where(index == 0, 1.0, 2.0) * np.cos(2 * np.pi * np.outer(freq, index))
    return basis @ half_taps


def dispersion_target(disp_psnm, freq):
    """Compensating response of register dispersion D at normalized frequency."""
    return np.exp(2j * np.pi * wf.turns_per_psnm() * disp_psnm * np.asarray(freq) ** 2)


def lsco_taps(disp_psnm, taps, band=None, stop_weight=3e-4, grid=2048):
    """Least-squares constrained taps h(0) .. h((taps-1)/2) of a symmetric dispersion FIR.

    The in-band error to the compensating response is minimized together with a
    weighted energy of the out-of-band gain, which keeps the taps small and robust
    to 10-bit quantization.
    """
    if taps % 2 == 0 or not 5 <= taps <= 25:
        raise ValueError("taps must be odd, 5 to 25")
    band = passband() if band is None else band
    half = (taps - 1) // 2
    freq = (np.arange(grid) + 0.5) / (2 * grid)
    index = np.arange(half + 1)
    basis = np.where(index == 0, 1.0, 2.0) * np.cos(2 * np.pi * np.outer(freq, index))
    inside = freq <= band
    weight = np.where(inside, 1.0, np.sqrt(stop_weight))
    target = np.where(inside, dispersion_target(disp_psnm, freq), 0.0)
    solution, *_ = scipy.linalg.lstsq(basis * weight[:, None], target * weight)
    return solution


def quantize_sec_coef(half_taps, taps=25):
    """SEC_COEF codes (RE, IM) for j = 0 to 12, 256 = 1.0, outer taps zero."""
    codes = np.zeros((13, 2), dtype=np.int64)
    count = (taps - 1) // 2 + 1
    scaled = np.asarray(half_taps)[:count] * COEF_ONE
    codes[:count, 0] = np.clip(round_half_up(scaled.real), COEF_MIN, COEF_MAX)
    codes[:count, 1] = np.clip(round_half_up(scaled.imag), COEF_MIN, COEF_MAX)
    return codes


def cascade_sec_coef(half_taps, taps, band=None, stop_weight=3e-4, grid=2048):
    """SEC_COEF codes of a cascade of sections, designed on the response of the whole cascade.

    Section 0 takes the nearest codes. Each later section is fitted in band to the exact cascade up to
    itself divided by the coded cascade before it, so the rounding error of the sections before is fed
    into it, and its codes are then improved one step at a time on the same error. Above the band the
    gain of the section itself is weighted as in lsco_taps, because the cascade before it is small there
    and would otherwise let the section grow without bound.
    """
    band = passband() if band is None else band
    count = len(half_taps)
    taps = [taps] * count if np.isscalar(taps) else list(taps)
    freq = (np.arange(grid) + 0.5) / (2 * grid)
    inside = freq <= band
    exact = np.ones(grid, dtype=complex)
    coded = np.ones(grid, dtype=complex)
    result = []
    for s in range(count):
        reach = (taps[s] - 1) // 2 + 1
        index = np.arange(reach)
        basis = np.where(index == 0, 1.0, 2.0) * np.cos(2 * np.pi * np.outer(freq, index))
        exact = exact * fir_response(np.asarray(half_taps[s])[:reach], freq)
        if s == 0:
            codes = quantize_sec_coef(half_taps[s], taps[s])
        else:
            weight = np.where(inside, coded, np.sqrt(stop_weight))
            weighted = basis * weight[:, None] / COEF_ONE
            target = np.where(inside, exact, 0.0)
            solution, *_ = scipy.linalg.lstsq(weighted, target)
            codes = np.zeros((13, 2), dtype=np.int64)
            codes[:reach, 0] = np.clip(round_half_up(solution.real), COEF_MIN, COEF_MAX)
            codes[:reach, 1] = np.clip(round_half_up(solution.imag), COEF_MIN, COEF_MAX)
            codes = _descend(codes, reach, weighted, target)
        coded = coded * fir_response((codes[:reach, 0] + 1j * codes[:reach, 1]) / COEF_ONE, freq)
        result.append(codes)
    return result


def _descend(codes, reach, weighted, target):
    """Single code steps of one tap part at a time while the weighted cascade error falls."""
    value = codes[:reach, 0] + 1j * codes[:reach, 1]
    residual = weighted @ value - target
    norms = np.sum(np.abs(weighted) ** 2, axis=0)
    improved = True
    while improved:
        improved = False
        for j in range(reach):
            for unit in (1, -1, 1j, -1j):
                step = weighted[:, j] * unit
                # change of |residual|^2 for one code step of tap j
                change = 2 * np.real(np.vdot(step, residual)) + norms[j]
                trial = value[j] + unit
                if change < -1e-12 and COEF_MIN <= trial.real <= COEF_MAX and COEF_MIN <= trial.imag <= COEF_MAX:
                    value[j] = trial
                    residual = residual + step
                    improved = True
    out = codes.copy()
    out[:reach, 0] = np.round(value.real).astype(np.int64)
    out[:reach, 1] = np.round(value.imag).astype(np.int64)
    return out


def cascade_error_db(codes, half_taps, taps, band=None, grid=2048):
    """In-band error power of the coded cascade against the exact one, relative to its power."""
    band = passband() if band is None else band
    freq = (np.arange(grid) + 0.5) / (2 * grid)
    inside = freq <= band
    taps = [taps] * len(half_taps) if np.isscalar(taps) else list(taps)
    exact = np.ones(grid, dtype=complex)
    coded = np.ones(grid, dtype=complex)
    for s, code in enumerate(codes):
        reach = (taps[s] - 1) // 2 + 1
        exact = exact * fir_response(np.asarray(half_taps[s])[:reach], freq)
        coded = coded * fir_response((code[:reach, 0] + 1j * code[:reach, 1]) / COEF_ONE, freq)
    error = np.mean(np.abs(coded[inside] - exact[inside]) ** 2) / np.mean(np.abs(exact[inside]) ** 2)
    return 10 * np.log10(error)


def sec_coef_words(codes):
    return [(int(re) & 0x3FF) | ((int(im) & 0x3FF) << 16) for re, im in codes]


def log_steps(length_km, sections, alpha_db=fiber.ALPHA_DB, factor=STEP_FACTOR):
    """Logarithmic step lengths z(n), n = 1 first, which is the step farthest from the transmitter."""
    ka = factor * fiber.neper_per_km(alpha_db)
    delta = (1 - np.exp(-ka * length_km)) / sections
    n = np.arange(1, sections + 1)
    return -np.log((1 - (sections - n + 1) * delta) / (1 - (sections - n) * delta)) / ka


def section_lengths(first_km, sections, alpha_db=fiber.ALPHA_DB, factor=STEP_FACTOR):
    """Fibre length covered by each section FIR: second half of its step and first half of the next."""
    steps = log_steps(first_km, sections, alpha_db, factor)
    return steps / 2 + np.append(steps[1:], 0.0) / 2


def longest_first_length(sections=SECTIONS, disp=fiber.DISPERSION, limit=SECTION_LIMIT_PSNM,
                         alpha_db=fiber.ALPHA_DB, factor=STEP_FACTOR):
    """Longest back-propagated length whose section FIRs all stay within the limit."""
    def excess(first_km):
        return disp * np.max(section_lengths(first_km, sections, alpha_db, factor)) - limit
    return scipy.optimize.brentq(excess, 0.1, 1000.0)


def sec_gamma(effective_km, watts_per_lsb2, gamma=fiber.GAMMA, scale=1.0):
    """SEC_GAMMA as a real number: phi = G * (|X|^2 + |Y|^2) / 2^33 rad with power in LSB^2."""
    return 2.0 ** 33 * fiber.MANAKOV * gamma * scale * effective_km * watts_per_lsb2


class DbpPlan:
    """Host settings of the bulk filter and the sections for one span."""

    def __init__(self, span_km, first_km=None, sections=SECTIONS, taps=25, watts_per_lsb2=1e-6,
                 disp=fiber.DISPERSION, gamma=fiber.GAMMA, alpha_db=fiber.ALPHA_DB,
                 factor=STEP_FACTOR, gamma_scale=1.0, band=None):
        if first_km is None:
            first_km = min(span_km, longest_first_length(sections, disp, alpha_db=alpha_db, factor=factor))
        self.span = span_km
        self.first = first_km
        self.sections = sections
        self.taps = taps
        alpha = fiber.neper_per_km(alpha_db)

        self.steps = log_steps(first_km, sections, alpha_db, factor) if sections else np.zeros(0)
        far_ends = first_km - np.concatenate([[0.0], np.cumsum(self.steps)[:-1]])
        near_ends = far_ends - self.steps
        self.effective = (np.exp(-alpha * near_ends) - np.exp(-alpha * far_ends)) / alpha

        tail = span_km - first_km + (self.steps[0] / 2 if sections else 0.0)
        self.bulk_disp = fiber.register_dispersion(tail, disp)
        self.section_disp = fiber.register_dispersion(section_lengths(first_km, sections, alpha_db, factor), disp) \
            if sections else np.zeros(0)
        self.half_taps = [lsco_taps(d, taps, band) for d in self.section_disp]
        self.gamma_real = np.array([sec_gamma(l, watts_per_lsb2, gamma, gamma_scale) for l in self.effective])

    def registers(self):
        """Register values in the order of the section page."""
        rows = []
        for s in range(self.sections):
            rows.append({
                "SEC_CTRL.TAPS": self.taps,
                "SEC_DISP": int(round_half_up(self.section_disp[s])),
                "SEC_GAMMA": int(np.clip(round_half_up(self.gamma_real[s]), 0, GAMMA_MAX)),
                "SEC_COEF": sec_coef_words(quantize_sec_coef(self.half_taps[s], self.taps)),
            })
        return {"CD_DISP": int(round_half_up(self.bulk_disp)), "sections": rows}

    def total_disp(self):
        return self.bulk_disp + float(np.sum(self.section_disp))


def band_edge(lanes, offset_hz=MAX_OFFSET_HZ):
    """CD_EDGE that keeps the signal band plus the offset range."""
    return int(np.ceil(passband(offset_hz) * 4 * lanes))


def skew_taps(fraction, band=0.3, grid=512):
    """Real 8-tap fractional-delay filter delaying by fraction (0 <= fraction < 1) samples."""
    freq = np.linspace(0, band, grid)
    lags = np.arange(SKEW_TAPS) - SKEW_CENTRE
    basis = np.exp(-2j * np.pi * np.outer(freq, lags))
    target = np.exp(-2j * np.pi * freq * fraction)
    stacked = np.concatenate([basis.real, basis.imag])
    solution, *_ = scipy.linalg.lstsq(stacked, np.concatenate([target.real, target.imag]))
    return solution


def skew_registers(delays):
    """ING_SKEW_INT word and ING_SKEW_COEF codes for four lane delays in samples (0 to 7.99)."""
    word = 0
    codes = np.zeros((4, SKEW_TAPS), dtype=np.int64)
    for lane, delay in enumerate(delays):
        whole = int(np.floor(delay))
        if not 0 <= whole <= 7:
            raise ValueError("lane delay out of range")
        word |= whole << (4 * lane)
        codes[lane] = np.clip(round_half_up(skew_taps(delay - whole) * SKEW_ONE), -SKEW_LIMIT, SKEW_LIMIT)
    return word, codes


def main():
    parser = argparse.ArgumentParser(description="host coefficients of the bulk filter and the sections")
    parser.add_argument("--span", type=float, default=250.0, help="km")
    parser.add_argument("--first", type=float, default=None, help="back-propagated length, km")
    parser.add_argument("--sections", type=int, default=SECTIONS)
    parser.add_argument("--taps", type=int, default=25)
    parser.add_argument("--watts-per-lsb2", type=float, default=1e-6)
    args = parser.parse_args()

    plan = DbpPlan(args.span, args.first, args.sections, args.taps, args.watts_per_lsb2)
    regs = plan.registers()
    print(f"first {plan.first:.2f} km, CD_DISP {regs['CD_DISP']}")
    print("section  step_km  leff_km  SEC_DISP  SEC_GAMMA  h0")
    for s, row in enumerate(regs["sections"]):
        h0 = quantize_sec_coef(plan.half_taps[s], plan.taps)[0]
        print(f"{s:7d}  {plan.steps[s]:7.2f}  {plan.effective[s]:7.3f}  {row['SEC_DISP']:8d}  "
              f"{row['SEC_GAMMA']:9d}  {h0[0]:+d}{h0[1]:+d}j")


if __name__ == "__main__":
    main()
