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
    "nearest A": (10, 390),
    "nearest B": (8, 204),
    "nearest A, code bits": 11,
    "nearest B, code bits": 12,
    "one mark, one position": 9.65e-6,
    "either mark, one position": 1.93e-5,
    "late window, shortest": 0.9e-3,
    "late window, longest": 4.8e-3,
    "earliest detection": 7.1e-3,
}

# Least distances on transition bits that the page allows
AT_LEAST = {
    "shifted A": 12, "shifted B": 12, "2T A": 17, "2T B": 17,
    "nearest A": 8, "nearest B": 8, "fewest A": 3, "fewest B": 3,
}

# Most that the exact false-sync chance, 1 - (1 - p)^n, may reach at four decimals
AT_MOST = {"late window, longest": 4.8e-3, "earliest detection": 7.1e-3}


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
            for q in range(MARK_BITS - 1, NEAREST_LAST + 1):
                if q == end:
                    continue
                d, n = distance(window(code, q, rule), ref)
                if n >= NEAREST_KNOWN and (nearest is None or d < nearest[0]):
                    nearest = (d, q)
                if n >= NEAREST_KNOWN and q >= MARK_BITS:
                    errors = fewest_errors(code, q, ref, opts.limit, rule)
                    if errors is not None and (fewest is None or errors < fewest[0]):
                        fewest = (errors, q)
            found[f"nearest {name}{suffix}"] = nearest if rule == "difference" else nearest[0]
            found[f"fewest {name}{suffix}"] = fewest[0]
            print(f"  mark {name}: shifted by 1 to 8 bits {shifted}, 2T pattern "
                  f"{found[f'2T {name}{suffix}']}, nearest other window {nearest[0]} (end {nearest[1]})")
            print(f"  mark {name}: fewest code bit errors for a false match {fewest[0]} (end {fewest[1]})")

    # Bound false sync on random data by a union over window A
    one = within(MARK_BITS, opts.limit)
    either = 2 * one
    found["one mark, one position"] = one
    found["either mark, one position"] = either
    late_first = max(MARK_A_END - opts.early, 95)
    late_positions = SEARCH_END + opts.late - late_first + 1
    shortest = SEARCH_END + opts.late - (351 + 32) + 1
    earliest = SEARCH_END + opts.late - (opts.threshold + 1 + 32) + 1
    found["late window, shortest"] = shortest * either
    found["late window, longest"] = late_positions * either
    found["earliest detection"] = earliest * either
    print(f"random data: {one:.3e} per mark and position, {either:.3e} for either mark")
    print(f"  window A of {shortest} positions {shortest * either:.2e}, of {late_positions} "
          f"{late_positions * either:.2e}, of {earliest} (detection at T + 1) {earliest * either:.2e}")

    # Work out the exact chance over the same windows
    position = 1 - (1 - one) ** 2
    exact = {"late window, longest": 1 - (1 - position) ** late_positions,
             "earliest detection": 1 - (1 - position) ** earliest}
    print(f"  exact: {position:.3e} for either mark, window A of {late_positions} positions "
          f"{exact['late window, longest']:.2e}, of {earliest} {exact['earliest detection']:.2e}")

    # Add up false sync on a preamble read with independent decision errors
    print("preamble read with independent code bit errors, positions up to the end of mark A")
    for rate in (1e-3, 1e-2, 1e-1):
        row = []
        for rule in ("difference", "code"):
            total = 0.0
            for name, mark, end in marks:
                ref = reference(mark, rule)
                for q in range(opts.threshold + 32, MARK_A_END):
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
