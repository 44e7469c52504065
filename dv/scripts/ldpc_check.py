#!/usr/bin/env python3
"""Check the QC-LDPC table: structure, girth, rank and the encoding rule."""
import argparse
import itertools
import pathlib
import random
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
Z = 256
ROWS = 15
COLS = 152
INFO_COLS = 137
SHORTEN = 222
CODED_BITS = 34850
P0_MIDDLE_ROW = 7
failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message)
    if not condition:
        failures.append(message)


def c_array(text, name):
    match = re.search(name + r"\s*\[[^=]*=\s*\{(.*?)\};", text, re.S)
    return [int(v) for v in re.findall(r"-?\d+", match.group(1))]


def sv_array(text, name):
    match = re.search(name + r"\s*\[[^=]*=\s*'\{(.*?)\};", text, re.S)
    return [int(v) for v in re.findall(r"-?\d+", match.group(1))]


def rotate(block, s):
    """Check i of a circulant with shift s sees bit (i + s) mod Z."""
    return np.roll(block, -s)


def gf2_rank(matrix):
    m = matrix.copy()
    rank = 0
    rows, cols = m.shape
    for col in range(cols):
        pivots = np.nonzero(m[rank:, col])[0]
        if pivots.size == 0:
            continue
        pivot = rank + pivots[0]
        if pivot != rank:
            m[[rank, pivot]] = m[[pivot, rank]]
        hits = np.nonzero(m[:, col])[0]
        hits = hits[hits != rank]
        m[hits] ^= m[rank]
        rank += 1
        if rank == rows:
            break
    return rank


def expand(shift, cols):
    h = np.zeros((ROWS * Z, len(cols) * Z), dtype=np.uint8)
    eye = np.eye(Z, dtype=np.uint8)
    for r in range(ROWS):
        for k, c in enumerate(cols):
            s = shift[r][c]
            if s >= 0:
                h[r * Z:(r + 1) * Z, k * Z:(k + 1) * Z] = np.roll(eye, s, axis=1)
    return h


def encode(shift, info):
    """Parity blocks P0..P14 from the information blocks, in the documented order."""
    syndrome = np.zeros((ROWS, Z), dtype=np.uint8)
    for r in range(ROWS):
        for c in range(INFO_COLS):
            if shift[r][c] >= 0:
                syndrome[r] ^= rotate(info[c], shift[r][c])
    parity = np.zeros((ROWS, Z), dtype=np.uint8)
    parity[0] = np.bitwise_xor.reduce(syndrome, axis=0)
    x = shift[0][INFO_COLS]
    parity[1] = syndrome[0] ^ rotate(parity[0], x)
    for j in range(1, ROWS - 1):
        parity[j + 1] = syndrome[j] ^ parity[j]
        if j == P0_MIDDLE_ROW:
            parity[j + 1] ^= parity[0]
    return parity


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--package", default=str(ROOT / "rtl/ldpc/crz_ldpc_code_pkg.sv"))
    parser.add_argument("--header", default=str(ROOT / "dv/model/crz_ldpc_code.h"))
    parser.add_argument("--codewords", type=int, default=8)
    opts = parser.parse_args()
    header = pathlib.Path(opts.header).read_text()
    package = pathlib.Path(opts.package).read_text()

    # Read both tables and compare them
    flat = c_array(header, "crz_ldpc_shift")
    shift = [flat[r * COLS:(r + 1) * COLS] for r in range(ROWS)]
    check(len(flat) == ROWS * COLS, "header shift table is 15 x 152")
    check(sv_array(package, "LDPC_SHIFT") == flat, "package and header shift tables agree")
    order = c_array(header, "crz_ldpc_layer_row")
    check(sorted(order) == list(range(ROWS)), "layer schedule visits every row once")
    check(sv_array(package, "LDPC_LAYER_ROW") == order, "package and header schedules agree")
    edge_row = c_array(header, "crz_ldpc_edge_row")
    edge_col = c_array(header, "crz_ldpc_edge_col")
    edge_shift = c_array(header, "crz_ldpc_edge_shift")
    for name, values in (("LDPC_EDGE_ROW", edge_row), ("LDPC_EDGE_COL", edge_col),
                         ("LDPC_EDGE_SHIFT", edge_shift)):
        check(sv_array(package, name) == values, f"package and header {name} agree")
    blocks = [(r, c) for r in range(ROWS) for c in range(COLS) if shift[r][c] >= 0]
    print(f"info  {len(blocks)} nonzero circulants")
    check(len(edge_row) == len(blocks), "edge count equals the number of nonzero circulants")
    check(sorted(zip(edge_row, edge_col)) == sorted(blocks), "edge list covers every circulant once")
    check(all(shift[r][c] == s for r, c, s in zip(edge_row, edge_col, edge_shift)),
          "edge shifts match the matrix")
    expected_rows = [r for r in order for _ in range(sum(1 for c in range(COLS) if shift[r][c] >= 0))]
    check(edge_row == expected_rows, "edges are grouped by layer in schedule order")
    check(all(0 <= shift[r][c] < Z for r, c in blocks), "shifts lie in 0..255")

    # Column weights and the dual-diagonal parity part
    weight = [sum(1 for r in range(ROWS) if shift[r][c] >= 0) for c in range(COLS)]
    check(min(weight[:INFO_COLS]) >= 3, "information columns have weight 3 or more")
    x = shift[0][INFO_COLS]
    p0_rows = [r for r in range(ROWS) if shift[r][INFO_COLS] >= 0]
    check(p0_rows == [0, P0_MIDDLE_ROW, ROWS - 1] and shift[ROWS - 1][INFO_COLS] == x
          and shift[P0_MIDDLE_ROW][INFO_COLS] == 0,
          f"parity column 137 has rows 0, {P0_MIDDLE_ROW}, 14 with shifts x, 0, x (x = {x})")
    stair = all(
        [r for r in range(ROWS) if shift[r][INFO_COLS + j] >= 0] == [j - 1, j]
        and shift[j - 1][INFO_COLS + j] == 0 and shift[j][INFO_COLS + j] == 0
        for j in range(1, ROWS))
    check(stair, "parity columns 138..151 form an identity staircase")

    # Layers that share a column lie at least three apart in the schedule
    closest = ROWS
    for c in range(COLS):
        places = sorted(order.index(r) for r in range(ROWS) if shift[r][c] >= 0)
        for a, b in itertools.combinations(places, 2):
            closest = min(closest, b - a, ROWS - (b - a))
    check(closest >= 3, f"layers sharing a column are at least 3 apart in the schedule ({closest})")

    # Four- and six-cycles of the lifted graph
    four = 0
    for c1, c2 in itertools.combinations(range(COLS), 2):
        common = [r for r in range(ROWS) if shift[r][c1] >= 0 and shift[r][c2] >= 0]
        for r1, r2 in itertools.combinations(common, 2):
            if (shift[r1][c1] - shift[r2][c1] + shift[r2][c2] - shift[r1][c2]) % Z == 0:
                four += 1
    check(four == 0, f"no four-cycles in the lifted graph ({four} found)")
    six = 0
    col_rows = [[r for r in range(ROWS) if shift[r][c] >= 0] for c in range(COLS)]
    for r1, r2, r3 in itertools.combinations(range(ROWS), 3):
        for a, b, c in ((r1, r2, r3), (r1, r3, r2)):
            ab = [k for k in range(COLS) if a in col_rows[k] and b in col_rows[k]]
            bc = [k for k in range(COLS) if b in col_rows[k] and c in col_rows[k]]
            ca = [k for k in range(COLS) if c in col_rows[k] and a in col_rows[k]]
            for k1 in ab:
                for k2 in bc:
                    for k3 in ca:
                        if len({k1, k2, k3}) < 3:
                            continue
                        total = (shift[a][k1] - shift[b][k1] + shift[b][k2] - shift[c][k2]
                                 + shift[c][k3] - shift[a][k3])
                        if total % Z == 0:
                            six += 1
    girth = 4 if four else (6 if six else 8)
    print(f"info  girth of the lifted graph is {'at least ' if girth == 8 else ''}{girth}")
    check(girth >= 6, "girth is at least 6")

    # Rank of the parity part and of the whole matrix
    parity_h = expand(shift, list(range(INFO_COLS, COLS)))
    rank = gf2_rank(parity_h)
    check(rank == ROWS * Z, f"parity part has full rank ({rank} of {ROWS * Z})")

    # Encode random codewords by the documented rule and check the full syndrome
    full_h = expand(shift, list(range(COLS)))
    rng = random.Random(1)
    for n in range(opts.codewords):
        bits = np.array([0] * SHORTEN + [rng.randrange(2) for _ in range(CODED_BITS)],
                        dtype=np.uint8)
        info = bits.reshape(INFO_COLS, Z)
        parity = encode(shift, info)
        word = np.concatenate([info.reshape(-1), parity.reshape(-1)])
        syndrome = full_h.astype(np.int32) @ word.astype(np.int32) % 2
        check(not syndrome.any(), f"encoded codeword {n} has a zero syndrome")

    # Rate after shortening
    rate = CODED_BITS / (COLS * Z - SHORTEN)
    print(f"info  rate after shortening is {rate:.4f}")
    if failures:
        print(f"ldpc_check: {len(failures)} check(s) failed")
        return 1
    print("ldpc_check: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
