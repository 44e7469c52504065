#!/usr/bin/env python3
"""Sync mark distances and false-sync odds, checked against the format unit page."""
import argparse
import math
import sys

MARK_A = 0x31EE6C16
MARK_B = 0xC27B0352
MARK_BITS = 32
PREAMBLE_BITS = 160
GAP_BITS = 160
MARK_A_START = PREAMBLE_BITS
MARK_B_START = PREAMBLE_BITS + MARK_BITS + GAP_BITS
MARK_A_END = MARK_A_START + MARK_BITS - 1
MARK_B_END = MARK_B_START + MARK_BITS - 1
SEARCH_END = 415
RANGE_FLOOR = 95
BLIND_FIRST = 360
DETECT_LAST = 351
NEAREST_LAST = 447
NEAREST_KNOWN = 24
UNKNOWN = None

# Figures stated in "Format unit", sections "Sync search" and "Late detection"
STATED = {
    "transitions A": 0xA9195A1D,
    "transitions B": 0x234682FB,
    "shifted A": 13,
    "shifted B": 12,
    "shifted A, code bits": 14,
    "shifted B, code bits": 12,
    "2T A": 17,
    "2T B": 17,
    "2T A, code bits": 16,
    "2T B, code bits": 16,
    "nearest A": (13, 186),
    "nearest B": (12, 390),
    "nearest A, code bits": 14,
    "nearest B, code bits": 12,
    "range A": 57,
    "range B": 57,
    "range B, no detection": 57,
    "one mark, one position": 9.65e-6,
    "detected sector": 1.10e-3,
    "no detection": 5.5e-4,
}

# Least distances on transition bits that the page allows
AT_LEAST = {
    "shifted A": 12, "shifted B": 12, "2T A": 17, "2T B": 17,
    "nearest A": 8, "nearest B": 8, "fewest A": 3, "fewest B": 3,
}

# Most that the exact false-sync chance, 1 - (1 - p)^n, may reach at four decimals, for a
# detection after mark A has passed and for a detection at any bit
AT_MOST = {"late detection": 4.8e-3, "any detection": 7.1e-3}


def searched(preamble, early, late):
    """End positions and marks that the format unit compares for a detection at bit preamble,
    or without a detection when preamble is None."""
    last = SEARCH_END + late
    if preamble is None:
        return [(q, "B") for q in range(max(MARK_B_END - early, BLIND_FIRST), last + 1)]
    span_a = range(max(MARK_A_END - early, RANGE_FLOOR), last - (MARK_B_END - MARK_A_END) + 1)
    span_b = range(max(MARK_B_END - early, RANGE_FLOOR), last + 1)
    return [(q, "A") for q in span_a] + [(q, "B") for q in span_b]


def mark_bits(mark):
    return [(mark >> (MARK_BITS - 1 - i)) & 1 for i in range(MARK_BITS)]


def written_sector(last):
    """Code bits of a written sector up to bit last, with the data bits unknown."""
    bits = [i % 2 for i in range(PREAMBLE_BITS)]
    bits += mark_bits(MARK_A)
    bits += [i % 2 for i in range(GAP_BITS)]
    bits += mark_bits(MARK_B)
    bits += [UNKNOWN] * (last + 1 - len(bits))
    return bits


def window(code, q, rule):
    """Bits that a rule compares at end position q, earliest first."""
    if rule == "code":
        return code[q - MARK_BITS + 1:q + 1]
    out = []
    for b in range(q - MARK_BITS + 1, q + 1):
        if b < 1 or code[b] is UNKNOWN or code[b - 1] is UNKNOWN:
            out.append(UNKNOWN)
        else:
            out.append(code[b] ^ code[b - 1])
    return out


def reference(mark, rule):
    """The compared bits of a mark at its written place."""
    end = MARK_A_END if mark == MARK_A else MARK_B_END
    return window(written_sector(end), end, rule)


def distance(observed, ref):
    """Differences over the known bits, and the number of known bits."""
    known = [(o, r) for o, r in zip(observed, ref) if o is not UNKNOWN]
    return sum(o != r for o, r in known), len(known)


def as_word(bits):
    return sum(b << (MARK_BITS - 1 - i) for i, b in enumerate(bits))


def within(n, limit):
    """Chance that n fair bits lie within limit differences of a fixed word."""
    return sum(math.comb(n, k) for k in range(limit + 1)) / 2.0 ** n


def fewest_errors(code, q, ref, limit, rule):
    """Fewest code bit errors that make end position q match, unknown bits taken as agreeing."""
    if rule == "code":
        d, _ = distance(window(code, q, rule), ref)
        return max(0, d - limit)

    # Track the error on the previous code bit and the fewest differences for each error count
    first = q - MARK_BITS
    states = {0: {0: 0}, 1: {1: 0}} if first >= 0 and code[first] is not UNKNOWN else {0: {0: 0}}
    for i in range(MARK_BITS):
        b = first + 1 + i
        nxt = {}
        for prev, table in states.items():
            for flip in (0, 1) if code[b] is not UNKNOWN else (0,):
                for errors, diffs in table.items():
                    if b >= 1 and code[b] is not UNKNOWN and code[b - 1] is not UNKNOWN:
                        diffs += ((code[b] ^ flip) ^ (code[b - 1] ^ prev)) != ref[i]
                    row = nxt.setdefault(flip, {})
                    if diffs < row.get(errors + flip, MARK_BITS + 1):
                        row[errors + flip] = diffs
        states = nxt
    best = None
    for table in states.values():
        for errors, diffs in table.items():
            if diffs <= limit and (best is None or errors < best):
                best = errors
    return best


def match_chance(code, q, ref, limit, rule, rate):
    """Chance of a match at q when each code bit is wrong independently with the given rate."""
    first = q - MARK_BITS + (1 if rule == "code" else 0)
    states = {(0, 0): 1.0}
    for b in range(first, q + 1):
        nxt = {}
        for (prev, diffs), chance in states.items():
            for flip, weight in ((0, 1.0 - rate), (1, rate)):
                d = diffs
                i = b - (q - MARK_BITS + 1)
                if rule == "code":
                    d += (code[b] ^ flip) != ref[i]
                elif b > first:
                    d += ((code[b] ^ flip) ^ (code[b - 1] ^ prev)) != ref[i]
                d = min(d, limit + 1)
                nxt[(flip, d)] = nxt.get((flip, d), 0.0) + chance * weight
        states = nxt
    return sum(c for (_, d), c in states.items() if d <= limit)


def digits(value):
    """Decimals after the leading digit with which the page gives a figure."""
    text = f"{value:.6e}".split("e")[0].rstrip("0").rstrip(".")
    return len(text.split(".")[1]) if "." in text else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit", type=int, default=4)
    parser.add_argument("--threshold", type=int, default=32)
    parser.add_argument("--early", type=int, default=8)
    parser.add_argument("--late", type=int, default=16)
    opts = parser.parse_args()

    code = written_sector(NEAREST_LAST)
    found = {}
    marks = (("A", MARK_A, MARK_A_END), ("B", MARK_B, MARK_B_END))

    # Measure each mark against the written sector
    for rule in ("difference", "code"):
        suffix = "" if rule == "difference" else ", code bits"
        print(f"{rule} rule, sync_max_distance {opts.limit}")
        for name, mark, end in marks:
            ref = reference(mark, rule)
            if rule == "difference":
                found[f"transitions {name}"] = as_word(ref)
                print(f"  mark {name}: transition pattern 0x{as_word(ref):08X}")

            shifted = min(distance(window(code, end + s, rule), ref)[0]
                          for s in list(range(-8, 0)) + list(range(1, 9)))
            found[f"shifted {name}{suffix}"] = shifted

            phases = [[(i + k) % 2 for i in range(MARK_BITS + 1)] for k in (0, 1)]
            pattern = [window(p, MARK_BITS, rule) for p in phases]
            found[f"2T {name}{suffix}"] = min(distance(p, ref)[0] for p in pattern)

            nearest = None
            fewest = None
            span = [q for q, which in searched(opts.threshold + 1, opts.early, opts.late)
                    if which == name]
            for q in span:
                if q == end:
                    continue
                d, n = distance(window(code, q, rule), ref)
                if n >= NEAREST_KNOWN and (nearest is None or d < nearest[0]):
                    nearest = (d, q)
                if n >= NEAREST_KNOWN:
                    errors = fewest_errors(code, q, ref, opts.limit, rule)
                    if errors is not None and (fewest is None or errors < fewest[0]):
                        fewest = (errors, q)
            found[f"nearest {name}{suffix}"] = nearest if rule == "difference" else nearest[0]
            found[f"fewest {name}{suffix}"] = fewest[0]
            print(f"  mark {name}: shifted by 1 to 8 bits {shifted}, 2T pattern "
                  f"{found[f'2T {name}{suffix}']}, nearest other window in its range {nearest[0]} "
                  f"(end {nearest[1]})")
            print(f"  mark {name}: fewest code bit errors for a false match in its range "
                  f"{fewest[0]} (end {fewest[1]})")

    # Count the positions that each detection searches
    blind = searched(None, opts.early, opts.late)
    detections = {p: searched(p, opts.early, opts.late)
                  for p in range(opts.threshold + 1, DETECT_LAST + 1)}
    late_first = MARK_A_END - opts.early - MARK_BITS + 1
    late = [len(v) for p, v in detections.items() if p >= late_first]
    any_detection = [len(v) for v in detections.values()]
    found["range A"] = sum(which == "A" for _, which in detections[opts.threshold + 1])
    found["range B"] = sum(which == "B" for _, which in detections[opts.threshold + 1])
    found["range B, no detection"] = len(blind)
    print(f"positions searched: mark A {found['range A']}, mark B {found['range B']} after a "
          f"detection at any bit ({min(any_detection)} to {max(any_detection)} in all), "
          f"mark B {len(blind)} without a detection")

    # Bound false sync on random data by a union over the searched positions
    one = within(MARK_BITS, opts.limit)
    found["one mark, one position"] = one
    found["detected sector"] = max(any_detection) * one
    found["no detection"] = len(blind) * one
    print(f"random data: {one:.3e} per mark and position, {max(any_detection) * one:.2e} for a "
          f"detected sector, {len(blind) * one:.2e} without a detection")

    # Work out the exact chance over the same positions
    exact = {"late detection": 1 - (1 - one) ** max(late),
             "any detection": 1 - (1 - one) ** max(any_detection)}
    print(f"  exact: {exact['late detection']:.2e} after a late detection (P from {late_first}), "
          f"{exact['any detection']:.2e} after any detection")

    # Add up false sync on a preamble read with independent decision errors
    print("preamble read with independent code bit errors, positions searched before the end of "
          "mark A")
    for rate in (1e-3, 1e-2, 1e-1):
        row = []
        for rule in ("difference", "code"):
            total = 0.0
            for name, mark, end in marks:
                ref = reference(mark, rule)
                for q, which in detections[opts.threshold + 1]:
                    if which == name and q < MARK_A_END:
                        total += match_chance(code, q, ref, opts.limit, rule, rate)
            row.append(total)
        print(f"  error rate {rate:g}: {row[0]:.2e} per sector on transition bits, "
              f"{row[1]:.2e} on code bits")

    # Compare with the stated figures
    failures = 0
    for key, stated in STATED.items():
        got = found[key]
        if isinstance(stated, float):
            ok = f"{got:.{digits(stated)}e}" == f"{stated:.{digits(stated)}e}"
        else:
            ok = got == stated
        if not ok:
            failures += 1
            print(f"MISMATCH {key}: page {stated}, computed {got}")
    print(f"sync distance check: {len(STATED) - failures} of {len(STATED)} figures agree")

    # Check the bounds of the page
    bounds = 0
    for key, least in AT_LEAST.items():
        got = found[key][0] if isinstance(found[key], tuple) else found[key]
        if got < least:
            bounds += 1
            print(f"BELOW {key}: page at least {least}, computed {got}")
    for key, most in AT_MOST.items():
        if round(exact[key], 4) > most:
            bounds += 1
            print(f"ABOVE {key}: page at most {most}, exact {exact[key]:.2e}")
    checked = len(AT_LEAST) + len(AT_MOST)
    print(f"sync distance check: {checked - bounds} of {checked} bounds hold")
    return 1 if failures or bounds else 0


if __name__ == "__main__":
    sys.exit(main())
