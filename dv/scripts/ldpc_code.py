#!/usr/bin/env python3
"""Build the QC-LDPC base matrix and write the RTL package and the C header."""
import argparse
import itertools
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SEED = 20250917
Z = 256
ROWS = 15
COLS = 152
INFO_COLS = COLS - ROWS
BANKS = 4
SHORTEN = 222
SCHEDULE = [0, 2, 4, 6, 8, 10, 12, 14, 1, 3, 5, 7, 9, 11, 13]
P0_MIDDLE_ROW = 7
MIN_LAYER_GAP = 3


def schedule_distance(row_a, row_b):
    gap = abs(SCHEDULE.index(row_a) - SCHEDULE.index(row_b))
    return min(gap, ROWS - gap)


def info_row_sets():
    sets = []
    for rows in itertools.combinations(range(ROWS), 3):
        pairs = itertools.combinations(rows, 2)
        if all(schedule_distance(a, b) >= MIN_LAYER_GAP for a, b in pairs):
            sets.append(rows)
    return sets


def parity_part(shift, p0_shift):
    first = INFO_COLS
    shift[0][first] = p0_shift
    shift[P0_MIDDLE_ROW][first] = 0
    shift[ROWS - 1][first] = p0_shift
    for j in range(1, ROWS):
        shift[j - 1][first + j] = 0
        shift[j][first + j] = 0


def pick_row_sets(rng):
    sets = info_row_sets()
    parity_degree = [0] * ROWS
    for r in (0, P0_MIDDLE_ROW, ROWS - 1):
        parity_degree[r] += 1
    for j in range(1, ROWS):
        parity_degree[j - 1] += 1
        parity_degree[j] += 1

    # Drop the sets that leave the flattest row degrees
    best = None
    for _ in range(3000):
        dropped = set(rng.sample(range(len(sets)), len(sets) - INFO_COLS))
        degree = list(parity_degree)
        for index, rows in enumerate(sets):
            if index not in dropped:
                for r in rows:
                    degree[r] += 1
        score = (max(degree), max(degree) - min(degree))
        if best is None or score < best[0]:
            best = (score, sorted(dropped))
    chosen = [rows for index, rows in enumerate(sets) if index not in best[1]]

    # Place the sets on columns so every layer spreads evenly over the banks
    def spread(order):
        cost = 0
        for r in range(ROWS):
            count = [0] * BANKS
            for col, rows in enumerate(order):
                if r in rows:
                    count[col % BANKS] += 1
            cost += max(count) - min(count)
        return cost

    order = list(chosen)
    rng.shuffle(order)
    cost = spread(order)
    for _ in range(4000):
        a, b = rng.randrange(INFO_COLS), rng.randrange(INFO_COLS)
        order[a], order[b] = order[b], order[a]
        new_cost = spread(order)
        if new_cost <= cost:
            cost = new_cost
        else:
            order[a], order[b] = order[b], order[a]
    return order


def cycle_free(shift, col, rows, candidate, paths, six):
    # Four-cycles: two columns on the same pair of rows with equal shift differences
    for r1, r2 in itertools.permutations(rows, 2):
        diff = (candidate[r1] - candidate[r2]) % Z
        for other in range(COLS):
            if other == col or shift[r1][other] < 0 or shift[r2][other] < 0:
                continue
            if (shift[r1][other] - shift[r2][other]) % Z == diff:
                return False
        if six and (-diff) % Z in paths[r2][r1]:
            return False
    return True


def two_paths(shift):
    """Shift sums of every row-to-row path over two distinct columns through a third row."""
    paths = [[set() for _ in range(ROWS)] for _ in range(ROWS)]
    for r1 in range(ROWS):
        for r3 in range(ROWS):
            if r3 == r1:
                continue
            for r2 in range(ROWS):
                if r2 in (r1, r3):
                    continue
                first = [(c, (shift[r1][c] - shift[r2][c]) % Z)
                         for c in range(COLS) if shift[r1][c] >= 0 and shift[r2][c] >= 0]
                second = [(c, (shift[r2][c] - shift[r3][c]) % Z)
                          for c in range(COLS) if shift[r2][c] >= 0 and shift[r3][c] >= 0]
                for ca, da in first:
                    for cb, db in second:
                        if ca != cb:
                            paths[r1][r3].add((da + db) % Z)
    return paths


def build(rng):
    shift = [[-1] * COLS for _ in range(ROWS)]
    p0_shift = rng.randrange(1, Z)
    parity_part(shift, p0_shift)
    row_sets = pick_row_sets(rng)

    # Draw shifts column by column, avoiding four- and six-cycles
    for col, rows in enumerate(row_sets):
        paths = two_paths(shift)
        for attempt in range(40000):
            candidate = {r: rng.randrange(Z) for r in rows}
            if cycle_free(shift, col, rows, candidate, paths, attempt < 20000):
                break
        else:
            sys.exit(f"no shifts found for column {col}")
        if attempt >= 20000:
            print(f"ldpc_code: column {col} keeps a six-cycle")
        for r in rows:
            shift[r][col] = candidate[r]
        if col % 20 == 0:
            print(f"ldpc_code: placed column {col}")
    return shift


def layer_edges(shift, row):
    cols = [c for c in range(COLS) if shift[row][c] >= 0]
    by_bank = [[c for c in cols if c % BANKS == b] for b in range(BANKS)]

    # Deal the columns round-robin over the banks
    order = []
    while any(by_bank):
        for bank in sorted(range(BANKS), key=lambda b: -len(by_bank[b])):
            if by_bank[bank]:
                order.append(by_bank[bank].pop(0))
    return order


def edge_table(shift):
    edges = []
    for row in SCHEDULE:
        for col in layer_edges(shift, row):
            others = [r for r in range(ROWS) if r != row and shift[r][col] >= 0]
            edges.append((row, col, shift[row][col], others))
    return edges


def value_list(values, per_line=16, indent="      "):
    text = [", ".join(str(v) for v in values[i:i + per_line])
            for i in range(0, len(values), per_line)]
    return (",\n" + indent).join(text)


def write_package(shift, edges, path):
    first = []
    degree = []
    position = 0
    for row in SCHEDULE:
        count = sum(1 for e in edges if e[0] == row)
        first.append(position)
        degree.append(count)
        position += count
    other_row = []
    other_shift = []
    for row, col, s, others in edges:
        pad = others + [-1] * (2 - len(others))
        other_row.append(pad)
        other_shift.append([(shift[r][col] - s) % Z if r >= 0 else 0 for r in pad])

    lines = []
    lines.append("// QC-LDPC base matrix")
    lines.append("// Generated by dv/scripts/ldpc_code.py from a fixed seed. Do not edit by hand.")
    lines.append("")
    lines.append("package crz_ldpc_code_pkg;")
    lines.append("")
    lines.append("  // The encoder and the decoder each use part of the table")
    lines.append("  /* verilator lint_off UNUSEDPARAM */")
    lines.append("  // verilog_format: off")
    lines.append(f"  localparam int unsigned LDPC_EDGES = {len(edges)};")
    lines.append(f"  localparam int unsigned LDPC_LAYERS = {ROWS};")
    lines.append(f"  localparam int unsigned LDPC_BANKS = {BANKS};")
    lines.append(f"  localparam int unsigned LDPC_MAX_DEGREE = {max(degree)};")
    lines.append("")
    lines.append("  // Layer schedule: base row, first edge and edge count of each layer")
    lines.append(f"  localparam int unsigned LDPC_LAYER_ROW[LDPC_LAYERS] = '{{{value_list(SCHEDULE)}}};")
    lines.append(f"  localparam int unsigned LDPC_LAYER_FIRST[LDPC_LAYERS] = '{{{value_list(first)}}};")
    lines.append(f"  localparam int unsigned LDPC_LAYER_DEGREE[LDPC_LAYERS] = '{{{value_list(degree)}}};")
    lines.append("")
    lines.append("  // Edges in schedule order")
    for name, values in (("LDPC_EDGE_ROW", [e[0] for e in edges]),
                         ("LDPC_EDGE_COL", [e[1] for e in edges]),
                         ("LDPC_EDGE_SHIFT", [e[2] for e in edges])):
        lines.append(f"  localparam int unsigned {name}[LDPC_EDGES] = '{{")
        lines.append("      " + value_list(values))
        lines.append("  };")
    lines.append("")
    lines.append("  // Other rows of each edge's column (-1 for none) and their shift relative to the edge")
    lines.append("  localparam int LDPC_EDGE_OTHER_ROW[LDPC_EDGES][2] = '{")
    lines.append("      " + value_list([f"'{{{a}, {b}}}" for a, b in other_row], 8))
    lines.append("  };")
    lines.append("  localparam int unsigned LDPC_EDGE_OTHER_SHIFT[LDPC_EDGES][2] = '{")
    lines.append("      " + value_list([f"'{{{a}, {b}}}" for a, b in other_shift], 8))
    lines.append("  };")
    lines.append("")
    lines.append("  // Circulant shift of every block, -1 for a zero block")
    lines.append("  localparam int LDPC_SHIFT[crz_pkg::LDPC_ROWS][crz_pkg::LDPC_COLS] = '{")
    rows = []
    for r in range(ROWS):
        rows.append("      '{\n          " + value_list(shift[r], 16, "          ") + "\n      }")
    lines.append(",\n".join(rows))
    lines.append("  };")
    lines.append("  // verilog_format: on")
    lines.append("  /* verilator lint_on UNUSEDPARAM */")
    lines.append("")
    lines.append("endpackage")
    path.write_text("\n".join(lines) + "\n")


def write_header(shift, edges, path):
    lines = []
    lines.append("/* QC-LDPC base matrix */")
    lines.append("/* Generated by dv/scripts/ldpc_code.py from a fixed seed. Do not edit by hand. */")
    lines.append("#ifndef CRZ_LDPC_CODE_H")
    lines.append("#define CRZ_LDPC_CODE_H")
    lines.append("")
    lines.append("#include <stdint.h>")
    lines.append("")
    lines.append(f"#define CRZ_LDPC_Z {Z}")
    lines.append(f"#define CRZ_LDPC_ROWS {ROWS}")
    lines.append(f"#define CRZ_LDPC_COLS {COLS}")
    lines.append(f"#define CRZ_LDPC_INFO_COLS {INFO_COLS}")
    lines.append(f"#define CRZ_LDPC_SHORTEN {SHORTEN}")
    lines.append(f"#define CRZ_LDPC_EDGES {len(edges)}")
    lines.append("")
    lines.append("/* Base rows in layer schedule order */")
    lines.append("static const uint8_t crz_ldpc_layer_row[CRZ_LDPC_ROWS] = {")
    lines.append("    " + value_list(SCHEDULE, 16, "    "))
    lines.append("};")
    lines.append("")
    lines.append("/* Edges in schedule order: base row, block column and shift */")
    for name, index in (("crz_ldpc_edge_row", 0), ("crz_ldpc_edge_col", 1),
                        ("crz_ldpc_edge_shift", 2)):
        lines.append(f"static const uint16_t {name}[CRZ_LDPC_EDGES] = {{")
        lines.append("    " + value_list([e[index] for e in edges], 16, "    "))
        lines.append("};")
    lines.append("")
    lines.append("/* Circulant shift of every block, -1 for a zero block */")
    lines.append("static const int16_t crz_ldpc_shift[CRZ_LDPC_ROWS][CRZ_LDPC_COLS] = {")
    for r in range(ROWS):
        lines.append("    {" + value_list(shift[r], 16, "     ") + "},")
    lines.append("};")
    lines.append("")
    lines.append("#endif")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--package", default=str(ROOT / "rtl/ldpc/crz_ldpc_code_pkg.sv"))
    parser.add_argument("--header", default=str(ROOT / "dv/model/crz_ldpc_code.h"))
    opts = parser.parse_args()
    rng = random.Random(SEED)
    print(f"ldpc_code: building the base matrix from seed {SEED}")
    shift = build(rng)
    edges = edge_table(shift)
    print(f"ldpc_code: {len(edges)} edges")
    write_package(shift, edges, pathlib.Path(opts.package))
    write_header(shift, edges, pathlib.Path(opts.header))
    print(f"ldpc_code: wrote {opts.package} and {opts.header}")


if __name__ == "__main__":
    main()
