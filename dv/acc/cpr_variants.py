#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import accuracy as acc  # noqa: E402

VARIANTS = os.path.join(acc.BUILD, "cpr_variants")
MODEL_CPR = os.path.join(acc.ROOT, "dv", "model", "ldbm_cpr.c")

ROTATION = "u.re = (int32_t)ldbm_asr((int64_t)z->re * c + (int64_t)z->im * s + 64, 7);\n" \
           "                u.im = (int32_t)ldbm_asr((int64_t)z->im * c - (int64_t)z->re * s + 64, 7);"
TABLE = "*c = round_real(128.0 * cos(2.0 * PI * (b - 16) / 128.0));\n" \
        "    *s = round_real(128.0 * sin(2.0 * PI * (b - 16) / 128.0));"
ERROR = "e_re = ldbm_round((int64_t)u.re - a.re, error_shift[word->format], 7);\n" \
        "                e_im = ldbm_round((int64_t)u.im - a.im, error_shift[word->format], 7);"

# each variant changes one step of the phase search in a copy of the model, never in the model itself
CHANGES = {
    "model": [],
    "fine test rotation": [
        (TABLE, "*c = round_real(16384.0 * cos(2.0 * PI * (b - 16) / 128.0));\n"
                "    *s = round_real(16384.0 * sin(2.0 * PI * (b - 16) / 128.0));"),
        (ROTATION, ROTATION.replace("+ 64, 7)", "+ 8192, 14)"))],
    "error not rounded": [
        (ERROR, "e_re = ldbm_sat((int64_t)u.re - a.re, 7 + error_shift[word->format]);\n"
                "                e_im = ldbm_sat((int64_t)u.im - a.im, 7 + error_shift[word->format]);")],
    "error not saturated": [
        (ERROR, ERROR.replace(", 7);", ", 12);"))],
    "error 8 bits": [
        (ERROR, ERROR.replace(", 7);", ", 8);"))],
    "64QAM error in g/16": [
        (ERROR, ERROR.replace("error_shift[word->format]", "(word->format == 2 ? 3 : error_shift[word->format])"))],
}


def build(name):
    folder = os.path.join(VARIANTS, name.replace(" ", "_"))
    os.makedirs(folder, exist_ok=True)
    with open(MODEL_CPR) as handle:
        text = handle.read()
    for old, new in CHANGES[name]:
        if old not in text:
            raise RuntimeError("variant %s: the model has no line %r" % (name, old.split("\n")[0]))
        text = text.replace(old, new)
    source = os.path.join(folder, "ldbm_cpr.c")
    with open(source, "w") as handle:
        handle.write('#include "%s"\n' % os.path.join(acc.ROOT, "dv", "model", "ldbm.h"))
        handle.write(text.replace('#include "ldbm.h"\n', ""))
    library = os.path.join(folder, "libacc.so")
    sources = [source if os.path.basename(path) == "ldbm_cpr.c" else path for path in acc.SOURCES]
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", library] + sources + ["-lm"], check=True)
    return library


def run(job):
    name, library, row, args = job
    acc.LIBRARY = library
    result = acc.run_row((row, args))
    return name, row, result


def main():
    parser = argparse.ArgumentParser(description="bit-true chain with one step of the phase search changed")
    parser.add_argument("--formats", default="64qam")
    parser.add_argument("--snrs", default="10,15")
    parser.add_argument("--rows", default=None)
    parser.add_argument("--variants", default=",".join(CHANGES))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=os.path.join(acc.BUILD, "cpr_variants.txt"))
    args, rest = parser.parse_known_args()
    # the remaining options are those of the accuracy measurement, with the bit-true chain alone
    chain_args = acc.main_parser().parse_args(rest + ["--chains", "bit_true"])

    names = args.variants.split(",")
    libraries = {name: build(name) for name in names}
    rows = acc.row_set(args.formats.split(","), [float(s) for s in args.snrs.split(",")])
    if args.rows is not None:
        keep = {int(r) for r in args.rows.split(",")}
        rows = [row for row in rows if row.index in keep]
    begin = time.time()
    jobs = [(name, libraries[name], row, chain_args) for row in rows for name in names]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run, jobs))

    lines = ["%-26s %-22s %8s %6s %7s" % ("row", "phase search", "bit_dB", "slips", "counted")]
    for name, row, result in results:
        lines.append("%-26s %-22s %8.3f %6d %7d" % (row.label(), name, result["bit_true"], result["slips_bit_true"],
                                                   result["counted_bit_true"]))
    lines.append("run time %.0f s" % (time.time() - begin))
    text = "\n".join(lines)
    print(text)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
