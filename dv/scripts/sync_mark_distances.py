#!/usr/bin/env python3
"""Sync mark distances in the transition domain of the sync search."""
import math
import sys

SYNC_BITS = 32
PREAMBLE_BITS = 160
GAP_BITS = 160
SYNC_MARK_A = 0x31EE6C16
SYNC_MARK_B = 0xC27B0352
SYNC_A_OFFSET = PREAMBLE_BITS
SYNC_B_OFFSET = PREAMBLE_BITS + SYNC_BITS + GAP_BITS
DATA_OFFSET = SYNC_B_OFFSET + SYNC_BITS
MAX_SHIFT = 8
MAX_DISTANCE = 4

# Figures the format unit page states
STATED_DIFF = {"A": 0xA9195A1D, "B": 0x234682FB}
STATED_SHIFT_MIN = 12
STATED_PATTERN_MIN = 17
STATED_NEAREST_MIN = 8
STATED_FEWEST_ERRORS = 3
STATED_WINDOW_BOUND = 7.1e-3
STATED_LATE_BOUND = 4.8e-3
LONGEST_WINDOW = 368
LATE_WINDOW = 249


def mark_bits(mark):
    return [(mark >> (SYNC_BITS - 1 - i)) & 1 for i in range(SYNC_BITS)]


def nominal_sector():
    """Code bits of the fields ahead of the data, data bits unknown (None)."""
    bits = [i % 2 for i in range(PREAMBLE_BITS)]
    bits += mark_bits(SYNC_MARK_A)
    bits += [i % 2 for i in range(GAP_BITS)]
    bits += mark_bits(SYNC_MARK_B)
    bits += [None] * 64
    return bits


def differential(code):
    """s(k) = c(k) xor c(k-1), unknown where either bit is unknown and at k = 0."""
    out = [None]
    for k in range(1, len(code)):
        a, b = code[k], code[k - 1]
        out.append(None if a is None or b is None else a ^ b)
    return out


def reference_mark(code, end):
    return differential(code)[end - SYNC_BITS + 1:end + 1]


def distance(stream, end, reference):
    """Differences and known bits of the stream window ending at end."""
    diff = known = 0
    for i in range(SYNC_BITS):
        bit = stream[end - SYNC_BITS + 1 + i]
        if bit is None:
            continue
        known += 1
        diff += bit != reference[i]
    return diff, known


def fewest_errors(code, end, reference, limit):
    """Fewest wrong code bits, the bit ahead included, that let the window ending at end match."""
    first = end - SYNC_BITS
    # Keep the fewest differences for each error count, by whether the previous bit is wrong
    best = {0: {0: 0}}
    if code[first] is not None:
        best[1] = {1: 0}
    for i in range(SYNC_BITS):
        b = first + 1 + i
        step = {}
        for wrong in ((0, 1) if code[b] is not None else (0,)):
            table = step.setdefault(wrong, {})
            for before, counts in best.items():
                for errors, diff in counts.items():
                    if code[b] is not None and code[b - 1] is not None:
                        diff += ((code[b] ^ wrong) ^ (code[b - 1] ^ before)) != reference[i]
                    key = errors + wrong
                    table[key] = min(table.get(key, SYNC_BITS + 1), diff)
        best = step
    return min(errors for counts in best.values() for errors, diff in counts.items()
               if diff <= limit)


def word_probability(bits, limit):
    return sum(math.comb(bits, k) for k in range(limit + 1)) / 2 ** bits


def main():
    failures = 0
    code = nominal_sector()
    stream = differential(code)
    ends = {"A": SYNC_A_OFFSET + SYNC_BITS - 1, "B": SYNC_B_OFFSET + SYNC_BITS - 1}
    marks = {name: reference_mark(code, end) for name, end in ends.items()}
    raw = {"A": mark_bits(SYNC_MARK_A), "B": mark_bits(SYNC_MARK_B)}

    # Check the transition patterns, taking the bit ahead from the preamble or gap field
    print("sync_mark_distances: transition patterns of the marks, bit 31 first")
    for name, reference in marks.items():
        word = int("".join(str(b) for b in reference), 2)
        print(f"  mark {name}: 0x{word:08X}")
        if word != STATED_DIFF[name]:
            print(f"  FAIL: mark {name} differs from 0x{STATED_DIFF[name]:08X}")
            failures += 1

    # Check the shifted copies in the sector
    print(f"sync_mark_distances: own copies shifted by 1 to {MAX_SHIFT} bits in the sector")
    for name in marks:
        worst = {}
        for domain, data, reference in (("transition", stream, marks[name]),
                                        ("code", code, raw[name])):
            worst[domain] = min(distance(data, ends[name] + s, reference)[0]
                                for s in range(-MAX_SHIFT, MAX_SHIFT + 1) if s != 0)
        print(f"  mark {name}: {worst['transition']} (code bits {worst['code']})")
        if worst["transition"] < STATED_SHIFT_MIN:
            print(f"  FAIL: mark {name} falls below {STATED_SHIFT_MIN}")
            failures += 1

    # Check the 2T pattern, which is a run of ones in the transition domain for either phase
    print("sync_mark_distances: 2T pattern")
    for name, reference in marks.items():
        diff = sum(b != 1 for b in reference)
        raw_min = min(sum(a != (i + phase) % 2 for i, a in enumerate(raw[name])) for phase in (0, 1))
        print(f"  mark {name}: {diff} (code bits {raw_min})")
        if diff < STATED_PATTERN_MIN:
            print(f"  FAIL: mark {name} falls below {STATED_PATTERN_MIN}")
            failures += 1

    # Check every other end position ahead of the data
    print("sync_mark_distances: nearest other window ending at bit 31 to 447, 24 known bits or more")
    for name in marks:
        worst = {}
        for domain, data, reference in (("transition", stream, marks[name]),
                                        ("code", code, raw[name])):
            worst[domain] = (SYNC_BITS + 1, 0)
            for end in range(SYNC_BITS - 1, DATA_OFFSET + 64):
                if end == ends[name]:
                    continue
                diff, known = distance(data, end, reference)
                if known >= 24 and diff < worst[domain][0]:
                    worst[domain] = (diff, end)
        print(f"  mark {name}: {worst['transition'][0]} at end {worst['transition'][1]} "
              f"(code bits {worst['code'][0]} at end {worst['code'][1]})")
        if worst["transition"][0] < STATED_NEAREST_MIN:
            print(f"  FAIL: mark {name} falls below {STATED_NEAREST_MIN}")
            failures += 1

    # Count the wrong code bits that a false match needs at the nearest windows
    print(f"sync_mark_distances: fewest wrong code bits for a false match, distance {MAX_DISTANCE}")
    for name in marks:
        fewest = (SYNC_BITS, 0)
        code_fewest = SYNC_BITS
        for end in range(SYNC_BITS, DATA_OFFSET + 64):
            if end == ends[name]:
                continue
            if distance(stream, end, marks[name])[1] >= 24:
                errors = fewest_errors(code, end, marks[name], MAX_DISTANCE)
                if errors < fewest[0]:
                    fewest = (errors, end)
            raw_diff, raw_known = distance(code, end, raw[name])
            if raw_known >= 24:
                code_fewest = min(code_fewest, raw_diff - MAX_DISTANCE)
        print(f"  mark {name}: {fewest[0]} at end {fewest[1]} (code bits {code_fewest})")
        if fewest[0] < STATED_FEWEST_ERRORS:
            print(f"  FAIL: mark {name} falls below {STATED_FEWEST_ERRORS}")
            failures += 1

    # Work out the false-sync bound on random code bits
    print(f"sync_mark_distances: false sync on random code bits, distance {MAX_DISTANCE}")
    word = word_probability(SYNC_BITS, MAX_DISTANCE)
    position = 1 - (1 - word) ** 2
    longest = 1 - (1 - position) ** LONGEST_WINDOW
    late = 1 - (1 - position) ** LATE_WINDOW
    print(f"  one mark at one position {word:.3e}, either mark {position:.3e}")
    print(f"  window of {LONGEST_WINDOW} positions {longest:.2e}, of {LATE_WINDOW} positions "
          f"{late:.2e}")
    if round(longest, 4) > STATED_WINDOW_BOUND or round(late, 4) > STATED_LATE_BOUND:
        print("  FAIL: bound above the stated figure")
        failures += 1

    if failures:
        print(f"sync_mark_distances: FAILED, {failures} checks")
        return 1
    print("sync_mark_distances: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
