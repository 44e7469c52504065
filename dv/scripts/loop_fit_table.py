#!/usr/bin/env python3
"""Write the acquisition fit tables (rtl/loops/crz_loop_fit_pkg.sv, optionally a C header)."""
import argparse
import math
import pathlib
import sys
from fractions import Fraction

# Per build: lanes, window clocks C, prior weight LAMBDA, table length N_MAX
BUILDS = ((8, 4, 28, 40), (4, 8, 225, 80))
FIT_SHIFT = 24
FIRST_K = 7
LEAD = 6
# Fit clocks end FIT_SPAN clocks after the coarse window, a clock whose offset reaches OUTLIER
# is rejected, and the 12 low bits of the expected offset (CODE_STEP) are taken from it
FIT_SPAN = {8: 40, 4: 80}
OUTLIER = 3 * 2**17
CODE_STEP = 2**12


def round_half_away(value):
    value = Fraction(value)
    magnitude = abs(value)
    whole = math.floor(magnitude + Fraction(1, 2))
    return whole if value >= 0 else -whole


def fit_row(window, prior, n):
    times = list(range(-window + 1, 1)) + list(range(FIRST_K, FIRST_K + n))
    count = len(times)
    sum_k = sum(times)
    sum_k2 = sum(k * k for k in times)
    landing = n + FIRST_K - 1 + LEAD
    det = count * (sum_k2 + prior) - sum_k * sum_k
    scale = 2**FIT_SHIFT
    a = round_half_away(Fraction(scale * (sum_k2 + prior - landing * sum_k), det))
    b = round_half_away(Fraction(scale * (count * landing - sum_k), det))
    cf = round_half_away(Fraction(-scale * sum_k, det))
    df = round_half_away(Fraction(scale * count, det))
    return a, b, cf, df


def tables():
    ktab = [round_half_away(Fraction(2**22) / Fraction(math.pi * (1 + m / 64))) for m in range(64)]
    quarter = [round_half_away(Fraction(2**14 * math.sin(2 * math.pi * i / 1024))) for i in range(257)]
    r10 = [round_half_away(Fraction(2**14 * 10 ** (-d / 200))) for d in range(-128, 128)]
    rg = [0] + [round_half_away(Fraction(2**15, n)) for n in range(1, 33)]
    inverse = [round_half_away(Fraction(2**16, 256 + m)) for m in range(256)]
    fits = {}
    for lanes, window, prior, n_max in BUILDS:
        fits[lanes] = [(0, 0, 0, 0)] + [fit_row(window, prior, n) for n in range(1, n_max + 1)]
    return ktab, quarter, r10, rg, inverse, fits


def signed_width(bound):
    """Bits of a two's complement value in -bound..bound."""
    return math.ceil(math.log2(bound + 1)) + 1


def fit_ranges(lanes, rows):
    """Bounds of the fit values that the RTL keeps, from the outlier test and the tables.

    Every observation is q = (y + e) >>> 6, where y is the estimate that predicts its clock and
    e is the offset of an accepted clock less the 12 low bits of the expected offset, or 0 for a
    rejected clock. An estimate is y = (sum of w_i q_i) >>> 18 with the weights w_i = A + B k_i,
    so the bounds are carried forward clock by clock with the triangle inequality, and each
    floor adds at most one unit.
    """
    used = FIT_SPAN[lanes] - LEAD
    times = {n: n + LEAD for n in range(1, used + 1)}
    error_top = OUTLIER - 1
    error_bottom = OUTLIER - 1 + CODE_STEP - 1
    observation = {}
    estimate = {}
    phase_sum = frequency_sum = sum_y = sum_k = 0
    for n in range(1, used + 1):
        ahead = estimate.get(n - LEAD, 0)
        observation[n] = Fraction(ahead + error_bottom, 64) + 1
        a, b, cf, df = rows[n]
        phase = sum(abs(a + b * times[i]) * observation[i] for i in range(1, n + 1))
        frequency = sum(abs(cf + df * times[i]) * observation[i] for i in range(1, n + 1))
        estimate[n] = phase / 2**18 + 1
        phase_sum = max(phase_sum, phase)
        frequency_sum = max(frequency_sum, frequency)
        sum_y = max(sum_y, sum(observation[i] for i in range(1, n + 1)))
        sum_k = max(sum_k, sum(times[i] * observation[i] for i in range(1, n + 1)))
    cancel = max(math.ceil(Fraction(error_bottom, 64)), math.ceil(Fraction(error_top, 64)))
    weight = max(max(abs(r[0] + r[1] * (n + LEAD)), abs(r[2] + r[3] * (n + LEAD)))
                 for n, r in enumerate(rows))
    coefficient = max(abs(v) for r in rows for v in r)
    ranges = {
        "OBSERVATION": math.ceil(max(observation.values())),
        "SUM_Y": math.ceil(sum_y),
        "SUM_K": math.ceil(sum_k),
        "CANCEL": cancel,
        "CANCEL_K": cancel * FIT_SPAN[lanes],
        "COEFFICIENT": coefficient,
        "WEIGHT": weight,
        "PHASE_SUM": math.ceil(phase_sum),
        "FREQUENCY_SUM": math.ceil(frequency_sum),
    }
    return ranges


def sv_array(name, width, signed, values):
    kind = "logic signed" if signed else "logic"
    lines = [f"  localparam {kind} [{width - 1}:0] {name}[{len(values)}] = '{{"]
    for i, value in enumerate(values):
        text = f"-{width}'sd{-value}" if value < 0 else f"{width}'d{value}"
        lines.append(f"      {text}" + ("," if i + 1 < len(values) else ""))
    lines.append("  };")
    return lines


def c_array(name, values):
    body = ", ".join(str(v) for v in values)
    return [f"static const int64_t {name}[{len(values)}] = {{{body}}};"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", help="also write the tables as a C header")
    args = parser.parse_args()
    ktab, quarter, r10, rg, inverse, fits = tables()
    ranges = {}
    for lanes, _, _, n_max in BUILDS:
        a, b, cf, df = fits[lanes][n_max]
        print(f"lanes {lanes}: n {n_max} A {a} B {b} Cf {cf} Df {df}")
        ranges[lanes] = fit_ranges(lanes, fits[lanes])
        for name, bound in ranges[lanes].items():
            print(f"lanes {lanes}: {name.lower()} within +-{bound}, {signed_width(bound)} bits")

    lines = [
        "// Acquisition fit tables",
        "// Generated by dv/scripts/loop_fit_table.py; do not edit.",
        "",
        "package crz_loop_fit_pkg;",
        "",
        "  // Scale of the coarse vector, 2^22 / (pi (1 + m/64))",
    ]
    lines += sv_array("FIT_SCALE", 22, False, ktab)
    lines += ["", "  // Quarter wave, 2^14 sin(2 pi i / 1024)"]
    lines += sv_array("FIT_QUARTER", 15, False, quarter)
    lines += ["", "  // Gain ratio, 2^14 10^(-d/200) for d = -128..127"]
    lines += sv_array("FIT_GAIN_RATIO", 17, False, r10)
    lines += ["", "  // Reciprocal of the window count, 2^15 / n"]
    lines += sv_array("FIT_RECIPROCAL", 16, False, rg)
    lines += ["", "  // Reciprocal of the second-pass determinant, 2^16 / (256 + m)"]
    lines += sv_array("FIT_INVERSE", 9, False, inverse)
    for lanes, _, _, _ in BUILDS:
        rows = fits[lanes]
        lines += ["", f"  // Least-squares coefficients at {lanes} lanes, by fit clock count"]
        lines += sv_array(f"FIT{lanes}_A", 28, True, [r[0] for r in rows])
        lines += sv_array(f"FIT{lanes}_B", 28, True, [r[1] for r in rows])
        lines += sv_array(f"FIT{lanes}_CF", 28, True, [r[2] for r in rows])
        lines += sv_array(f"FIT{lanes}_DF", 28, True, [r[3] for r in rows])
    lines += ["", "  // Widths of the fit values, from the bounds that the generator derives"]
    for lanes, _, _, _ in BUILDS:
        for name, bound in ranges[lanes].items():
            lines.append(f"  localparam int unsigned FIT{lanes}_{name}_W = {signed_width(bound)};")
    lines += ["", "endpackage", ""]
    out = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "loops" / "crz_loop_fit_pkg.sv"
    out.write_text("\n".join(lines))
    print(f"wrote {out.name}")

    if args.header:
        text = [
            "/* Acquisition fit tables */",
            "/* Generated by dv/scripts/loop_fit_table.py; do not edit. */",
            "#ifndef CRZ_LOOP_FIT_H",
            "#define CRZ_LOOP_FIT_H",
            "#include <stdint.h>",
        ]
        text += c_array("crz_fit_scale", ktab)
        text += c_array("crz_fit_quarter", quarter)
        text += c_array("crz_fit_gain_ratio", r10)
        text += c_array("crz_fit_reciprocal", rg)
        text += c_array("crz_fit_inverse", inverse)
        for lanes, _, _, _ in BUILDS:
            for i, name in enumerate(("a", "b", "cf", "df")):
                text += c_array(f"crz_fit{lanes}_{name}", [r[i] for r in fits[lanes]])
        text += ["#endif", ""]
        pathlib.Path(args.header).write_text("\n".join(text))
        print(f"wrote {args.header}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
