import argparse
import os
import time

import numpy as np

import channel as ch
import coefs
import float_chain as fc
import waveform as wf

SPEC_WIDTHS = {"adc": 8, "ingress": 10, "bulk": 10, "section": 10, "mimo": 12, "foe": 12, "cpr": 12}
SAMPLE_BOUNDARIES = ("ingress", "bulk", "section")
SYMBOL_BOUNDARIES = ("mimo", "foe", "cpr")

# near one bit per bit the GMI hardly moves with SNR, so no equivalent SNR is given there
GMI_CEILING = 0.99


def variants(sample_widths, symbol_widths):
    rows = [(f"samples {w}", {name: w for name in SAMPLE_BOUNDARIES}) for w in sample_widths]
    rows += [(f"symbols {w}", {name: w for name in SYMBOL_BOUNDARIES}) for w in symbol_widths]
    rows.append(("spec widths", dict(SPEC_WIDTHS)))
    return rows


def record(fmt, snr_db, symbols, seed):
    plan = coefs.DbpPlan(100.0, sections=coefs.SECTIONS, taps=25, watts_per_lsb2=0.0)
    jones = wf.rotation_matrix(np.random.default_rng(seed + 7))
    channel = ch.LinearChannel(fmt, plan.total_disp(), snr_db, 1e9, 100e3, jones, seed)
    field, _, bits = channel.record(symbols)
    return field, bits, plan


def gmi_slope(result, fmt, scale, step_db=0.25, seed=5):
    """GMI change per dB of SNR, from the float symbols with a little noise added."""
    rng = np.random.default_rng(seed)
    sent = wf.map_bits(result.bits, fmt)
    noise_now = np.mean(np.abs(result.symbols - sent) ** 2)
    extra = noise_now * (wf.undb(step_db) - 1)
    noisy = result.symbols + np.sqrt(extra / 2) * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    lower = fc.gmi(fc.demap(noisy * grid, fmt, scale), result.bits)
    return (fc.gmi(result.llr, result.bits) - lower) / step_db


def llr_penalty(result, fmt, scale):
    """Equivalent SNR penalty of 5-bit LLRs at a given LLR_SCALE against unquantized LLRs."""
    grid = wf.FORMATS[fmt]["grid"] * np.sqrt(wf.mean_energy(fmt))
    exact = fc.gmi(result.llr, result.bits)
    if exact > GMI_CEILING:
        return float("nan")
    quantized = fc.gmi(fc.quantize(fc.demap(result.symbols * grid, fmt, scale), fc.LLR_BITS), result.bits)
    slope = gmi_slope(result, fmt, 256)
    return (exact - quantized) / slope if slope > 0 else float("nan")


def main():
    parser = argparse.ArgumentParser(description="effective SNR penalty of boundary word lengths")
    parser.add_argument("--long", action="store_true", help="SNR 10 to 20 dB in 1 dB steps, longer records")
    parser.add_argument("--symbols", type=int, default=None)
    parser.add_argument("--formats", default="qpsk,16qam,64qam")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--out", default="build/py/sweep.txt")
    args = parser.parse_args()

    if args.long:
        snrs, symbols = np.arange(10.0, 20.5, 1.0), args.symbols or 1 << 15
        sample_widths, symbol_widths, scales = (8, 9, 10, 11, 12), (10, 11, 12, 13, 14), (128, 256, 512)
    else:
        snrs, symbols = (10.0, 15.0, 20.0), args.symbols or 1 << 12
        sample_widths, symbol_widths, scales = (9, 10, 11), (11, 12, 13), (256, 512)
    rows = variants(sample_widths, symbol_widths)

    start = time.time()
    header = ["format", "snr_dB", "float_dB"] + [name.replace(" ", "") for name, _ in rows] \
        + [f"llr5@{s}" for s in scales] + ["slips"]
    lines = ["  ".join(f"{h:>10}" for h in header)]
    worst = {}
    for fmt in args.formats.split(","):
        for snr in snrs:
            field, bits, plan = record(fmt, snr, symbols, args.seed)
            reference = fc.run(field, bits, fc.Settings(fmt, bulk_disp=plan.bulk_disp, plan=plan))
            cells = [fmt, f"{snr:.1f}", f"{reference.snr_db:.2f}"]
            # equalizer taps of the float run are reused, so a penalty is not lost in adaptation noise
            for name, widths in rows:
                settings = fc.Settings(fmt, bulk_disp=plan.bulk_disp, plan=plan, widths=widths,
                                       mimo_fixed=reference.taps)
                penalty = reference.snr_db - fc.run(field, bits, settings).snr_db
                if not reference.slips:
                    worst[name] = max(worst.get(name, -np.inf), penalty)
                cells.append(f"{penalty:.3f}")
            for scale in scales:
                penalty = llr_penalty(reference, fmt, scale)
                if np.isnan(penalty):
                    cells.append("-")
                    continue
                if not reference.slips:
                    worst[f"llr5@{scale}"] = max(worst.get(f"llr5@{scale}", -np.inf), penalty)
                cells.append(f"{penalty:.3f}")
            cells.append(str(reference.slips))
            lines.append("  ".join(f"{c:>10}" for c in cells))
    lines.append("worst penalty over the rows without slips (dB): " + ", ".join(f"{k} {v:.3f}" for k, v in worst.items()))
    lines.append("a penalty is the float effective SNR minus that with the widths given and the float "
                 "run's equalizer taps, and cycle slips of the float run (slips column) make a row unreliable")
    lines.append(f"{symbols} symbols per point, linear channel with 1 GHz offset, 100 kHz linewidth, "
                 f"Jones rotation, {plan.total_disp():.0f} ps/nm over the bulk filter and six sections")
    text = "\n".join(lines)
    print(text)
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    print(f"{time.time() - start:.0f} s, table in {args.out}")


if __name__ == "__main__":
    main()
