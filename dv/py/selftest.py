import os
import sys
import time
import traceback

import numpy as np

import channel as ch
import coefs
import fiber
import float_chain as fc
import waveform as wf

CHECKS = []
BUILD = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "py")


def check(function):
    CHECKS.append(function)
    return function


def snr_db(got, want):
    return wf.db(np.mean(np.abs(want) ** 2) / np.mean(np.abs(got - want) ** 2))


def bandlimited(rng, count, band=0.27):
    noise = rng.normal(size=(2, count)) + 1j * rng.normal(size=(2, count))
    spectrum = np.fft.fft(noise, axis=1)
    spectrum[:, np.abs(np.fft.fftfreq(count)) > band] = 0
    return np.fft.ifft(spectrum, axis=1)


@check
def channel_clean_symbols():
    field, sent, _ = ch.LinearChannel("16qam", chunk_symbols=1024).record(8192)
    got = ch.matched_filter(field)[:, 200:-200]
    value = snr_db(got, sent[:, 200:-200])
    assert value > 50, f"clean matched-filter SNR {value:.1f} dB"


@check
def channel_chunking_is_seamless():
    one = ch.LinearChannel("64qam", 2000.0, 12.0, 3e8, 1e5, chunk_symbols=4096, seed=4).record(6000)
    two = ch.LinearChannel("64qam", 2000.0, 12.0, 3e8, 1e5, chunk_symbols=1000, seed=4).record(6000)
    assert np.array_equal(one[2], two[2]), "bits depend on the chunk size"
    # noise and phase noise are drawn per chunk, so only the clean part is compared
    for disp, chunk in ((2000.0, 1000), (-7500.0, 100)):
        one = ch.LinearChannel("64qam", disp, chunk_symbols=4096, seed=4).record(6000)
        two = ch.LinearChannel("64qam", disp, chunk_symbols=chunk, seed=4).record(6000)
        assert np.max(np.abs(one[0] - two[0])) < 1e-12, f"field depends on the chunk size at {disp} ps/nm"


@check
def channel_record_file_round_trip():
    tmp = os.path.join(BUILD, "selftest_record")
    channel = ch.LinearChannel("64qam", -1200.0, 18.0, 5e8, 1e5, seed=12, chunk_symbols=1000)
    ch.write_record(tmp, channel, 5000)
    field, bits = ch.read_record(tmp, "64qam")
    again = ch.LinearChannel("64qam", -1200.0, 18.0, 5e8, 1e5, seed=12, chunk_symbols=1000).record(5000)
    assert np.array_equal(bits, again[2])
    assert np.max(np.abs(field - again[0])) < 1e-6


@check
def channel_noise_sets_snr():
    field, sent, _ = ch.LinearChannel("qpsk", snr_db=15.0, chunk_symbols=4096).record(16384)
    value = snr_db(ch.matched_filter(field)[:, 200:-200], sent[:, 200:-200])
    assert abs(value - 15.0) < 0.15, f"measured {value:.2f} dB for 15 dB"


@check
def channel_dispersion_undone_by_bulk_filter():
    lanes = 256
    for disp in (3000.0, -3000.0):
        field, sent, _ = ch.LinearChannel("qpsk", disp, chunk_symbols=2048).record(8192)
        delay = lanes
        out = fc.bulk_cd(np.pad(field, ((0, 0), (0, delay))), disp, lanes)[:, delay:]
        value = snr_db(ch.matched_filter(out)[:, 500:-500], sent[:, 500:-500])
        assert value > 30, f"{disp} ps/nm compensated to {value:.1f} dB"


@check
def fiber_linear_equals_channel():
    rng = np.random.default_rng(2)
    bits = wf.random_bits(rng, (2048, 2), "16qam").transpose(1, 0, 2)
    span = fiber.Span("16qam", 80.0, 10.0, 8, gamma=0.0, noise=False)
    field, _ = span.run(bits)
    linear, _, _ = ch.LinearChannel("16qam", span.register_dispersion(), bits=bits, chunk_symbols=2048).record(2048)
    gain = np.vdot(linear, field) / np.vdot(linear, linear)
    value = snr_db(gain * linear, field)
    assert value > 45, f"split-step with gamma 0 against the linear channel: {value:.1f} dB"


@check
def fiber_spm_phase_of_cw():
    power = 0.05
    field = np.full((2, 1024), np.sqrt(power / 2), dtype=complex)
    out, _ = fiber.propagate(field, wf.BAUD * 8, 50.0)
    alpha = fiber.neper_per_km(fiber.ALPHA_DB)
    expected = fiber.MANAKOV * fiber.GAMMA * power * (1 - np.exp(-alpha * 50.0)) / alpha
    assert abs(np.angle(out[0, 0]) - expected) < 1e-9, f"phase {np.angle(out[0, 0])} for {expected}"
    loss = np.sum(np.abs(out[:, 0]) ** 2) / power
    assert abs(wf.db(loss) + 10.0) < 1e-9, f"loss {wf.db(loss):.3f} dB over 50 km"


@check
def fiber_step_count_converged():
    rng = np.random.default_rng(3)
    bits = wf.random_bits(rng, (1024, 2), "16qam").transpose(1, 0, 2)
    coarse, _ = fiber.Span("16qam", 250.0, 18.0, 8, phase_step=0.005, noise=False).run(bits)
    fine, _ = fiber.Span("16qam", 250.0, 18.0, 8, phase_step=0.00125, noise=False).run(bits)
    value = snr_db(coarse, fine)
    assert value > 30, f"phase step 0.005 against 0.00125 rad: {value:.1f} dB"


@check
def fiber_ase_level():
    rng = np.random.default_rng(4)
    bits = wf.random_bits(rng, (4096, 2), "qpsk").transpose(1, 0, 2)
    clean, _ = fiber.Span("qpsk", 200.0, 5.0, 4, gamma=0.0, noise=False).run(bits)
    noisy, _ = fiber.Span("qpsk", 200.0, 5.0, 4, gamma=0.0, noise=True, seed=9).run(bits)
    measured = np.mean(np.abs(noisy - clean) ** 2)
    expected = fiber.ase_density(200.0) * wf.SAMPLE_RATE
    assert abs(measured / expected - 1) < 0.05, f"ASE {measured:.3e} W per sample, expected {expected:.3e}"


@check
def lsco_response_matches_target():
    freq = np.linspace(0, coefs.passband(), 500)
    for disp, taps, bound in ((150.0, 25, -38.0), (-150.0, 17, -35.0), (60.0, 9, -33.0)):
        half = coefs.lsco_taps(disp, taps)
        codes = coefs.quantize_sec_coef(half, taps)
        assert codes.min() >= -512 and codes.max() <= 511
        assert not codes[(taps + 1) // 2:].any(), "taps outside the count are not zero"
        target = coefs.dispersion_target(disp, freq)
        phase_error = np.max(np.abs(np.angle(coefs.fir_response(half, freq) / target)))
        quantized = coefs.fir_response((codes[:, 0] + 1j * codes[:, 1]) / 256.0, freq)
        error = wf.db(np.mean(np.abs(quantized - target) ** 2))
        assert phase_error < 0.05, f"{disp} ps/nm {taps} taps: phase error {phase_error:.3f} rad"
        assert error < bound, f"{disp} ps/nm {taps} taps: quantized error {error:.1f} dB"


@check
def cascade_codes_hold_the_error():
    plan = coefs.DbpPlan(250.0)
    freq = np.linspace(0, 0.5, 1001)
    # cascades and the error each must reach: near one section for 25 taps, well below the nearest codes for 13
    for half_taps, taps, margin in (([coefs.lsco_taps(120.0, 25)] * 6, 25, 1.0),
                                    ([coefs.lsco_taps(-150.0, 13)] * 6, 13, 8.0), (plan.half_taps, plan.taps, 1.0)):
        joint = coefs.cascade_sec_coef(half_taps, taps)
        nearest = [coefs.quantize_sec_coef(h, taps) for h in half_taps]
        assert np.array_equal(joint[0], nearest[0]), "section 0 does not take the nearest codes"
        for codes, near in zip(joint, nearest):
            assert codes.min() >= -512 and codes.max() <= 511
            assert not codes[(taps + 1) // 2:].any(), "taps outside the count are not zero"
            gain = [np.max(np.abs(coefs.fir_response((c[:, 0] + 1j * c[:, 1]) / 256.0, freq))) for c in (codes, near)]
            assert gain[0] < 1.05 * gain[1], f"{taps} taps: section gain {gain[0]:.3f}, nearest codes {gain[1]:.3f}"
        single = coefs.cascade_error_db(nearest[:1], half_taps[:1], taps)
        cascade = coefs.cascade_error_db(joint, half_taps, taps)
        plain = coefs.cascade_error_db(nearest, half_taps, taps)
        if margin < 2.0:
            assert cascade < single + margin, f"{taps} taps: cascade {cascade:.1f} dB, one section {single:.1f} dB"
        else:
            assert cascade < plain - margin, f"{taps} taps: cascade {cascade:.1f} dB, nearest codes {plain:.1f} dB"


@check
def logarithmic_steps():
    steps = coefs.log_steps(100.0, 2, factor=0.4)
    assert abs(steps[0] - 70) < 0.5 and abs(steps[1] - 30) < 0.5, f"steps {steps}"
    steps = coefs.log_steps(41.0, 6)
    assert abs(np.sum(steps) - 41.0) < 1e-9 and np.all(np.diff(steps) < 0)
    first = coefs.longest_first_length()
    widest = fiber.DISPERSION * np.max(coefs.section_lengths(first, 6))
    assert abs(widest - coefs.SECTION_LIMIT_PSNM) < 1e-6


@check
def plan_dispersion_adds_up():
    plan = coefs.DbpPlan(250.0, sections=6)
    assert abs(plan.total_disp() - fiber.register_dispersion(250.0)) < 1e-9
    regs = plan.registers()
    assert all(abs(row["SEC_DISP"]) <= coefs.SECTION_LIMIT_PSNM for row in regs["sections"])
    assert abs(regs["CD_DISP"]) <= 7500


@check
def sec_gamma_gives_physical_phase():
    watts_per_lsb2 = 1e-6
    plan = coefs.DbpPlan(250.0, sections=6, watts_per_lsb2=watts_per_lsb2)
    for s, row in enumerate(plan.registers()["sections"]):
        gamma_code = row["SEC_GAMMA"]
        sample = (300, -200, 150, 250)
        power = sum(v * v for v in sample)
        p = (power + 8) >> 4
        q = (512 * p + 256) >> 9
        phase_code = min((gamma_code * q + (1 << 17)) >> 18, 4095)
        physical = fiber.MANAKOV * fiber.GAMMA * plan.effective[s] * power * watts_per_lsb2
        assert abs(phase_code / 2048 - physical) < 0.01 * physical + 1 / 2048, \
            f"section {s}: {phase_code / 2048:.4f} rad against {physical:.4f} rad"


@check
def skew_filter_delays():
    rng = np.random.default_rng(5)
    signal = bandlimited(rng, 4096)[0]
    delays = (0.0, 2.37, 5.5, 7.81)
    word, codes = coefs.skew_registers(delays)
    for lane, delay in enumerate(delays):
        whole = (word >> (4 * lane)) & 7
        # a[i] = sum_j c_j d[i + 3 - j - whole]
        padded = np.pad(signal, (16, 16))
        out = np.zeros(len(signal), dtype=complex)
        for j in range(8):
            out += codes[lane, j] * padded[16 + 3 - j - whole:16 + 3 - j - whole + len(signal)]
        out /= coefs.SKEW_ONE
        freq = np.fft.fftfreq(len(signal))
        ideal = np.fft.ifft(np.fft.fft(signal) * np.exp(-2j * np.pi * freq * delay))
        value = snr_db(out[50:-50], ideal[50:-50])
        assert value > 35, f"lane {lane} delay {delay}: {value:.1f} dB"


@check
def overlap_save_equals_convolution():
    lanes = 256
    signal, _, _ = ch.LinearChannel("16qam", chunk_symbols=4096, seed=6).record(8 * lanes)
    for disp in (7500.0, -7500.0, 3350.0):
        out = fc.bulk_cd(signal, disp, lanes, edge=coefs.band_edge(lanes))
        freq = np.fft.fftfreq(signal.shape[1])
        ideal = np.fft.ifft(np.fft.fft(signal, axis=1) * coefs.dispersion_target(disp, freq)
                            * np.exp(-2j * np.pi * freq * lanes), axis=1)
        value = snr_db(out[:, 4 * lanes:-4 * lanes], ideal[:, 4 * lanes:-4 * lanes])
        assert value > 35, f"{disp} ps/nm: {value:.1f} dB against linear convolution"


@check
def sections_without_gamma_are_linear():
    rng = np.random.default_rng(7)
    lanes = 256
    signal = 100 * bandlimited(rng, 8192, band=coefs.passband())
    plan = coefs.DbpPlan(250.0, sections=6, watts_per_lsb2=0.0)
    chain = fc.bulk_cd(signal, plan.bulk_disp, lanes, edge=coefs.band_edge(lanes))
    for s in range(plan.sections):
        chain = fc.dbp_section(chain, 0.0, plan.half_taps[s])
    single = fc.bulk_cd(signal, plan.total_disp(), lanes, edge=coefs.band_edge(lanes))
    value = snr_db(chain[:, 1000:-1000], single[:, 1000:-1000])
    assert value > 30, f"bulk plus six sections against one filter: {value:.1f} dB"


@check
def section_rotation_and_smoothing():
    phi = np.linspace(0, 0.5, 11)
    assert np.allclose(np.abs(fc.rotation(phi, 1)), np.sqrt(1 + phi ** 2))
    assert np.all(np.abs(fc.rotation(phi, 2) - np.exp(-1j * phi)) <= phi ** 3 / 6 + 1e-12)
    rng = np.random.default_rng(11)
    samples = 100 * bandlimited(rng, 1024)
    identity = np.array([1.0])
    plain = fc.dbp_section(samples, 30000.0, identity)
    assert np.allclose(fc.dbp_section(samples, 30000.0, identity, smooth=(512, 0, 0)), plain)
    expected = samples * np.exp(-1j * 30000.0 * np.sum(np.abs(samples) ** 2, axis=0) / 2 ** 33)
    assert np.allclose(plain, expected)


def chain_run(fmt, snr, jones_seed=5, seed=3, symbols=16384):
    jones = wf.rotation_matrix(np.random.default_rng(jones_seed))
    field, _, bits = ch.LinearChannel(fmt, 1000.0, snr, 1e9, 100e3, jones, seed).record(symbols)
    return fc.run(field, bits, fc.Settings(fmt, bulk_disp=1000.0))


@check
def chain_recovers_qpsk():
    result = chain_run("qpsk", 20.0)
    assert abs(result.snr_db - 20.0) < 0.5, f"effective SNR {result.snr_db:.2f} dB at 20 dB"
    assert result.ber == 0.0 and result.slips == 0


@check
def chain_recovers_qam():
    for fmt, snr in (("16qam", 20.0), ("64qam", 22.0)):
        result = chain_run(fmt, snr)
        assert abs(result.snr_db - snr) < 0.5, f"{fmt}: effective SNR {result.snr_db:.2f} dB at {snr} dB"
        assert result.slips == 0


@check
def jones_rotation_keeps_snr():
    values = [chain_run("16qam", 16.0, jones_seed=j).snr_db for j in (11, 12, 13)]
    spread = max(values) - min(values)
    assert spread < 0.1, f"SNR over three Jones rotations {values}"


@check
def demapper_labels_and_scale():
    rng = np.random.default_rng(8)
    for fmt, info in wf.FORMATS.items():
        bits = wf.random_bits(rng, (2000,), fmt)
        grid = info["grid"] * np.sqrt(wf.mean_energy(fmt))
        llr = fc.demap(wf.map_bits(bits, fmt) * grid, fmt)
        assert np.array_equal(llr < 0, bits == 1), f"{fmt} hard decisions differ from the labels"
    assert abs(fc.demap(np.array([512 + 0j]), "qpsk")[0, 0] - 4.0) < 1e-12


@check
def quantize_rounds_and_saturates():
    assert fc.quantize(np.array([0.5, -0.5, 1.49, -1.5]), 10).tolist() == [1, 0, 1, -1]
    assert fc.quantize(np.array([1000.0, -1000.0]), 10).tolist() == [511, -511]
    assert fc.quantize(np.array([7.0]), 8, 10).tolist() == [8.0]


@check
def dbp_beats_cd_only():
    rng = np.random.default_rng(9)
    bits = wf.random_bits(rng, (4096, 2), "16qam").transpose(1, 0, 2)
    span = fiber.Span("16qam", 250.0, 17.0, 8, seed=10)
    field, _ = span.run(bits)
    power_lsb2 = 4 * (4 * fc.ADC_RMS) ** 2
    lsb = np.sqrt(power_lsb2 / wf.dbm_to_watt(17.0))
    plan = coefs.DbpPlan(250.0, sections=6, watts_per_lsb2=1 / lsb ** 2)
    linear = fc.run(field, bits, fc.Settings("16qam", bulk_disp=span.register_dispersion()),
                    lsb_per_unit=lsb, periodic=True)
    dbp = fc.run(field, bits, fc.Settings("16qam", bulk_disp=plan.bulk_disp, plan=plan),
                 lsb_per_unit=lsb, periodic=True)
    assert dbp.snr_db > linear.snr_db + 2.0, f"dbp {dbp.snr_db:.2f} dB, cd-only {linear.snr_db:.2f} dB"


def main():
    only = sys.argv[1:]
    passed = failed = 0
    for function in CHECKS:
        if only and function.__name__ not in only:
            continue
        start = time.time()
        try:
            function()
        except Exception:
            failed += 1
            print(f"FAIL  {function.__name__}")
            traceback.print_exc(limit=2)
        else:
            passed += 1
            print(f"pass  {function.__name__} ({time.time() - start:.1f} s)")
    print(f"selftest: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
