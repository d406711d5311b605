import argparse
import os
import time

import numpy as np
import scipy.special

import coefs
import fiber
import float_chain as fc
import waveform as wf

NOMINAL_POWER_LSB2 = 4 * (4 * fc.ADC_RMS) ** 2


def q_db(ber):
    if ber <= 0:
        return float("inf")
    return 20 * np.log10(np.sqrt(2) * scipy.special.erfcinv(2 * ber))


def measure(field, bits, fmt, launch_dbm, plan, bulk_disp, taylor):
    lsb_per_unit = np.sqrt(NOMINAL_POWER_LSB2 / wf.dbm_to_watt(launch_dbm))
    settings = fc.Settings(fmt, bulk_disp=bulk_disp, plan=plan, taylor=taylor)
    return fc.run(field, bits, settings, lsb_per_unit=lsb_per_unit, periodic=True)


def sweep(launches, symbols, span_km, sections, taps, oversampling, phase_step, seed, fmt="16qam"):
    rng = np.random.default_rng(seed)
    bits = wf.random_bits(rng, (symbols, 2), fmt).transpose(1, 0, 2)
    rows = []
    for launch in launches:
        span = fiber.Span(fmt, span_km, launch, oversampling, phase_step=phase_step, seed=seed + 1)
        field, _ = span.run(bits)
        watts_per_lsb2 = wf.dbm_to_watt(launch) / NOMINAL_POWER_LSB2
        plan = coefs.DbpPlan(span_km, sections=sections, taps=taps, watts_per_lsb2=watts_per_lsb2)
        linear = measure(field, bits, fmt, launch, None, span.register_dispersion(), 0)
        dbp = [measure(field, bits, fmt, launch, plan, plan.bulk_disp, taylor) for taylor in (0, 1, 2)]
        gammas = plan.registers()["sections"]
        saturated = any(row["SEC_GAMMA"] == coefs.GAMMA_MAX for row in gammas)
        rows.append((launch, span.ase_snr_db(), linear, dbp, span.steps, saturated))
    return rows, plan


def report(rows, plan, out):
    lines = [
        f"16QAM, {plan.span:.0f} km, {plan.sections} sections over the first {plan.first:.1f} km, "
        f"{plan.taps} taps, dbp with exact rotation and first- and second-order Taylor rotation",
        "launch_dBm  ase_snr_dB  cd_snr_dB  dbp_snr_dB  dbp_t1_dB  dbp_t2_dB  cd_Q_dB  dbp_Q_dB  "
        "cd_ber    dbp_ber   steps",
    ]
    for launch, ase, linear, dbp, steps, saturated in rows:
        mark = " gamma saturated" if saturated else ""
        lines.append(f"{launch:10.1f}  {ase:10.2f}  {linear.snr_db:9.2f}  {dbp[0].snr_db:10.2f}  "
                     f"{dbp[1].snr_db:9.2f}  {dbp[2].snr_db:9.2f}  {q_db(linear.ber):7.2f}  "
                     f"{q_db(dbp[0].ber):8.2f}  {linear.ber:.2e}  {dbp[0].ber:.2e}  {steps:5d}{mark}")
    best = max(rows, key=lambda row: row[3][0].snr_db)
    best_linear = max(rows, key=lambda row: row[2].snr_db)
    launch, _, linear, dbp, _, _ = best
    lines.append(f"dbp peak at {launch:.1f} dBm: gain {dbp[0].snr_db - linear.snr_db:.2f} dB SNR, "
                 f"{q_db(dbp[0].ber) - q_db(linear.ber):.2f} dB Q over cd-only at the same launch "
                 f"(Taylor 1: {dbp[1].snr_db - linear.snr_db:.2f} dB, Taylor 2: {dbp[2].snr_db - linear.snr_db:.2f} dB)")
    lines.append(f"peak to peak: {dbp[0].snr_db - best_linear[2].snr_db:.2f} dB SNR "
                 f"(cd-only peak {best_linear[2].snr_db:.2f} dB at {best_linear[0]:.1f} dBm)")
    text = "\n".join(lines)
    print(text)
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "w") as handle:
        handle.write(text + "\n")


def main():
    parser = argparse.ArgumentParser(description="cd-only against dbp in the double-precision chain")
    parser.add_argument("--long", action="store_true", help="longer records and a finer launch grid")
    parser.add_argument("--span", type=float, default=250.0, help="km")
    parser.add_argument("--sections", type=int, default=coefs.SECTIONS)
    parser.add_argument("--taps", type=int, default=25)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--out", default="build/py/dbp_gain.txt")
    args = parser.parse_args()

    if args.long:
        launches, symbols, oversampling, phase_step = np.arange(10.0, 21.5, 1.0), 1 << 15, 16, 0.002
    else:
        launches, symbols, oversampling, phase_step = np.arange(12.0, 20.5, 2.0), 1 << 13, 8, 0.005
    start = time.time()
    rows, plan = sweep(launches, symbols, args.span, args.sections, args.taps, oversampling,
                       phase_step, args.seed)
    report(rows, plan, args.out)
    print(f"{symbols} symbols per launch power, {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
